// one warp's compare-and-swap loop on a counter: read it, then CAS old to old + 1 until it succeeds
class rvm_tb_prog_cas extends rvm_tb_prog;
  longint unsigned word;
  int lane;
  int state;
  logic [63:0] expected_value;
  rvm_tb_op waiting;
  rvm_tb_op swaps[$];
  logic [63:0] compares[$];

  function new(longint unsigned word, int lane);
    this.word = word;
    this.lane = lane;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    if (state == 2 || waiting != null) return null;
    if (state == 0) begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      set_lane(o, lane, word);
      o.no_data_check = 1;
    end else begin
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      o.req.amo = RVM_AMO_CAS;
      set_lane(o, lane, word, expected_value + 64'd1, expected_value);
      swaps.push_back(o);
      compares.push_back(expected_value);
    end
    waiting = o;
    return o;
  endfunction

  virtual function void complete(rvm_tb_env env, rvm_tb_op op);
    if (op != waiting) return;
    waiting = null;
    if (op.result_err[lane] != RVM_ERR_NONE) begin
      env.fail($sformatf("%s: CAS loop answered with error %0d", op.describe(),
                         op.result_err[lane]));
      state = 2;
      return;
    end
    if (state == 1 && op.result[lane] == expected_value) state = 2;
    else begin
      expected_value = op.result[lane];
      state = 1;
    end
  endfunction

  virtual function bit finished();
    return state == 2 && waiting == null;
  endfunction

  function bit succeeded();
    return state == 2 && swaps.size() != 0 && swaps[$].result[lane] == compares[$];
  endfunction
endclass

// DEV line loads and single-lane atomic adds on random lines of a resident footprint, in turn,
// until stopped
class rvm_tb_prog_hits extends rvm_tb_prog;
  rvm_tb_rng rng;
  longint unsigned base;
  int lines;
  int count;
  bit stopped;

  function new(longint unsigned seed, longint unsigned base, int lines);
    rng = new(seed);
    this.base = base;
    this.lines = lines;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    longint unsigned line;
    if (stopped) return null;
    line = base + 128 * rng.below(lines);
    if (count++ % 2 == 0) begin
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, line + 4 * i);
      o.no_data_check = 1;
    end else begin
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      set_lane(o, warp % RVM_LANES, line + 8 * (warp % 16), 64'd1);
    end
    return o;
  endfunction

  virtual function bit finished();
    return stopped;
  endfunction
endclass

// atomic rate on one word, write-back buffer merging, scrubber progress, L1 victim order
class rvm_tb_stress_tests extends rvm_tb_suite;
  rvm_tb_feature_tests features;

  function new(rvm_tb_env env, rvm_tb_feature_tests features);
    super.new(env, env.seed * 17 + 9);
    this.features = features;
  endfunction

  virtual task run_case(string name, output bit found);
    found = 1;
    case (name)
      "hot_atomics_single_lane": hot_single_lane();
      "wbuf_merge": wbuf_merge();
      "scrub_saturated": scrub_saturated(0);
      "scrub_saturated_ecc": scrub_saturated(1);
      "l1_stream_victim": l1_stream_victim();
      "l1_victim_order": l1_victim_order(0);
      "l1_victim_order_carve": l1_victim_order(1);
      default: found = 0;
    endcase
  endtask

  // reference adder against the softfloat vectors of the atomic unit bench
  function void check_fp32_reference();
    string path = "dv/tests/cases/fp32_add_vectors.txt";
    string line;
    string kind;
    logic [31:0] a, b, sum;
    int fd = $fopen(path, "r");
    int checked = 0;
    int wrong = 0;
    if (fd == 0) begin
      env.fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] != "P") continue;
      if ($sscanf(line, "%s %h %h %h", kind, a, b, sum) != 4) begin
        env.fail($sformatf("unparsed vector line: %s", line));
        wrong++;
        continue;
      end
      if (fp32_add(a, b) != sum) begin
        if (wrong < 5)
          env.fail($sformatf("reference FP32 add %h + %h = %h, vector %h", a, b, fp32_add(a, b),
                             sum));
        wrong++;
      end
      checked++;
    end
    $fclose(fd);
    if (checked < 1000) env.fail($sformatf("only %0d FP32 vectors read from %s", checked, path));
    env.note($sformatf("reference FP32 adder: %0d vectors, %0d wrong", checked, wrong));
  endfunction

  task final_word(longint unsigned word, int size_code, output logic [63:0] value);
    rvm_tb_op ld = one_lane(RVM_OP_LOAD, word, size_code, RVM_SCOPE_DEV);
    ld.no_data_check = 1;
    env.run_op(0, 0, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
    env.run_op(0, 0, ld);
    if (ld.result_err[0] != RVM_ERR_NONE) env.fail("load of the hot word answered with an error");
    value = ld.result[0];
  endtask

  // a value made known to every SM: store, then a device release of the same warp
  task set_word(longint unsigned word, int size_code, logic [63:0] value);
    env.run_op(0, 0, one_lane(RVM_OP_STORE, word, size_code, RVM_SCOPE_DEV, RVM_POL_NORMAL, value));
    env.run_op(0, 0, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
  endtask

  // The old values must chain from the start to the final value, each step the reference
  // operation of the atomic that returned the value before it.
  function void check_chain(rvm_tb_op ops[$], int lanes[$], int per_warp, bit fp,
                            logic [63:0] start, logic [63:0] final_value, string what);
    int by_old[logic [63:0]];
    int position[];
    logic [63:0] v = start;
    int steps = 0;
    int bad = 0;
    foreach (ops[k]) begin
      logic [63:0] old_value = ops[k].result[lanes[k]];
      if (!ops[k].done || ops[k].result_err[lanes[k]] != RVM_ERR_NONE) bad++;
      else if (by_old.exists(old_value)) begin
        if (bad < 5)
          env.fail($sformatf("%s: old value %h returned twice (%s and %s)", what, old_value,
                             ops[by_old[old_value]].describe(), ops[k].describe()));
        bad++;
      end else by_old[old_value] = k;
    end
    if (bad != 0) begin
      env.fail($sformatf("%s: %0d of %0d atomics unanswered, failed or duplicated", what, bad,
                         ops.size()));
      return;
    end
    position = new[ops.size()];
    while (steps < ops.size() && by_old.exists(v)) begin
      int k = by_old[v];
      logic [63:0] data = ops[k].req.lane[lanes[k]].data;
      position[k] = steps;
      v = fp ? {32'd0, fp32_add(v[31:0], data[31:0])} : v + data;
      steps++;
    end
    if (steps != ops.size()) begin
      env.fail($sformatf(
               "%s: the old values chain through %0d of %0d atomics from %h, none returned %h",
               what, steps, ops.size(), start, v));
      return;
    end
    if (v != final_value)
      env.fail($sformatf("%s: chain ends at %h, the word holds %h", what, v, final_value));

    // one warp's atomics take the chain in its program order
    for (int k = 1; k < ops.size(); k++)
    if (k % per_warp != 0 && position[k] < position[k-1]) begin
      env.fail($sformatf("%s: %s took chain step %0d before step %0d of its earlier atomic", what,
                         ops[k].describe(), position[k], position[k-1]));
      break;
    end
  endfunction

  // Every warp of every SM sends requests of one active lane. Each SM model offers a request in
  // every cycle (gap 0) and keeps six per warp outstanding, so the SMs together offer num_sms
  // atomics per cycle, at least twice the one per cycle that the slice of the word must take.
  task hot_add_phase(longint unsigned word, bit fp, int per_warp);
    rvm_tb_op ops[$];
    int lanes[$];
    logic [63:0] start, final_value;
    longint unsigned first_cycle, last_cycle;
    string what = fp ? "FP32 add" : "64-bit add";
    int size_code = fp ? 2 : 3;

    env.wait_idle();
    if (fp) begin
      start = {32'd0, 32'h3F80_0000};
      set_word(word, 2, start);
    end else start = memory_word(word, 8);
    env.wait_idle();

    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog p = new();
        for (int n = 0; n < per_warp; n++) begin
          rvm_tb_op o = make_req(
              RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'(size_code), RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          int lane = (w + 7 * n + s) % RVM_LANES;
          logic [63:0] data;
          // FP32 addends in [0.25, 1) with a random mantissa, so that every step rounds and
          // the sum grows by more than its unit in the last place
          if (fp) begin
            o.req.amo = RVM_AMO_FADD;
            data = {32'd0, 1'b0, rng.percent(50) ? 8'd125 : 8'd126, 23'(rng.next())};
          end else data = 64'(rng.next() & 64'hFFFF_FFFF) + 64'd1;
          set_lane(o, lane, word, data);
          ops.push_back(o);
          lanes.push_back(lane);
          p.add(o);
        end
        env.start_prog(s, w, p);
      end
    end
    first_cycle = env.cycle;
    env.wait_idle();
    last_cycle = first_cycle;
    foreach (ops[k]) if (ops[k].done && ops[k].done_cycle > last_cycle) last_cycle = ops[k].done_cycle;

    final_word(word, size_code, final_value);
    check_chain(ops, lanes, per_warp, fp, start, final_value, what);

    $display("hot word, one lane per request, %s: %0d lanes from %0d SMs in %0d cycles", what,
             ops.size(), env.num_sms, last_cycle - first_cycle);
    if (last_cycle - first_cycle > longint'(ops.size()) + 2000)
      env.fail($sformatf("%s: %0d single-lane atomics on one word took %0d cycles, beyond one atomic per cycle plus 2000",
                         what, ops.size(), last_cycle - first_cycle));
  endtask

  // Each CAS loop succeeds once, after as many tries as other warps beat it. Only one CAS
  // succeeds per round trip, so the 16-SM run gives the phase fewer warps of each SM.
  task hot_cas_phase(longint unsigned word, int warps);
    rvm_tb_prog_cas loops[$];
    bit seen[logic [63:0]];
    logic [63:0] final_value;
    int successes = 0;
    int tries = 0;
    int bad = 0;

    env.wait_idle();
    set_word(word, 3, 64'd0);
    env.wait_idle();
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog_cas p = new(word, (5 * w + s) % RVM_LANES);
        loops.push_back(p);
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle(400000);
    final_word(word, 3, final_value);

    foreach (loops[k]) begin
      rvm_tb_prog_cas p = loops[k];
      logic [63:0] previous = 0;
      if (!p.succeeded()) begin
        bad++;
        if (bad < 5) env.fail($sformatf("CAS loop %0d did not succeed", k));
        continue;
      end
      foreach (p.swaps[i]) begin
        logic [63:0] old_value = p.swaps[i].result[p.lane];
        tries++;
        // the counter only grows, and a warp's own atomics are in program order
        if (old_value < previous || old_value > final_value) begin
          bad++;
          if (bad < 5)
            env.fail($sformatf("%s: CAS old value %h after %h of the same warp, final %h",
                               p.swaps[i].describe(), old_value, previous, final_value));
        end
        previous = old_value;
      end
      begin
        logic [63:0] won = p.swaps[$].result[p.lane];
        if (seen.exists(won)) begin
          bad++;
          if (bad < 5) env.fail($sformatf("two CAS succeeded on old value %h", won));
        end
        seen[won] = 1;
        successes++;
      end
    end
    for (int v = 0; v < successes; v++)
    if (!seen.exists(64'(v))) begin
      bad++;
      if (bad < 5) env.fail($sformatf("no CAS succeeded on old value %0d", v));
    end
    if (final_value != 64'(successes))
      env.fail($sformatf("word after the CAS loops %0d, successful CAS %0d", final_value,
                         successes));
    $display("hot word, CAS loops: %0d successes in %0d CAS from %0d warps", successes, tries,
             loops.size());
  endtask

  task hot_single_lane();
    longint unsigned word = 40'h00_0023_8000;
    int per_warp = (4096 + env.num_sms * env.num_warps - 1) / (env.num_sms * env.num_warps);
    check_fp32_reference();
    env.set_backpressure(0, 100, 100);
    hot_add_phase(word, 0, per_warp);
    hot_add_phase(word, 1, per_warp);
    env.set_backpressure(10, 85, 80);
    hot_cas_phase(word, (env.num_sms <= 2) ? env.num_warps : 4);
  endtask

  // stored bytes of the merge test: every value of a byte in program order, one writer per byte
  logic [7:0] stored[longint unsigned][$];

  function void note_lane(rvm_tb_op st, int lane);
    for (int b = 0; b < int'(size_bytes(st.req.size)); b++)
    stored[longint'(st.req.lane[lane].addr) + b].push_back(st.req.lane[lane].data[8*b+:8]);
  endfunction

  function rvm_tb_op shared_store(longint unsigned addr, int size_code, logic [63:0] value);
    rvm_tb_op st = one_lane(RVM_OP_STORE, addr, size_code, RVM_SCOPE_DEV, RVM_POL_NORMAL, value);
    st.req.sys_shared = 1;
    note_lane(st, 0);
    return st;
  endfunction

  // Memory must hold the last stored value of every byte and keep the others. Every strobed
  // byte of a logged burst must be a stored byte with one of its values, later in program order
  // than the value of the burst before, and every stored byte must be strobed.
  function int check_bursts(longint unsigned lines[$], logic [7:0] original[longint unsigned],
                            string what);
    int next_value[longint unsigned];
    bit strobed[longint unsigned];
    bit of_test[longint unsigned];
    int bursts = 0;
    int bad = 0;
    foreach (lines[k]) of_test[lines[k]] = 1;
    foreach (env.axis[p]) begin
      foreach (env.axis[p].burst_log[j]) begin
        axi_write_t wr = env.axis[p].burst_log[j];
        longint unsigned line_addr = longint'(wr.addr) & ~longint'(127);
        if (!of_test.exists(line_addr)) continue;
        bursts++;
        if (wr.error) continue;
        for (int s = 0; s < int'(wr.beats); s++) begin
          for (int b = 0; b < 32; b++) begin
            longint unsigned a = longint'(wr.addr) + 32 * s + b;
            logic [7:0] v = wr.data[256*s+8*b+:8];
            int found = -1;
            if (!wr.strb[32*s+b]) continue;
            strobed[a] = 1;
            if (!stored.exists(a)) begin
              if (bad++ < 5)
                env.fail($sformatf("%s: burst at %h strobes byte %h that no store wrote", what,
                                   wr.addr, a));
              continue;
            end
            if (!next_value.exists(a)) next_value[a] = 0;
            for (int i = next_value[a]; i < stored[a].size() && found < 0; i++)
            if (stored[a][i] == v) found = i;
            if (found < 0) begin
              if (bad++ < 5)
                env.fail($sformatf(
                         "%s: burst at %h writes %02x to byte %h, not a stored value at or after store %0d",
                         what, wr.addr, v, a, next_value[a]));
            end else next_value[a] = found;
          end
        end
      end
    end
    foreach (lines[k]) begin
      for (longint unsigned a = lines[k]; a < lines[k] + 128; a++) begin
        logic [7:0] want = stored.exists(a) ? stored[a][$] : original[a];
        if (env.mem.read(a) != want) begin
          if (bad++ < 5)
            env.fail($sformatf("%s: memory byte %h is %02x, expected %02x", what, a,
                               env.mem.read(a), want));
        end
        if (stored.exists(a) && !strobed.exists(a)) begin
          if (bad++ < 5) env.fail($sformatf("%s: stored byte %h never strobed", what, a));
        end
      end
    end
    return bursts;
  endfunction

  function void clear_burst_logs();
    foreach (env.axis[p]) begin
      env.axis[p].burst_log.delete();
      env.axis[p].log_bursts = 1;
    end
  endfunction

  function void save_lines(longint unsigned lines[$], ref logic [7:0] original[longint unsigned]);
    foreach (lines[k]) for (int b = 0; b < 128; b++) original[lines[k]+b] = env.mem.read(lines[k] + b);
  endfunction

  // Warps of both SMs store words of their own into four system-shared lines, one store per
  // request and sizes of 1 to 8 bytes, each warp back to back. A store that reaches the slice
  // while the line's write is still open merges into it, so the port sees fewer bursts.
  task wbuf_merge_stream();
    longint unsigned lines[$];
    logic [7:0] original[longint unsigned];
    rvm_tb_prog progs[$];
    int stores = 0;
    int bursts;
    stored.delete();
    for (int k = 0; k < 4; k++) lines.push_back(40'h00_0091_0000 + 128 * k);
    save_lines(lines, original);
    clear_burst_logs();
    env.set_backpressure(0, 100, 80);
    foreach (env.axis[p]) begin
      env.axis[p].b_latency_min = 10;
      env.axis[p].b_latency_max = 60;
    end

    for (int s = 0; s < env.num_sms && s < 2; s++) begin
      for (int k = 0; k < lines.size(); k++) begin
        for (int slot = 0; slot < 2; slot++) begin
          rvm_tb_prog p = new();
          longint unsigned own = lines[k] + 32 * (2 * s + slot);
          for (int n = 0; n < 12; n++) begin
            int size_code = rng.below(4);
            int offset = rng.below(32) & ~((1 << size_code) - 1);
            p.add(shared_store(own + offset, size_code, rng.next()));
            stores++;
          end
          p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS));
          env.start_prog(s, 8 + 8 * k + 2 * slot, p);
        end
      end
    end
    env.wait_idle();
    foreach (env.axis[p]) while (env.axis[p].busy()) env.wait_cycles(1);

    bursts = check_bursts(lines, original, "merge stream");
    $display("write-back merge: %0d stores to %0d system-shared lines sent %0d AW bursts", stores,
             lines.size(), bursts);
    if (bursts >= stores)
      env.fail($sformatf("%0d stores to %0d system-shared lines sent %0d AW bursts, no merge",
                         stores, lines.size(), bursts));
  endtask

  // first burst of a line in the log, or -1
  function int first_burst(longint unsigned line, output axi_write_t wr);
    foreach (env.axis[p])
    foreach (env.axis[p].burst_log[j])
    if ((longint'(env.axis[p].burst_log[j].addr) & ~longint'(127)) == line) begin
      wr = env.axis[p].burst_log[j];
      return 1;
    end
    return 0;
  endfunction

  // A burst that left before the second store was issued must strobe exactly the first store's
  // bytes, with its values.
  function void check_first_burst(longint unsigned line, rvm_tb_op first, string what);
    axi_write_t wr;
    bit want[int];
    if (!first_burst(line, wr)) begin
      env.fail($sformatf("%s: no burst of line %h logged", what, line));
      return;
    end
    for (int i = 0; i < RVM_LANES; i++)
    if (first.req.lane_mask[i])
      for (int b = 0; b < int'(size_bytes(first.req.size)); b++)
      want[int'(longint'(first.req.lane[i].addr) - line) + b] = 1;
    for (int o = 0; o < 128; o++) begin
      int s = o / 32 - int'(wr.addr[6:5]);
      bit strobed = (s >= 0 && s < int'(wr.beats)) ? wr.strb[32*s+o%32] : 0;
      if (strobed != want.exists(o)) begin
        env.fail($sformatf("%s: first burst at %h %s byte %0d of the line", what, wr.addr,
                           strobed ? "strobes" : "does not strobe", o));
        return;
      end
    end
  endfunction

  // Two rounds of sweeps on one line. In the first, the second store follows the first after 0
  // to 24 cycles with AW free, so it reaches the slice before, at and after the close of the
  // first write, 16 cycles after the slice performs it. Right behind the first it must merge.
  // In the second, the first write's AW is presented and held at the port before the second
  // and third stores are issued, and AWREADY returns 0 to 24 or 400 cycles after the second is
  // accepted, so the stores reach the slice before, at and after the AW handshake. The first
  // burst must then carry the first store alone.
  task wbuf_merge_race();
    longint unsigned line = 40'h00_0092_0000;
    longint unsigned lines[$];
    int delays[$];
    string outcome[2];
    lines.push_back(line);
    for (int d = 0; d <= 24; d++) delays.push_back(d);
    delays.push_back(400);
    env.set_backpressure(0, 100, 100);

    for (int sweep = 0; sweep < 2; sweep++) begin
      foreach (delays[r]) begin
        logic [7:0] original[longint unsigned];
        rvm_tb_prog p = new();
        rvm_tb_op first, second, third;
        longint unsigned start;
        int bursts;
        bit seen_aw = 0;
        string what = $sformatf("merge race %s, delay %0d", sweep == 0 ? "at the close" :
                                                                 "at the AW", delays[r]);
        if (sweep == 0 && delays[r] > 24) continue;
        stored.delete();
        save_lines(lines, original);
        clear_burst_logs();

        first = shared_store(line, 3, rng.next());
        set_lane(first, 1, line + 8, rng.next());
        note_lane(first, 1);
        second = shared_store(line + 8, 3, rng.next());
        set_lane(second, 1, line + 16, rng.next());
        note_lane(second, 1);

        if (sweep == 0) begin
          p.add(first);
          if (delays[r] > 0) p.add(make_item(ITEM_DELAY, delays[r]));
          p.add(second);
          p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS));
          env.start_prog(0, 30, p);
          env.wait_idle();
        end else begin
          foreach (env.axis[q]) env.axis[q].aw_hold = 1;
          env.run_op(0, 30, first);
          start = env.cycle;
          while (!seen_aw && env.cycle - start < 4000) begin
            foreach (env.axis[q])
            if (env.axis[q].aw_valid_in &&
                (longint'(env.axis[q].aw_in.addr) & ~longint'(127)) == line)
              seen_aw = 1;
            if (!seen_aw) env.wait_cycles(1);
          end
          if (!seen_aw) env.fail({what, ": no AW of the first store within 4000 cycles"});
          third = shared_store(line + 24 + 4 * (r % 2), 2, rng.next());
          p.add(second);
          p.add(third);
          p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS));
          env.start_prog(0, 30, p);
          while (!second.accepted) env.wait_cycles(1);
          env.wait_cycles(delays[r]);
          foreach (env.axis[q]) env.axis[q].aw_hold = 0;
          env.wait_idle();
        end
        foreach (env.axis[q]) while (env.axis[q].busy()) env.wait_cycles(1);

        bursts = check_bursts(lines, original, what);
        outcome[sweep] = {outcome[sweep], $sformatf(" %0d:%0d", delays[r], bursts)};
        if (sweep == 0 && delays[r] == 0 && bursts != 1)
          env.fail($sformatf("%s: %0d AW bursts for a store right behind the first", what, bursts));
        if (sweep == 1) check_first_burst(line, first, what);
      end
    end
    env.note($sformatf("issue gap:bursts, AW free%s", outcome[0]));
    env.note($sformatf("AW release delay:bursts, AW held%s", outcome[1]));
  endtask

  task wbuf_merge();
    wbuf_merge_stream();
    wbuf_merge_race();
    foreach (env.axis[p]) env.axis[p].log_bursts = 0;
  endtask

  // Every warp of both SMs keeps loading lines of a footprint of half the L2 that hits and adding
  // to words in it, four requests outstanding per warp. Line loads alone leave the pipeline idle
  // in many cycles, because the response network holds them back. An atomic takes a second data
  // slot of its slice, so atomics as half of the requests add to the demand on the pipeline.
  // Without flips, a pass of every slice must be counted within the bound of the Patrol
  // scrubber section from the pass start. With single flips on L2 data reads, the scrubber
  // must correct one and count it within the same bound. The flips also hit request reads,
  // whose corrections the bound does not cover, so that run checks the record and not the pass.
  task scrub_saturated(bit with_flips);
    longint unsigned base = 40'h00_4000_0000;
    int lines = env.num_slices * 1024;
    int unsigned interval = 1000;
    longint unsigned sets = longint'(1) << env.set_bits;
    longint unsigned bound = 292 * sets * 16;
    longint unsigned shortest = 16 * sets * 16;
    longint unsigned written, pass_start, deadline, passes, scrub_corrected;
    longint unsigned done_cycle = 0;
    counter_values_t earlier, later;
    rvm_tb_prog_hits progs[$];
    rvm_err_rec_t recs[$];
    longint unsigned corrected;
    int single_records;
    logic [31:0] v;
    if (with_flips) require_flips(288);
    else if (env.flip_single_ppm + env.flip_double_ppm != 0) env.fail("test runs without flips");
    env.set_backpressure(0, 100, 100);
    foreach (env.sms[i]) env.sms[i].max_outstanding = 4;

    // warm the footprint into the L2
    warm_lines(base, lines);
    env.wait_cycles(200);
    env.drain_records(recs);
    env.csr_write(CSR_ERR_OVERFLOW, 0);
    env.seen_records.delete();
    env.overflow_count = 0;
    features.read_counters(earlier);

    // saturating hits, then the scrubber, polled every 2000 cycles
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog_hits p = new(env.seed * 1009 + s * 64 + w, base, lines);
        progs.push_back(p);
        env.start_prog(s, w, p);
      end
    end
    env.wait_cycles(2000);
    env.csr_write(CSR_SCRUB_INTERVAL, interval);
    written = env.cycle;
    pass_start = written + 1 + interval;
    deadline = pass_start + bound + 4000;
    env.note($sformatf("scrubber started at interval %0d, bound %0d cycles from the pass start",
                       interval, bound));
    while (done_cycle == 0 && env.cycle < deadline) begin
      features.drain_into_seen(2000);
      if (with_flips) begin
        features.read_counter(COUNT_SCRUB_CORRECTED, scrub_corrected);
        if (scrub_corrected != earlier[COUNT_SCRUB_CORRECTED]) done_cycle = env.cycle;
      end else begin
        features.read_counter(COUNT_SCRUB_PASS, passes);
        if (passes - earlier[COUNT_SCRUB_PASS] >= longint'(env.num_slices)) done_cycle = env.cycle;
      end
    end

    if (done_cycle != 0)
      $display("scrub under L2-hit load: %s %0d cycles after the pass start, bound %0d",
               with_flips ? "first scrub correction counted" : "pass of every slice counted",
               done_cycle - pass_start, bound);
    else
      $display("scrub under L2-hit load: %s after %0d cycles, bound %0d",
               with_flips ? "no scrub correction" : $sformatf(
                   "%0d of %0d slice passes", passes - earlier[COUNT_SCRUB_PASS], env.num_slices),
               env.cycle - pass_start, bound);
    if (done_cycle == 0)
      env.fail($sformatf("%s within %0d cycles of the pass start under L2-hit load",
                         with_flips ? "no scrub correction counted" :
                                      "no scrub pass of every slice counted", bound));
    else if (!with_flips && done_cycle - pass_start < shortest)
      env.fail($sformatf("scrub passes counted %0d cycles after the start, a pass takes %0d",
                         done_cycle - pass_start, shortest));

    // stop, then every correction counted must be a record read or dropped
    foreach (progs[k]) progs[k].stopped = 1;
    env.wait_idle();
    env.csr_write(CSR_SCRUB_INTERVAL, 0);
    env.wait_cycles(200);
    features.drain_into_seen(0);
    env.csr_read(CSR_ERR_OVERFLOW, v);
    env.overflow_count = v[15:0];
    features.read_counters(later);
    env.check_slice_records();
    corrected = later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED] +
        later[COUNT_SCRUB_CORRECTED] - earlier[COUNT_SCRUB_CORRECTED];
    single_records = env.count_records(RVM_EV_ECC_SINGLE) + env.count_records(RVM_EV_TAG_SINGLE);
    if (corrected < single_records || corrected > single_records + env.overflow_count)
      env.fail($sformatf("%0d corrected errors counted, %0d records read and %0d dropped",
                         corrected, single_records, env.overflow_count));
    if (env.seen_records.size() != single_records)
      env.fail($sformatf("%0d records read, %0d of them single-bit", env.seen_records.size(),
                         single_records));
    if (!with_flips && corrected != 0) env.fail("corrections counted without flips");
    env.show_records();
  endtask

  // one WG load of a line's first word, and whether it hit in the L1 of SM0
  task l1_probe(longint unsigned line, rvm_policy_e policy, output bit hit);
    longint unsigned hits, misses, hits_after, misses_after;
    rvm_tb_op ld = one_lane(RVM_OP_LOAD, line, 3, RVM_SCOPE_WG, policy);
    features.read_counter(COUNT_L1_HIT, hits);
    features.read_counter(COUNT_L1_MISS, misses);
    env.run_op(0, 12, ld);
    env.wait_cycles(8);
    features.read_counter(COUNT_L1_HIT, hits_after);
    features.read_counter(COUNT_L1_MISS, misses_after);
    if (hits_after - hits + misses_after - misses != 1)
      env.fail($sformatf("load of line %h counted %0d hits and %0d misses", line,
                         hits_after - hits, misses_after - misses));
    hit = (hits_after != hits);
  endtask

  // Lines 32 KiB apart share an L1 set. After four NORMAL lines fill the set's four ways, a
  // STREAM line is allocated as the next victim, so the next miss in the set replaces it. Two
  // STREAM lines in a row replace each other the same way.
  task l1_stream_victim();
    longint unsigned base = 40'h00_0095_0000;
    longint unsigned way_size = 32 * 1024;
    bit hit;
    env.set_backpressure(0, 100, 100);
    for (int round = 0; round < 2; round++) begin
      longint unsigned first = base + 40'h100 * round;
      longint unsigned stream_first = first + 4 * way_size;
      longint unsigned stream_second = first + 5 * way_size;
      longint unsigned normal_new = first + 6 * way_size;
      int resident = 0;
      env.run_op(0, 12, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      for (int k = 0; k < TB_L1_WAYS; k++) begin
        l1_probe(first + k * way_size, RVM_POL_NORMAL, hit);
        if (hit) env.fail($sformatf("round %0d: line %0d hit after the L1 was cleared", round, k));
      end
      for (int k = 0; k < TB_L1_WAYS; k++) begin
        l1_probe(first + k * way_size, RVM_POL_NORMAL, hit);
        resident += hit;
      end
      if (resident != TB_L1_WAYS)
        env.fail($sformatf("round %0d: %0d of %0d lines loaded into an empty set hit", round,
                           resident, TB_L1_WAYS));

      l1_probe(stream_first, RVM_POL_STREAM, hit);
      if (hit) env.fail("first STREAM line hit before it was loaded");
      if (round == 1) begin
        l1_probe(stream_second, RVM_POL_STREAM, hit);
        if (hit) env.fail("second STREAM line hit before it was loaded");
      end
      l1_probe(normal_new, RVM_POL_NORMAL, hit);
      if (hit) env.fail($sformatf("round %0d: new NORMAL line hit before it was loaded", round));

      // the new line stays, the STREAM lines were the victims
      l1_probe(normal_new, RVM_POL_NORMAL, hit);
      if (!hit)
        env.fail($sformatf("round %0d: NORMAL line missed right after its fill", round));
      if (round == 1) begin
        l1_probe(stream_second, RVM_POL_NORMAL, hit);
        if (hit)
          env.fail("second STREAM line still resident after the next miss in its set");
      end
      l1_probe(stream_first, RVM_POL_NORMAL, hit);
      if (hit)
        env.fail($sformatf("round %0d: STREAM line still resident after %s", round,
                           round == 0 ? "the next miss in its set" :
                                        "a second STREAM line and a NORMAL miss"));
    end
  endtask

  // one load of the victim order check, false when the L1 disagrees with the model
  task victim_step(rvm_tb_l1_set model, longint unsigned line, int sector, bit stream,
                   string round_name, int step, output bit agreed);
    bit hit;
    int way;
    bit expected = model.load(line, sector, stream, way);
    l1_probe(line + 32 * sector, stream ? RVM_POL_STREAM : RVM_POL_NORMAL, hit);
    agreed = hit == expected;
    if (!agreed)
      env.fail($sformatf("%s, load %0d: %s load of line %h sector %0d %s, the model %s (way %0d)",
                         round_name, step, stream ? "STREAM" : "NORMAL", line, sector,
                         hit ? "hit" : "missed", expected ? "hits" : "installs it", way));
  endtask

  // Lines 32 KiB apart share an L1 set. Each round loads two lines more than the set's cache
  // ways hold: first each line in turn, a hit on the first and one more miss, then random lines
  // and sectors, a fifth of them STREAM. The replacement model says whether every load hits, so
  // a wrong victim shows as an unexpected hit or miss later on. The carve-out rounds run with
  // three, two and one cache ways, the others with four after a DEV acquire.
  task l1_victim_order(bit carve);
    longint unsigned way_size = 32 * 1024;
    int round_ways[$];
    rvm_tb_l1_set model;
    env.set_backpressure(0, 100, 100);
    if (carve) round_ways = '{3, 2, 1};
    else round_ways = '{4, 4, 4};

    foreach (round_ways[r]) begin
      longint unsigned first = 40'h00_00a6_0000 + 40'h180 * r;
      int ways = round_ways[r];
      string round_name = $sformatf("round %0d, %0d cache ways", r, ways);
      longint unsigned lines[$];
      int order[$];
      bit agreed = 1;
      // each round uses a set of its own, whose tree is still as reset left it
      model = new();
      model.reset();
      if (carve) env.set_carve(0, ways);
      else env.run_op(0, 12, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      model.cache_ways = ways;
      for (int k = 0; k < ways + 2; k++) lines.push_back(first + k * way_size);

      // fill, hit the first line, miss once more, then look back
      for (int k = 0; k < ways; k++) order.push_back(k);
      order.push_back(0);
      order.push_back(ways);
      for (int k = ways - 1; k >= 0; k--) order.push_back(k);
      foreach (order[n]) begin
        victim_step(model, lines[order[n]], 0, 0, round_name, n, agreed);
        if (!agreed) break;
      end

      for (int n = order.size(); agreed && n < order.size() + 64; n++)
        victim_step(model, lines[rng.below(lines.size())], rng.below(2), rng.percent(20),
                    round_name, n, agreed);
    end
  endtask
endclass
