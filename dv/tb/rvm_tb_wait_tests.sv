// full-sector stores of whole sectors of one line, new data in every request, until stopped
class rvm_tb_prog_sector_stores extends rvm_tb_prog;
  longint unsigned line;
  bit [3:0] sectors;
  logic [63:0] value;
  rvm_tb_op last;
  rvm_tb_op issued[$];
  bit stopped;

  // acknowledgments, counted as they reach the SM port
  int unsigned acks;
  longint unsigned last_ack_cycle;

  function new(longint unsigned line, bit [3:0] sectors, logic [63:0] first_value);
    this.line = line;
    this.sectors = sectors;
    value = first_value;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    int lane = 0;
    if (stopped) return null;
    o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    for (int s = 0; s < 4; s++) begin
      if (!sectors[s]) continue;
      for (int k = 0; k < 4; k++) begin
        set_lane(o, lane++, line + 32 * s + 8 * k, value);
        value = value * 64'h5851_F42D_4C95_7F2D + 64'd1442695040888963407;
      end
    end
    last = o;
    issued.push_back(o);
    return o;
  endfunction

  virtual function void complete(rvm_tb_env env, rvm_tb_op op);
    acks++;
    last_ack_cycle = env.cycle;
  endfunction

  virtual function bit finished();
    return stopped;
  endfunction
endclass

// random requests on the lines of a few sets of one slice, until stopped
class rvm_tb_prog_set_probe extends rvm_tb_prog;
  rvm_tb_rng rng;
  longint unsigned hot[$];
  longint unsigned cold[$];
  longint unsigned words[$];
  rvm_tb_op issued[$];
  int lane;
  bit stopped;

  function new(longint unsigned seed, int lane);
    rng = new(seed);
    this.lane = lane;
  endfunction

  function longint unsigned pick_line();
    if (rng.percent(60)) return hot[rng.below(hot.size())];
    return cold[rng.below(cold.size())];
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    longint unsigned line = pick_line();
    int sector = rng.below(4);
    int kind = rng.below(100);
    if (stopped) return null;

    // DEV sector loads reach the slice, WG line loads go through the L1
    if (kind < 20) begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      for (int i = 0; i < 8; i++) set_lane(o, i, line + 32 * sector + 4 * i);
    end else if (kind < 30) begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, line + 4 * i);
    end else if (kind < 40) begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV,
                   rng.percent(50) ? RVM_POL_NORMAL : RVM_POL_UNCACHED);
      for (int i = 0; i < 16; i++) set_lane(o, i, line + 8 * i);

    // full-sector stores of one to three sectors
    end else if (kind < 55) begin
      int count = 1 + rng.below(3);
      o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      for (int s = 0; s < count; s++)
      for (int k = 0; k < 4; k++)
      set_lane(o, 4 * s + k, line + 32 * ((sector + s) % 4) + 8 * k, rng.next());

    // partial stores: bytes, half words or a lone word of a sector
    end else if (kind < 72) begin
      int size_code = rng.below(3);
      int bytes = 1 << size_code;
      o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size_code), RVM_SCOPE_DEV,
                   RVM_POL_NORMAL);
      set_lane(o, 0, line + 32 * sector + bytes * rng.below(32 / bytes), rng.next());
      if (rng.percent(40))
        set_lane(o, 1, line + 32 * ((sector + 2) % 4) + bytes * rng.below(32 / bytes), rng.next());

    // atomics on the words of the pool
    end else if (kind < 87) begin
      longint unsigned word = words[rng.below(words.size())];
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      o.req.amo = rng.percent(70) ? RVM_AMO_ADD : RVM_AMO_EXCH;
      set_lane(o, lane, word, rng.next() & 64'hFFFF);

    // fences, so that stores are counted to acknowledgment
    end else if (kind < 92) begin
      o = make_fence(rng.percent(50) ? RVM_SEM_RELEASE : RVM_SEM_ACQUIRE, RVM_SCOPE_DEV);
    end else begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, line + 4 * i);
    end
    issued.push_back(o);
    return o;
  endfunction

  virtual function bit finished();
    return stopped;
  endfunction
endclass

// bounded waits of L2 requests under merges, misses and evictions of one slice's sets
class rvm_tb_wait_tests extends rvm_tb_suite;
  rvm_tb_feature_tests features;

  // every request of the test with its wait, and the longest one
  rvm_tb_op requests[$];
  longint unsigned wait_max;
  rvm_tb_op wait_worst;

  function new(rvm_tb_env env, rvm_tb_feature_tests features);
    super.new(env, env.seed * 23 + 11);
    this.features = features;
  endfunction

  virtual task run_case(string name, output bit found);
    found = 1;
    case (name)
      "merge_install_wait": merge_install_wait();
      "wait_probe": wait_probe();
      default: found = 0;
    endcase
  endtask

  // every request must be answered within the limit, and the longest wait is shown
  function void check_waits(longint unsigned limit, string what);
    int unanswered = 0;
    int over = 0;
    int long_waits = 0;
    longint unsigned total = 0;
    wait_max = 0;
    wait_worst = null;
    foreach (requests[k]) begin
      rvm_tb_op op = requests[k];
      longint unsigned waited;
      if (!op.done) begin
        if (unanswered++ < 5)
          env.fail($sformatf("%s: %s accepted at cycle %0d never answered", what, op.describe(),
                             op.accept_cycle));
        continue;
      end
      waited = op.done_cycle - op.accept_cycle;
      if (waited > 1000) long_waits++;
      total += waited;
      if (waited > limit && over++ < 5)
        env.fail($sformatf("%s: %s accepted at cycle %0d answered after %0d cycles, bound %0d",
                           what, op.describe(), op.accept_cycle, waited, limit));
      if (wait_worst == null || waited > wait_max) begin
        wait_max = waited;
        wait_worst = op;
      end
    end
    if (wait_worst == null) begin
      env.fail($sformatf("%s: no request answered", what));
      return;
    end
    $display("request wait: longest %0d cycles (bound %0d) of %0d requests, mean %0d, %0d over 1000 cycles, %s line %h accepted at cycle %0d",
             wait_max, limit, requests.size(), total / requests.size(), long_waits,
             wait_worst.describe(), env.first_line(wait_worst), wait_worst.accept_cycle);
    if (unanswered + over > 5)
      env.fail($sformatf("%s: %0d requests unanswered and %0d past the bound in all", what,
                         unanswered, over));
  endfunction

  localparam int unsigned MERGE_ROUNDS = 2;
  localparam int unsigned MERGE_WINDOW = 1000;

  // Every stream runs past the bound, so that an install held off for as long as the stores
  // come fails the round.
  function int unsigned merge_stream_cycles(int round);
    return round == 0 ? 30000 : 24000;
  endfunction

  // Each round loads one sector of a line that misses in the L2 and, once the line's read has
  // reached AXI, streams full-sector stores to its other three sectors from both SMs. SM0 writes
  // the lower two of them and SM1 the highest, so every byte has one writer and a known last
  // value. Round 0 loads sector 0 of a line of slice 0, round 1 sector 2 of a line of slice 1.
  task merge_install_wait();
    longint unsigned lines[MERGE_ROUNDS];
    rvm_tb_prog_sector_stores writers[MERGE_ROUNDS][2];
    rvm_tb_op reads[$];

    env.set_backpressure(0, 100, 100);
    foreach (env.axis[p]) begin
      env.axis[p].latency = AXI_LATENCY;
      env.axis[p].latency_random = AXI_LATENCY_RANDOM;
    end
    foreach (env.sms[s]) env.sms[s].max_outstanding = 48;
    env.log_reads = 1;

    for (int r = 0; r < int'(MERGE_ROUNDS); r++) begin
      bit answered;
      lines[r] = line_in_slice(40'h00_0131_0000 + 40'h4_0000 * r, r % env.num_slices, 0);
      merge_round(r, lines[r], 2 * r, merge_stream_cycles(r), writers[r], answered);
      if (!answered) return;
    end

    // the L2 holds the last store of each sector, and so does memory after a write-back
    foreach (lines[r]) begin
      for (int s = 0; s < 2; s++) begin
        rvm_tb_op ld = line_op(RVM_OP_LOAD, lines[r], RVM_SCOPE_DEV);
        env.run_op(s, 2, ld);
        reads.push_back(ld);
        requests.push_back(ld);
        check_line(ld, lines[r], writers[r], "DEV load after the stores");
      end
    end
    features.maint_run(RVM_MAINT_WB_ALL, 0, "write back all");
    foreach (lines[r]) check_memory_line(lines[r], writers[r]);
    check_waits(WATCHDOG_CYCLES, "merge install wait");
  endtask

  task merge_round(int round, longint unsigned line, int sector, int unsigned cycles,
                   output rvm_tb_prog_sector_stores writers[2], output bit answered);
    bit [3:0] others = 4'hF & ~(4'b0001 << sector);
    bit [3:0] highest = others[3] ? 4'b1000 : 4'b0100;
    rvm_tb_op load;
    longint unsigned start, stop_cycle, read_cycle;
    longint unsigned load_wait;
    int unsigned window_acks[2];
    int stores = 0;
    int quiet = 0;
    bit reported = 0;
    answered = 0;

    // the load's miss is open in the slice before the first store arrives
    load = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    for (int i = 0; i < 8; i++) set_lane(load, i, line + 32 * sector + 4 * i);
    env.start_prog(0, 0, one_item(load));
    start = env.cycle;
    while (!env.read_address_cycle.exists(line) && env.cycle - start < 2000) env.wait_cycles(1);
    if (!env.read_address_cycle.exists(line)) begin
      env.fail($sformatf("round %0d: no AR of line %h within 2000 cycles of the load", round, line));
      return;
    end
    read_cycle = env.read_address_cycle[line];
    if (load.done) env.fail($sformatf("round %0d: load answered before the stores began", round));

    writers[0] = new(line, others & ~highest, 64'h1111_0000_0000_0001 ^ env.seed ^ round);
    writers[1] = new(line, highest, 64'h2222_0000_0000_0001 ^ env.seed ^ round);
    env.start_prog(0, 1, writers[0]);
    env.start_prog(1, 1, writers[1]);
    start = env.cycle;

    // stores must be acknowledged in every window, and the load within the bound
    for (int unsigned c = 1; c <= cycles; c++) begin
      env.wait_cycles(1);
      if (c % MERGE_WINDOW == 0) begin
        foreach (writers[k]) begin
          if (writers[k].acks == window_acks[k] && quiet++ < 5)
            env.fail($sformatf("round %0d: sm%0d had no store acknowledged from cycle %0d to %0d",
                               round, k, env.cycle - MERGE_WINDOW, env.cycle));
          window_acks[k] = writers[k].acks;
        end
      end
      if (!load.done && !reported && env.cycle - load.accept_cycle >= WATCHDOG_CYCLES) begin
        $display("load wait: merge round %0d, load of sector %0d of line %h accepted at cycle %0d, AR at cycle %0d, not answered at cycle %0d, %0d and %0d stores acknowledged since cycle %0d, the last at cycles %0d and %0d",
                 round, sector, line, load.accept_cycle, read_cycle, env.cycle, writers[0].acks,
                 writers[1].acks, start, writers[0].last_ack_cycle, writers[1].last_ack_cycle);
        env.fail($sformatf(
                 "round %0d: load of sector %0d not answered within %0d cycles under full-sector stores to the other sectors",
                 round, sector, WATCHDOG_CYCLES));
        reported = 1;
      end
    end
    foreach (writers[k]) writers[k].stopped = 1;
    stop_cycle = env.cycle;
    env.wait_idle();
    requests.push_back(load);
    foreach (writers[k]) begin
      foreach (writers[k].issued[j]) if (writers[k].issued[j].accepted) stores++;
      requests = {requests, writers[k].issued};
    end

    if (!load.done) begin
      env.fail($sformatf("round %0d: the load was never answered", round));
      return;
    end
    answered = 1;
    load_wait = load.done_cycle - load.accept_cycle;
    $display("load wait: merge round %0d, load of sector %0d of line %h answered %0d cycles after acceptance (bound %0d), %0d stores from cycle %0d to %0d, load answered at cycle %0d",
             round, sector, line, load_wait, WATCHDOG_CYCLES, stores, start, stop_cycle,
             load.done_cycle);
    if (load_wait > WATCHDOG_CYCLES && !reported)
      env.fail($sformatf("round %0d: load of sector %0d answered %0d cycles after acceptance, bound %0d",
                         round, sector, load_wait, WATCHDOG_CYCLES));
    foreach (writers[k]) check_offered(writers[k].issued, k, cycles);
    for (int i = 0; i < 8; i++) begin
      logic [63:0] want = '0;
      for (int b = 0; b < 4; b++) want[8*b+:8] = initial_byte(line + 32 * sector + 4 * i + b);
      env.expect_lane(load, i, RVM_ERR_NONE, want, 1, $sformatf("round %0d load", round));
    end
  endtask

  // A writer must present its next store in the cycle after the port took the one before, so
  // that only the subsystem limits the stream.
  function void check_offered(rvm_tb_op stores[$], int sm, int unsigned cycles);
    longint unsigned idle = 0;
    for (int k = 1; k < stores.size(); k++)
    if (stores[k].present_cycle > stores[k-1].accept_cycle + 1)
      idle += stores[k].present_cycle - stores[k-1].accept_cycle - 1;
    $display("merge install wait: sm%0d had %0d stores accepted, no store presented in %0d cycles",
             sm, stores.size(), idle);
    if (stores.size() < 2 || idle * 100 > cycles)
      env.fail($sformatf("sm%0d presented no store in %0d cycles of the stream", sm, idle));
  endfunction

  function logic [7:0] expected_byte(longint unsigned addr, rvm_tb_prog_sector_stores writers[2]);
    int sector = int'((addr >> 5) & 3);
    foreach (writers[k]) begin
      rvm_tb_op last = writers[k].last;
      if (!writers[k].sectors[sector] || last == null) continue;
      for (int i = 0; i < RVM_LANES; i++)
      if (last.req.lane_mask[i] && (longint'(last.req.lane[i].addr) >> 3) == (addr >> 3))
        return last.req.lane[i].data[8*(addr%8)+:8];
    end
    return initial_byte(addr);
  endfunction

  function void check_line(rvm_tb_op ld, longint unsigned line,
                           rvm_tb_prog_sector_stores writers[2], string what);
    for (int i = 0; i < RVM_LANES; i++) begin
      logic [63:0] want = '0;
      for (int b = 0; b < 4; b++) want[8*b+:8] = expected_byte(line + 4 * i + b, writers);
      env.expect_lane(ld, i, RVM_ERR_NONE, want, 1, $sformatf("%s, sm%0d", what, ld.sm));
    end
  endfunction

  function void check_memory_line(longint unsigned line, rvm_tb_prog_sector_stores writers[2]);
    int bad = 0;
    for (longint unsigned a = line; a < line + 128; a++) begin
      logic [7:0] want = expected_byte(a, writers);
      logic [7:0] seen = env.mem.read(a);
      if (seen != want && bad++ < 4)
        env.fail($sformatf("memory byte %h is %02x after write back all, expected %02x", a, seen,
                           want));
    end
    if (bad > 4) env.fail($sformatf("%0d memory bytes of line %h wrong in all", bad, line));
  endfunction

  localparam int unsigned PROBE_CYCLES = 24000;
  localparam int unsigned PROBE_SETS = 2;
  localparam int unsigned PROBE_HOT_LINES = 6;
  localparam int unsigned PROBE_COLD_LINES = 18;
  localparam int unsigned PROBE_WARPS = 24;

  // Every warp of both SMs sends a random mix of DEV and WG loads, full-sector and partial
  // stores, atomics and fences to the lines of two sets of slice 0, 24 lines to each set of 16
  // ways, so that hits, misses, merges, locks and evictions meet on the same lines. Every
  // request is recorded, and each must be answered within the 20,000 cycles of the
  // specification.
  task wait_probe();
    rvm_tb_prog_set_probe progs[$];
    longint unsigned hot[$];
    longint unsigned cold[$];
    longint unsigned words[$];
    longint unsigned base = line_in_slice(40'h00_0141_0000, 0, 0);

    env.set_backpressure(0, 95, 90);
    foreach (env.axis[p]) begin
      env.axis[p].latency = AXI_LATENCY;
      env.axis[p].latency_random = AXI_LATENCY_RANDOM;
    end

    for (int s = 0; s < int'(PROBE_SETS); s++) begin
      longint unsigned first = line_in_slice(base + 40'h100 * s, 0, 0);
      for (int k = 0; k < int'(PROBE_HOT_LINES); k++) hot.push_back(set_line(first, k));
      for (int k = 0; k < int'(PROBE_COLD_LINES); k++)
        cold.push_back(set_line(first, PROBE_HOT_LINES + k));
    end
    foreach (hot[k]) begin
      words.push_back(hot[k] + 8 * (k % 16));
      words.push_back(hot[k] + 64 + 8 * (k % 8));
    end
    words.push_back(cold[0] + 40);

    for (int s = 0; s < env.num_sms; s++)
    for (int w = 0; w < int'(PROBE_WARPS); w++) begin
      rvm_tb_prog_set_probe p = new(env.seed * 4099 + s * 97 + w, (s * 7 + w) % RVM_LANES);
      p.hot = hot;
      p.cold = cold;
      p.words = words;
      progs.push_back(p);
      env.start_prog(s, w, p);
    end

    env.wait_cycles(PROBE_CYCLES);
    foreach (progs[k]) progs[k].stopped = 1;
    env.wait_idle();
    foreach (progs[k]) requests = {requests, progs[k].issued};
    $display("wait probe: %0d requests to %0d lines of slice 0 in %0d cycles", requests.size(),
             hot.size() + cold.size(), PROBE_CYCLES);
    check_waits(WATCHDOG_CYCLES, "wait probe");
  endtask
endclass
