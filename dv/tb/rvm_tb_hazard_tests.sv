// write-back buffer hazards, L1 loads and stores to one line, many L1 waiters
typedef logic [63:0] lane_values_t[RVM_LANES];

class rvm_tb_hazard_tests extends rvm_tb_suite;
  // bytes with a single writer, in that writer's program order
  logic [7:0] expected[longint unsigned];
  // counters with their value before the test and the atomic requests that add to them
  logic [63:0] counter_start[longint unsigned];
  rvm_tb_op counter_ops[longint unsigned][$];
  longint unsigned counter_adds[longint unsigned];

  // lines with a write outstanding on AXI, per cycle
  bit write_open_at[longint unsigned];
  bit watching;

  function new(rvm_tb_env env);
    super.new(env, env.seed * 13 + 3);
  endfunction

  task run_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "wbuf_churn": wbuf_churn();
      "wbuf_forward": wbuf_forward();
      "l1_load_store": l1_load_store();
      "l1_waiters_ten": l1_waiters_ten();
      "l1_parity_stores": l1_parity_stores();
      "same_warp_load_store": same_warp_load_store();
      default: found = 1'b0;
    endcase
  endtask

  // n lines of one slice and one L2 set, all with the low twelve line bits of base
  function void lines_in_set(longint unsigned base, int n, ref longint unsigned lines[$]);
    int slice = int'(rvm_slice_of(
        rvm_line_t'(base >> 7), env.hash_active, env.slice_bits, env.set_bits
    ));
    lines.delete();
    for (longint unsigned k = 0; lines.size() < n && k < 4096; k++) begin
      longint unsigned a = base + (k << 19);
      if (int'(rvm_slice_of(
              rvm_line_t'(a >> 7), env.hash_active, env.slice_bits, env.set_bits
          )) == slice)
        lines.push_back(a);
    end
  endfunction

  task watch_writes();
    while (watching) begin
      foreach (env.write_open[line]) write_open_at[(line<<24)|(env.cycle&24'hFF_FFFF)] = 1;
      env.wait_cycles(1);
    end
  endtask

  function void write_timing(int unsigned aw_pct, int unsigned b_min, int unsigned b_max);
    foreach (env.axis[p]) begin
      env.axis[p].aw_ready_pct  = aw_pct;
      env.axis[p].b_latency_min = b_min;
      env.axis[p].b_latency_max = b_max;
    end
  endfunction

  function bit axi_busy();
    foreach (env.axis[p]) if (env.axis[p].busy()) return 1;
    return 0;
  endfunction

  // expected bytes follow a store or a known atomic in program order
  function void note_store(rvm_tb_op st);
    for (int i = 0; i < RVM_LANES; i++) begin
      if (!st.req.lane_mask[i]) continue;
      for (int b = 0; b < int'(size_bytes(st.req.size)); b++)
      expected[longint'(st.req.lane[i].addr)+b] = st.req.lane[i].data[8*b+:8];
    end
  endfunction

  function logic [7:0] expected_byte(longint unsigned a);
    if (expected.exists(a)) return expected[a];
    return initial_byte(a);
  endfunction

  function logic [63:0] expected_value(longint unsigned a, int n);
    logic [63:0] v = '0;
    for (int b = 0; b < n; b++) v[8*b+:8] = expected_byte(a + b);
    return v;
  endfunction

  // a word-sized store of chosen lanes
  function rvm_tb_op word_store(longint unsigned line, int first_word, int words,
                                logic [31:0] seed_value);
    rvm_tb_op o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    for (int i = 0; i < words; i++)
    set_lane(o, first_word + i, line + 4 * (first_word + i), 64'(seed_value + 32'h0101_0101 * i));
    return o;
  endfunction

  function int first_lane(rvm_tb_op o);
    for (int i = 0; i < RVM_LANES; i++) if (o.req.lane_mask[i]) return i;
    return 0;
  endfunction

  // expected lane values of a load at this point of the stores noted so far
  function lane_values_t load_expect(rvm_tb_op ld);
    lane_values_t v;
    foreach (v[i])
    v[i] = ld.req.lane_mask[i] ?
        expected_value(longint'(ld.req.lane[i].addr), int'(size_bytes(ld.req.size))) : '0;
    return v;
  endfunction

  // every lane of a load against the expected bytes, for the bytes listed as exact
  function void check_load(rvm_tb_op ld, string what, bit skip_counter = 0);
    int bad = 0;
    if (!ld.done) begin
      env.fail($sformatf("%s: load not answered", what));
      return;
    end
    for (int i = 0; i < RVM_LANES; i++) begin
      longint unsigned a;
      int n;
      logic [63:0] want;
      if (!ld.req.lane_mask[i]) continue;
      a = longint'(ld.req.lane[i].addr);
      n = int'(size_bytes(ld.req.size));
      if (skip_counter && counter_start.exists(a & ~longint'(7))) continue;
      want = expected_value(a, n);
      if (ld.result_err[i] != RVM_ERR_NONE || ld.result[i] != want) begin
        bad++;
        if (bad <= 3)
          env.fail($sformatf(
                   "%s: lane %0d addr %h err %0d data %h, expected %h",
                   what,
                   i,
                   a,
                   ld.result_err[i],
                   ld.result[i],
                   want
                   ));
      end
    end
  endfunction

  // the old values of every add to one counter are exactly start, start+1 and so on
  function void check_counter(longint unsigned c);
    bit seen[longint unsigned];
    int bad = 0;
    foreach (counter_ops[c][k]) begin
      rvm_tb_op o = counter_ops[c][k];
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned step;
        if (!o.req.lane_mask[i]) continue;
        step = o.result[i] - counter_start[c];
        if (!o.done || o.result_err[i] != RVM_ERR_NONE || step >= counter_adds[c] || seen.exists(
                step
            ))
          bad++;
        seen[step] = 1;
      end
    end
    if (bad != 0)
      env.fail($sformatf(
               "counter %h: %0d of %0d adds returned a wrong or repeated old value",
               c,
               bad,
               counter_adds[c]
               ));
  endfunction

  // write back every dirty line and wait for memory to hold it
  task write_back_all();
    logic [31:0] status;
    longint unsigned start = env.cycle;
    env.csr_write(CSR_MAINT_CMD, 32'(RVM_MAINT_WB_ALL));
    do begin
      env.csr_read(CSR_MAINT_STATUS, status);
      if (env.cycle - start > 100000) begin
        env.fail("write-back-all still busy after 100000 cycles");
        return;
      end
    end while (status[0]);
    if (!status[1] || status[31:16] != 0)
      env.fail($sformatf(
               "MAINT_STATUS %h after write-back-all, DONE without errors expected", status));
    while (axi_busy()) env.wait_cycles(1);
  endtask

  // memory against the expected bytes and counters of the listed lines
  function void check_memory(longint unsigned lines[$], string what);
    int bad = 0;
    foreach (lines[k]) begin
      for (longint unsigned a = lines[k]; a < lines[k] + 128; a++) begin
        logic [7:0] want;
        longint unsigned c = a & ~longint'(7);
        if (counter_start.exists(c)) begin
          logic [63:0] v = counter_start[c] + counter_adds[c];
          want = v[8*(a-c)+:8];
        end else want = expected_byte(a);
        if (env.mem.read(a) != want) begin
          bad++;
          if (bad <= 4)
            env.fail($sformatf(
                     "%s: memory byte %h is %02x, expected %02x", what, a, env.mem.read(a), want));
        end
      end
    end
    if (bad > 4) env.fail($sformatf("%s: %0d memory bytes wrong in all", what, bad));
  endfunction

  // Sixteen writers store their own words, add to shared counters and load whole lines of two
  // overfull L2 sets, so dirty lines keep leaving for a write-back buffer whose writes are slow.
  task wbuf_churn();
    int working = 24;
    int writers = 16;
    int ops = 60;
    longint unsigned lines[$];
    longint unsigned fillers[$];
    longint unsigned writes_before[int];
    rvm_tb_op sent[$];
    int met = 0;

    env.set_backpressure(5, 90, 100);
    write_timing(60, 300, 800);
    for (int g = 0; g < 2; g++) begin
      longint unsigned set_lines[$];
      lines_in_set(line_in_slice(40'h00_0340_0000, g % env.num_slices, 3 * g), working + 40,
                   set_lines);
      for (int k = 0; k < working; k++) lines.push_back(set_lines[k]);
      for (int k = working; k < working + 40; k++) fillers.push_back(set_lines[k]);
    end
    foreach (lines[k]) begin
      longint unsigned c = lines[k] + 120;
      counter_start[c] = memory_word(c, 8);
      counter_adds[c]  = 0;
    end

    // words 0 to 29 of a line belong to writer word mod 15, words 30 and 31 are the counter
    for (int x = 0; x < writers; x++) begin
      rvm_tb_prog p = new();
      int sm = x % env.num_sms;
      int warp = x / env.num_sms;
      for (int n = 0; n < ops; n++) begin
        longint unsigned line = lines[rng.below(lines.size())];
        int r = rng.below(100);
        if (x == 15 && r < 35) r = 40;
        if (r < 35) begin
          rvm_tb_op st;
          int word = x + 15 * rng.below(2);
          if (rng.percent(30)) begin
            st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd0, RVM_SCOPE_WG, RVM_POL_NORMAL);
            set_lane(st, word, line + 4 * word + rng.below(4), 64'(rng.below(256)));
          end else begin
            // one or both of the writer's words
            st = word_store(line, word, 1, 32'(rng.next()));
            if (rng.percent(40))
              set_lane(st, 2 * x + 15 - word, line + 4 * (2 * x + 15 - word), 64'(32'(rng.next())));
          end
          note_store(st);
          p.add(st);
        end else if (r < 55) begin
          rvm_tb_op ld = line_op(RVM_OP_LOAD, line, rng.percent(50) ? RVM_SCOPE_WG : RVM_SCOPE_DEV);
          p.add(ld);
        end else if (r < 75) begin
          p.add(counter_add(line + 120, 1 + rng.below(4)));
        end else if (r < 90) begin
          // store, atomic, load and store to one line back to back
          if (x != 15) begin
            rvm_tb_op st = word_store(line, x, 1, 32'(rng.next()));
            note_store(st);
            p.add(st);
          end
          p.add(counter_add(line + 120, 1));
          p.add(line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV));
          if (x != 15) begin
            rvm_tb_op st = word_store(line, x + 15, 1, 32'(rng.next()));
            note_store(st);
            p.add(st);
          end
        end else begin
          p.add(one_lane(RVM_OP_LOAD, fillers[rng.below(fillers.size())] + 4 * rng.below(32), 2));
        end
      end
      p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      foreach (p.items[k]) sent.push_back(p.items[k]);
      env.start_prog(sm, warp, p);
    end

    watching = 1;
    fork
      watch_writes();
    join_none

    // writes held for a while, so the buffer fills and the slices must wait for it
    foreach (env.axis[p]) writes_before[p] = env.axis[p].write_bursts;
    env.wait_cycles(1500);
    write_timing(0, 300, 800);
    env.wait_cycles(2500);
    write_timing(60, 300, 800);
    env.wait_idle();
    watching = 0;
    foreach (sent[k]) begin
      longint unsigned line;
      if (sent[k].req.op == RVM_OP_FENCE) continue;
      line = longint'(sent[k].req.lane[first_lane(sent[k])].addr) >> 7;
      if (write_open_at.exists((line << 24) | (sent[k].accept_cycle & 24'hFF_FFFF))) met++;
    end
    env.note($sformatf(
             "%0d of %0d requests were accepted while a write of their line was outstanding",
             met,
             sent.size()
             ));
    if (met == 0) env.fail("no request met a write of its line in flight");
    foreach (env.axis[p]) begin
      if (env.axis[p].write_bursts == writes_before[p])
        env.fail($sformatf("axi%0d wrote nothing back during the traffic", p));
      else
        env.note($sformatf(
                 "axi%0d: %0d write bursts during the traffic",
                 p,
                 env.axis[p].write_bursts - writes_before[p]
                 ));
    end

    foreach (counter_ops[c]) check_counter(c);
    read_lines(lines, "after the traffic");
    write_timing(100, 10, 60);
    write_back_all();
    check_memory(lines, "after write-back-all");
  endtask

  // an 8-byte add of 1 to a counter from several lanes
  function rvm_tb_op counter_add(longint unsigned c, int lanes);
    rvm_tb_op o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    for (int i = 0; i < lanes; i++) set_lane(o, 3 * i + rng.below(3), c, 64'd1);
    counter_adds[c] += lanes;
    counter_ops[c].push_back(o);
    return o;
  endfunction

  // every line read after a DEV acquire, from SM 0 and the last SM
  task read_lines(longint unsigned lines[$], string what);
    int sms[2] = '{0, env.num_sms - 1};
    foreach (sms[j]) begin
      rvm_tb_prog p = new();
      rvm_tb_op loads[$];
      p.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      foreach (lines[k]) begin
        rvm_tb_op ld = line_op(RVM_OP_LOAD, lines[k], (k % 2 == 0) ? RVM_SCOPE_WG : RVM_SCOPE_DEV);
        loads.push_back(ld);
        p.add(ld);
      end
      env.start_prog(sms[j], 44, p);
      env.wait_idle();
      foreach (loads[k]) begin
        logic [63:0] want = counter_start[lines[k]+120] + counter_adds[lines[k]+120];
        check_load(loads[k], $sformatf("sm%0d %s, line %h", sms[j], what, lines[k]), 1);
        if (loads[k].result[30] != 64'(want[31:0]) || loads[k].result[31] != 64'(want[63:32]))
          env.fail($sformatf(
                   "sm%0d %s: counter of line %h reads %h, %0d adds from %h expected",
                   sms[j],
                   what,
                   lines[k],
                   {
                     loads[k].result[31][31:0], loads[k].result[30][31:0]
                   },
                   counter_adds[lines[k]+120],
                   counter_start[lines[k]+120]
                   ));
      end
    end
  endtask

  // A dirty line is pushed into the write-back buffer while its write waits for AW (even rounds)
  // or for B (odd rounds), then read by both SMs, partly stored, added to and read again.
  task wbuf_forward();
    int rounds = 8;
    int reached = 0;
    int owner_sm = 0;
    int other_sm = env.num_sms - 1;
    longint unsigned done_lines[$];
    env.set_backpressure(0, 100, 100);
    env.log_writes = 1;

    for (int r = 0; r < rounds; r++) begin
      longint unsigned set_lines[$];
      longint unsigned line;
      longint unsigned counter;
      bit held = (r % 2 == 0);
      bit in_buffer;
      rvm_tb_op st, ld, a1, a2, ld2, ld3;
      logic [63:0] old_value;
      lines_in_set(line_in_slice(40'h00_0380_0000 + 40'h1000 * r, r % env.num_slices, 0), 34,
                   set_lines);
      line = set_lines[0];
      counter = line + 120;
      done_lines.push_back(line);

      // dirty in the L2, then published for the other SM
      write_timing(100, 10, 60);
      st = line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, 64'(32'h5A00_0000 + 32'h100 * r));
      note_store(st);
      env.run_op(owner_sm, 0, st);
      env.run_op(owner_sm, 0, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      env.private_words[counter] = 1;
      env.ref_model.track_word(counter);

      // evict it under held or slow writes
      if (held) write_timing(0, 10, 60);
      else write_timing(100, 1500, 2000);
      begin
        rvm_tb_prog p = new();
        for (int k = 1; k < set_lines.size(); k++) p.add(one_lane(RVM_OP_LOAD, set_lines[k], 2));
        env.start_prog(owner_sm, 40, p);
        env.wait_idle();
      end
      in_buffer = held ? (last_write(line, 0) < 0) : env.write_open.exists(line >> 7);
      if (!held && last_write(line, 0) < 0) in_buffer = 0;
      if (in_buffer) reached++;
      else
        env.note($sformatf(
                 "round %0d: line %h not seen %s",
                 r,
                 line,
                 held ? "waiting for AW" : "with its write outstanding"
                 ));

      // a miss that meets the buffered line, from both SMs
      ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
      env.run_op(owner_sm, 0, ld);
      check_load(ld, $sformatf("round %0d owner load of the buffered line", r));
      begin
        rvm_tb_prog p = new();
        ld2 = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
        p.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        p.add(ld2);
        env.start_prog(other_sm, 2, p);
        env.wait_idle();
        check_load(ld2, $sformatf("round %0d other SM load of the buffered line", r));
      end

      // partial stores, two adds and loads back to back on the buffered line
      begin
        rvm_tb_prog p = new();
        rvm_tb_op s1 = word_store(line, 8, 4, 32'hC100_0000 + 32'h10 * r);
        rvm_tb_op s2 = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd0, RVM_SCOPE_WG, RVM_POL_NORMAL);
        rvm_tb_op s3 = word_store(line, 26, 2, 32'hC300_0000 + 32'h10 * r);
        old_value = expected_value(counter, 8);
        set_lane(s2, 20, line + 4 * 20 + 2, 64'(8'hE0 + r));
        a1  = one_lane(RVM_OP_ATOMIC, counter, 3, RVM_SCOPE_DEV, RVM_POL_NORMAL, 64'd5);
        a2  = one_lane(RVM_OP_ATOMIC, counter, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'd7);
        ld3 = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
        p.add(s1);
        p.add(a1);
        p.add(s2);
        p.add(a2);
        p.add(ld3);
        p.add(s3);
        p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        note_store(s1);
        note_store(s2);
        env.start_prog(owner_sm, 0, p);

        // held writes are let go after a while, because a request may wait for the write
        if (held) begin
          int answered = 0;
          env.wait_cycles(1000);
          answered = int'(s1.done) + int'(a1.done) + int'(s2.done) + int'(a2.done) + int'(ld3.done) +
              int'(s3.done);
          env.note(
              $sformatf(
              "round %0d: %0d of 6 requests to the line answered while AW was held", r, answered));
          write_timing(100, 10, 60);
        end
        env.wait_idle();
        env.note($sformatf(
                 "round %0d: first add answered %0d cycles after it was accepted",
                 r,
                 a1.done_cycle - a1.accept_cycle
                 ));
        for (int b = 0; b < 8; b++) expected[counter+b] = 8'((old_value + 64'd12) >> (8 * b));
        if (a1.result[0] != old_value || a2.result[0] != old_value + 64'd5)
          env.fail($sformatf(
                   "round %0d: adds on the buffered line returned %h and %h, expected %h and %h",
                   r,
                   a1.result[0],
                   a2.result[0],
                   old_value,
                   old_value + 64'd5
                   ));
        check_load(ld3, $sformatf("round %0d owner load after the partial stores", r));
        note_store(s3);
      end

      // the other SM sees every change, before and after the buffered write completes
      begin
        rvm_tb_prog p = new();
        rvm_tb_op   early = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        p.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        p.add(early);
        env.start_prog(other_sm, 2, p);
        env.wait_idle();
        check_load(early, $sformatf("round %0d other SM load after the changes", r));
      end
      write_timing(100, 10, 60);
      while (axi_busy()) env.wait_cycles(1);
      begin
        rvm_tb_prog p = new();
        rvm_tb_op   late = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        p.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        p.add(late);
        env.start_prog(other_sm, 2, p);
        env.wait_idle();
        check_load(late, $sformatf("round %0d other SM load after the write", r));
      end
    end

    env.note($sformatf("%0d of %0d rounds met the line in the write-back buffer", reached, rounds));
    if (reached < rounds / 2)
      env.fail($sformatf(
               "only %0d of %0d rounds met the line in the write-back buffer", reached, rounds));
    write_back_all();
    check_memory(done_lines, "after write-back-all");
  endtask

  // Loads and stores of one line held in the L1, back to back from one warp and from two warps
  // of one SM. Loads alone and stores alone give the rates the mixed runs are compared with.
  task l1_load_store();
    longint unsigned line = 40'h00_0390_0000;
    int count = 128;
    real per_request[5];
    string names[5] = '{
        "loads only",
        "stores only",
        "load then store",
        "store then load",
        "load then store, two warps"
    };
    env.set_backpressure(0, 100, 100);
    env.sms[0].max_outstanding = 32;
    begin
      rvm_tb_op warm = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
      env.run_op(0, 0, warm);
      check_load(warm, "first load");
    end
    for (int mode = 0; mode < 5; mode++) begin
      int warps = (mode == 4) ? 2 : 1;
      rvm_tb_op all[$];
      rvm_tb_op loads[$];
      lane_values_t want[$];
      longint unsigned first_accept = '1, last_accept = 0, last_done = 0;
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog p = new();
        for (int n = 0; n < count; n++) begin
          // each warp stores and loads its own half of the line
          bit is_store = (mode == 1) || (mode == 2 || mode == 4) && n % 2 == 1 ||
              (mode == 3 && n % 2 == 0);
          if (mode == 0 || !is_store) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            for (int i = 0; i < 16; i++) set_lane(ld, 16 * w + i, line + 4 * (16 * w + i));
            p.add(ld);
            loads.push_back(ld);
            want.push_back(load_expect(ld));
          end else begin
            rvm_tb_op st = word_store(line, 16 * w + (n / 2) % 16, 1, 32'(rng.next()));
            p.add(st);
            note_store(st);
          end
          all.push_back(p.items[$]);
        end
        env.start_prog(0, w, p);
      end
      env.wait_idle();
      foreach (all[k]) begin
        if (all[k].accept_cycle < first_accept) first_accept = all[k].accept_cycle;
        if (all[k].accept_cycle > last_accept) last_accept = all[k].accept_cycle;
        if (all[k].done_cycle > last_done) last_done = all[k].done_cycle;
      end
      foreach (loads[k]) begin
        for (int i = 0; i < RVM_LANES; i++) begin
          if (!loads[k].req.lane_mask[i]) continue;
          if (loads[k].result_err[i] != RVM_ERR_NONE || loads[k].result[i] != want[k][i]) begin
            env.fail($sformatf(
                     "%s: lane %0d addr %h err %0d read %h, program order gives %h",
                     loads[k].describe(),
                     i,
                     loads[k].req.lane[i].addr,
                     loads[k].result_err[i],
                     loads[k].result[i],
                     want[k][i]
                     ));
            break;
          end
        end
      end
      per_request[mode] = real'(last_accept - first_accept) / real'(all.size() - 1);
      $display(
          "one L1 line, %s: %0d requests accepted over %0d cycles, %0.2f cycles each, last answer after %0d",
          names[mode], all.size(), last_accept - first_accept,
          real'(last_accept - first_accept) / real'(all.size() - 1), last_done - first_accept);
    end
    env.sms[0].max_outstanding = 6;

    // a store is admitted right behind a load of its line, so a pair costs one port cycle more
    // than a store alone, with half a cycle for measurement
    for (int mode = 2; mode < 5; mode++)
      if (2.0 * per_request[mode] > per_request[1] + 1.5)
        env.fail($sformatf(
                 "%s: %0.2f cycles per pair, a store alone takes %0.2f",
                 names[mode],
                 2.0 * per_request[mode],
                 per_request[1]
                 ));
  endtask

  // Eight warps of one SM miss on sector 0 of a line and three more on sectors 1 to 3, then
  // further warps on sector 0 while memory reads are held. A full miss takes no more waiters but
  // still installs, so sectors 1 to 3 must hit afterwards, and each further eight waiters on
  // sector 0 cost one more miss of that sector. The eight-waiter round is the control.
  task l1_waiters_ten();
    int counts[4] = '{8, 10, 16, 17};
    env.set_backpressure(0, 100, 100);
    foreach (counts[c]) begin
      longint unsigned line = 40'h00_03A0_0000 + 40'h1_0000 * c;
      int extra_misses = (counts[c] - 8 + 7) / 8;
      rvm_tb_op loads[$];
      rvm_tb_op again;
      int unsigned flits_before;
      foreach (env.axis[p]) env.axis[p].ar_ready_pct = 0;
      for (int w = 0; w < counts[c] + 3; w++) begin
        int sector = (w < 8) ? 0 : (w < 11) ? w - 7 : 0;
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
        rvm_tb_prog p = new();
        for (int i = 0; i < 8; i++)
        if ((i + w) % 3 != 0) set_lane(ld, 8 * sector + i, line + 32 * sector + 4 * ((i + w) % 8));
        p.add(ld);
        env.start_prog(0, w, p);
        loads.push_back(ld);
        if (w == 10) env.wait_cycles(60);
      end
      env.wait_cycles(400);
      foreach (loads[w])
      if (loads[w].done)
        env.fail($sformatf("%s answered while reads were held", loads[w].describe()));
      flits_before = env.l1_flits[0];
      foreach (env.axis[p]) env.axis[p].ar_ready_pct = 100;
      env.wait_idle();
      foreach (loads[w]) check_load(loads[w], $sformatf("%0d waiters, waiter %0d", counts[c], w));
      env.note($sformatf(
               "%0d waiters on sector 0: %0d response flits into the L1 after the reads were let go",
               counts[c],
               env.l1_flits[0] - flits_before
               ));
      if (env.l1_flits[0] == flits_before) begin
        env.fail("no response flit seen on the L1 probe nets, so an L1 hit cannot be told");
        return;
      end
      if (env.l1_flits[0] - flits_before != 4 + extra_misses)
        env.fail($sformatf(
                 "%0d waiters on sector 0: %0d fill flits, %0d expected from one miss of four sectors and %0d of sector 0",
                 counts[c],
                 env.l1_flits[0] - flits_before,
                 4 + extra_misses,
                 extra_misses
                 ));

      again = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
      flits_before = env.l1_flits[0];
      env.run_op(0, 40, again);
      check_load(again, $sformatf("%0d waiters, load after the fill", counts[c]));
      env.note($sformatf(
               "%0d waiters: load of the line after the fills answered in %0d cycles with %0d flits into the L1",
               counts[c],
               again.done_cycle - again.accept_cycle,
               env.l1_flits[0] - flits_before
               ));
      if (env.l1_flits[0] != flits_before)
        env.fail($sformatf(
                 "a WG load after %0d waiters on sector 0 missed in the L1, so the first fill was not installed",
                 counts[c]
                 ));
    end
  endtask

  // Loads that meet L1 parity errors with five stores of the same warp and bytes right behind
  // them. Each load returns the value from before the stores.
  task l1_parity_stores();
    parity_rounds(40'h00_03C0_0000, 64'h10_0000, 1, 12, 16, 5, "the stores behind it");
  endtask

  // A load that misses in the L1 and the L2 is followed, 0 to 252 cycles later, by a write to its
  // sector while memory reads take about 300 cycles. The load must return the bytes from before
  // the write, because it is ordered before it. Phase 2 writes only bytes that the load does not
  // read and is the control. +rvm_order_phase=N runs one phase alone.
  task same_warp_load_store();
    string names[5] = '{
        "full sector store of the same warp",
        "store of the loaded word by the same warp",
        "store of the other words of the sector by the same warp",
        "atomic of the same warp",
        "store of another warp of the SM after a WG release and a WG acquire"
    };
    int only = -1;
    int rounds = 32;
    void'($value$plusargs("rvm_order_phase=%d", only));
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[p]) begin
      env.axis[p].latency = 300;
      env.axis[p].latency_random = 16;
    end
    for (int phase = 0; phase < 5; phase++) begin
      int port_met = 0;
      int axi_met = 0;
      if (only >= 0 && phase != only) continue;
      for (int r = 0; r < rounds; r++) order_round(phase, r, port_met, axi_met);
      env.note($sformatf(
               "%s: write accepted before the load returned in %0d of %0d rounds, line read still open 64 cycles after the write in %0d",
               names[phase], port_met, rounds, axi_met));
      if (port_met == 0 || axi_met == 0)
        env.fail($sformatf("%s: the write never met the pending miss of the load", names[phase]));
    end
  endtask

  function bit line_read_open(longint unsigned line);
    foreach (env.axis[p])
    foreach (env.axis[p].reads[i])
    if ((longint'(env.axis[p].reads[i].addr) & ~longint'(127)) == line) return 1;
    return 0;
  endfunction

  function rvm_tb_op word_lanes(rvm_op_e op, longint unsigned sector, bit [3:0] words,
                                logic [63:0] seed_value, rvm_scope_e scope);
    rvm_tb_op o = make_req(op, RVM_SPACE_GLOBAL, 2'd3, scope, RVM_POL_NORMAL);
    for (int i = 0; i < 4; i++) if (words[i]) set_lane(o, i, sector + 8 * i, seed_value + 64'(i));
    return o;
  endfunction

  // every lane of a load against the bytes of its sector
  function void check_sector_load(rvm_tb_op ld, longint unsigned sector, logic [7:0] want[32],
                                  string what);
    if (!ld.done) begin
      env.fail($sformatf("%s: load not answered", what));
      return;
    end
    for (int i = 0; i < RVM_LANES; i++) begin
      logic [63:0] value = '0;
      if (!ld.req.lane_mask[i]) continue;
      for (int b = 0; b < 8; b++) value[8*b+:8] = want[longint'(ld.req.lane[i].addr) - sector + b];
      if (ld.result_err[i] != RVM_ERR_NONE || ld.result[i] != value) begin
        env.fail($sformatf("%s: lane %0d addr %h err %0d read %h, expected %h", what, i,
                           ld.req.lane[i].addr, ld.result_err[i], ld.result[i], value));
        return;
      end
    end
  endfunction

  // the reference model must not accept a write that the load is ordered before
  function void check_window(rvm_tb_op ld, longint unsigned sector, logic [7:0] old_bytes[32],
                             logic [7:0] new_bytes[32], string what);
    for (int i = 0; i < RVM_LANES; i++) begin
      if (!ld.req.lane_mask[i]) continue;
      for (int b = 0; b < 8; b++) begin
        longint unsigned key = longint'(ld.req.lane[i].addr) + b;
        if (new_bytes[key-sector] == old_bytes[key-sector]) continue;
        if (env.ref_model.byte_ok(key, ld, ld.done_cycle, new_bytes[key-sector])) begin
          env.fail($sformatf(
                   "%s: the reference window of the load accepts the later write at %h [%s]",
                   what, key, env.ref_model.window_text(key, ld, ld.done_cycle)));
          return;
        end
      end
    end
  endfunction

  task order_round(int phase, int round, ref int port_met, ref int axi_met);
    int sm = round % env.num_sms;
    int slice = (round / 2) % env.num_slices;
    int sector_index = (round / 4) % 4;
    int word = (round + round / 8) % 4;
    rvm_scope_e load_scope = (round / 16) % 2 ? RVM_SCOPE_DEV : RVM_SCOPE_WG;
    longint unsigned line = line_in_slice(
        40'h00_05C0_0000 + 40'h0010_0000 * phase, slice, 8 * round
    );
    longint unsigned sector = line + 32 * sector_index;
    longint unsigned target = sector + 8 * word;
    logic [63:0] seed_value = {8'hA5, 8'(phase), 16'(round), 32'h5A00_0000};
    bit [3:0] load_words = (phase == 2) ? 4'(1 << word) : 4'hF;
    bit [3:0] write_words = (phase == 1) ? 4'(1 << word) : (phase == 2) ? ~4'(1 << word) : 4'hF;
    logic [7:0] old_bytes[32];
    logic [7:0] new_bytes[32];
    logic [63:0] old_word = '0;
    int delay = (round % 8) * 36;
    int flag = 9000 + 100 * phase + round;
    int writer = (phase == 4) ? 2 : 1;
    rvm_tb_op ld = word_lanes(RVM_OP_LOAD, sector, load_words, '0, load_scope);
    rvm_tb_op wr;
    rvm_tb_op after = word_lanes(RVM_OP_LOAD, sector, 4'hF, '0, RVM_SCOPE_DEV);
    rvm_tb_prog pw = new();
    rvm_tb_prog p2 = new();
    string what;
    string load_text = load_scope == RVM_SCOPE_DEV ? "DEV" : "WG";
    string write_text = phase == 3 ? "atomic add" : "store";
    longint unsigned start = env.cycle;
    bit sampled = 0;
    logic [31:0] byte_mask = '0;

    for (int b = 0; b < 32; b++) old_bytes[b] = env.ref_model.current_value(sector + b);
    for (int b = 0; b < 8; b++) old_word[8*b+:8] = old_bytes[8*word+b];
    new_bytes = old_bytes;
    if (phase == 3) begin
      logic [63:0] sum;
      wr = one_lane(RVM_OP_ATOMIC, target, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, seed_value);
      wr.req.amo = RVM_AMO_ADD;
      sum = old_word + seed_value;
      for (int b = 0; b < 8; b++) new_bytes[8*word+b] = sum[8*b+:8];
    end else begin
      wr = word_lanes(RVM_OP_STORE, sector, write_words, seed_value, RVM_SCOPE_WG);
      for (int i = 0; i < 4; i++) if (write_words[i])
        for (int b = 0; b < 8; b++) new_bytes[8*i+b] = wr.req.lane[i].data[8*b+:8];
    end

    pw.add(ld);
    if (delay != 0) pw.add(make_item(ITEM_DELAY, delay));
    if (phase == 4) begin
      pw.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG));
      pw.add(make_item(ITEM_SET_FLAG, flag));
      p2.add(make_item(ITEM_WAIT_FLAG, flag));
      p2.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG));
      p2.add(wr);
      p2.add(make_item(ITEM_DRAIN, 0));
      p2.add(after);
      env.start_prog(sm, 2, p2);
    end else begin
      pw.add(wr);
      pw.add(make_item(ITEM_DRAIN, 0));
      pw.add(after);
    end
    env.start_prog(sm, 1, pw);

    // the write needs some cycles to cross the L1 and the crossbar, so the line read is
    // sampled 64 cycles after the write was accepted
    while (env.busy()) begin
      if (!sampled && wr.accepted && env.cycle >= wr.accept_cycle + 64) begin
        sampled = 1;
        if (!ld.done && line_read_open(line)) axi_met++;
      end
      env.wait_cycles(1);
      if (env.cycle - start > 20000) begin
        env.fail($sformatf(
                 "phase %0d round %0d: traffic not finished after 20000 cycles", phase, round));
        return;
      end
    end
    if (ld.done && wr.accepted && wr.accept_cycle < ld.done_cycle) port_met++;

    for (int i = 0; i < 4; i++)
    if (phase == 3 ? i == word : write_words[i]) byte_mask[8*i+:8] = 8'hFF;
    what = $sformatf(
        "phase %0d round %0d: sm%0d warp 1 %s load of sector %h accepted at %0d and answered at %0d, %s of warp %0d over bytes %h accepted at %0d",
        phase, round, sm, load_text, sector, ld.accept_cycle, ld.done_cycle, write_text, writer,
        byte_mask, wr.accept_cycle);
    check_sector_load(ld, sector, old_bytes, {what, ", the load"});
    check_window(ld, sector, old_bytes, new_bytes, what);
    if (phase == 3) env.expect_lane(wr, 0, RVM_ERR_NONE, old_word, 1, {what, ", the atomic"});
    else env.expect_lane(wr, first_lane(wr), RVM_ERR_NONE, '0, 0, {what, ", the store"});
    check_sector_load(after, sector, new_bytes, {what, ", a DEV load of the writer after both"});
  endtask
endclass
