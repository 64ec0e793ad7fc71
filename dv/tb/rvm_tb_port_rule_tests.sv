// mode writes against an idle apply, atomics and forwarding after double errors, failed atomic fills

class rvm_tb_port_rule_tests extends rvm_tb_suite;
  rvm_tb_feature_tests features;

  // aperture pages of the mode race
  localparam longint unsigned RACE_BASE = 28'h0100200;
  localparam longint unsigned RACE_LIMIT_OLD = 28'h0100204;
  localparam longint unsigned RACE_LIMIT_NEW = 28'h0100208;
  localparam longint unsigned FULL_LIMIT = 28'hFFF_FFFF;

  // cycles within which every request is answered
  localparam longint unsigned ANSWER_BOUND = 20000;

  // B cycles of the logged write bursts, per port
  longint unsigned burst_b_cycle[][$];
  bit burst_watch_on;

  function new(rvm_tb_env env, rvm_tb_feature_tests features);
    super.new(env, env.seed * 29 + 11);
    this.features = features;
  endfunction

  virtual task run_case(string name, output bit found);
    found = 1;
    case (name)
      "mode_write_apply": mode_write_apply();
      "amo_double_result": amo_double_result();
      "wbuf_poison_race": wbuf_poison_race();
      "amo_fill_fail": amo_fill_fail();
      default: found = 0;
    endcase
  endtask

  function logic [63:0] initial_word(longint unsigned addr);
    logic [63:0] v;
    for (int b = 0; b < 8; b++) v[8*b+:8] = env.ref_model.init_value(addr + b);
    return v;
  endfunction

  // poll MODE_PENDING until the bits of mask read 0, return the cycle of that read
  task wait_pending(logic [31:0] mask, output longint unsigned cleared);
    logic [31:0] pending;
    longint unsigned start = env.cycle;
    do begin
      env.csr_read(CSR_MODE_PENDING, pending);
      if (env.cycle - start > 20000) begin
        env.fail($sformatf("MODE_PENDING %h still set after 20000 cycles", pending & mask));
        break;
      end
    end while ((pending & mask) != 0);
    cleared = env.cycle - 1;
  endtask

  // A lone mode write on idle L1s, read back at both parities of the two-cycle APB read, gives
  // the first cycle after the write's access phase in which MODE_PENDING reads 0, per SM.
  task lone_write_latency(logic [11:0] addr, logic [31:0] value, logic [31:0] mask,
                          output int latency[]);
    latency = new[env.num_sms];
    foreach (latency[s]) latency[s] = -1;
    for (int phase = 0; phase < 2; phase++) begin
      logic [31:0] pending;
      longint unsigned written;
      longint unsigned start;
      env.wait_cycles(50);
      env.csr_write(addr, value);
      written = env.cycle - 1;
      start = env.cycle;
      env.wait_cycles(phase);
      do begin
        env.csr_read(CSR_MODE_PENDING, pending);
        for (int s = 0; s < env.num_sms; s++) begin
          int seen = int'(env.cycle - 1 - written);
          if (mask[s] && !pending[s] && (latency[s] < 0 || seen < latency[s])) latency[s] = seen;
        end
        if (env.cycle - start > 2000) begin
          env.fail($sformatf("MODE_PENDING %h 2000 cycles after a lone write", pending & mask));
          return;
        end
      end while ((pending & mask) != 0);
    end
  endtask

  // a write whose gap to the first lies in the last three cycles before a lone write clears
  function bit apply_window(int gap, int latency[], logic [31:0] mask);
    for (int s = 0; s < env.num_sms; s++)
      if (mask[s] && gap >= latency[s] - 3 && gap <= latency[s] - 1) return 1;
    return 0;
  endfunction

  // One race: a first mode write on idle L1s, then gap cycles later a second one, an aperture
  // write that widens the limit or a carve-out write of SM sm. A first write rewrites the value
  // in force, so only the second one changes anything. lost is set when a request made after
  // MODE_PENDING reads 0 used the old value.
  task mode_race(bit first_carve, bit second_carve, int sm, int gap, int latency[],
                 output bit window, output bit lost);
    logic [31:0] all_sms = (32'd1 << env.num_sms) - 1;
    logic [31:0] mask = first_carve ? 32'd1 << sm : all_sms;
    longint unsigned first, second, cleared;
    string first_text = first_carve ? $sformatf("CARVE_%0d 2", sm) :
        $sformatf("APERTURE_BASE %h", RACE_BASE);
    string second_text = second_carve ? $sformatf("CARVE_%0d 1", sm) :
        $sformatf("APERTURE_LIMIT %h", RACE_LIMIT_NEW);
    lost = 0;

    // old values in force
    env.csr_write(CSR_APERTURE_LIMIT, 32'(RACE_LIMIT_OLD));
    env.ref_model.aperture_written(RACE_BASE, RACE_LIMIT_OLD);
    wait_pending(all_sms, cleared);
    foreach (env.sms[s]) env.ref_model.mode_applied(s);
    env.set_carve(sm, 2);
    env.wait_cycles(50);

    // the two writes
    env.ref_model.aperture_written(RACE_BASE, second_carve ? RACE_LIMIT_OLD : RACE_LIMIT_NEW);
    env.ref_model.carve_written(sm, second_carve ? 1 : 2);
    if (first_carve) env.csr_write(CSR_CARVE + 12'(4 * sm), 32'd2);
    else env.csr_write(CSR_APERTURE_BASE, 32'(RACE_BASE));
    first = env.cycle - 1;
    if (gap > 2) env.wait_cycles(gap - 2);
    if (second_carve) env.csr_write(CSR_CARVE + 12'(4 * sm), 32'd1);
    else env.csr_write(CSR_APERTURE_LIMIT, 32'(RACE_LIMIT_NEW));
    second = env.cycle - 1;
    wait_pending(all_sms, cleared);
    foreach (env.sms[s]) env.ref_model.mode_applied(s);
    window = apply_window(int'(second - first), latency, mask);

    // requests on the new value
    if (second_carve) begin
      longint unsigned offset = 40'h1_2000;
      logic [63:0] value = 64'h5A5A_0000_0000_0000 | 64'(gap) << 8 | 64'(sm);
      rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(st, 0, offset, value);
      set_lane(ld, 0, offset);
      env.run_op(sm, 8, st);
      env.run_op(sm, 8, ld);
      if (st.result_err[0] != RVM_ERR_NONE || ld.result_err[0] != RVM_ERR_NONE ||
          ld.result[0] != value) begin
        lost = 1;
        env.fail($sformatf(
                 "%s written at cycle %0d, %s at cycle %0d (gap %0d%s), MODE_PENDING 0 at cycle %0d: sm%0d shared store to %h accepted at cycle %0d err %0d, load err %0d data %h, expected err 0 and %h",
                 first_text, first, second_text, second, second - first,
                 window ? ", in the apply window" : "", cleared, sm, offset, st.accept_cycle,
                 st.result_err[0], ld.result_err[0], ld.result[0], value));
      end
    end else begin
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned page_addr = RACE_LIMIT_NEW * 4096 + 64;
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, page_addr, 3, RVM_SCOPE_DEV);
        env.run_op(s, 7, ld);
        if (ld.result_err[0] != RVM_ERR_NONE) begin
          lost = 1;
          env.fail($sformatf(
                   "%s written at cycle %0d, %s at cycle %0d (gap %0d%s), MODE_PENDING 0 at cycle %0d: sm%0d DEV load of %h accepted at cycle %0d answered err %0d, expected %0d",
                   first_text, first, second_text, second, second - first,
                   window ? ", in the apply window" : "", cleared, s, page_addr, ld.accept_cycle,
                   ld.result_err[0], RVM_ERR_NONE));
        end
      end
    end
  endtask

  // Two mode writes to idle L1s, the second one swept across the cycle in which the first is
  // applied, for each pair of aperture and carve-out writes. After MODE_PENDING reads 0 every
  // request must use the second value: a DEV load of the page that only the new limit admits,
  // or a shared store past the window of the old carve-out value.
  task mode_write_apply();
    int aperture_latency[];
    int carve_latency[][];
    int widest = 0;
    int reached[2][2];
    int lost_count[2][2];
    string kind_text[2] = '{"aperture", "carve-out"};
    logic [31:0] all_sms = (32'd1 << env.num_sms) - 1;
    longint unsigned cleared;
    env.set_backpressure(0, 100, 100);
    foreach (reached[i, j]) begin
      reached[i][j] = 0;
      lost_count[i][j] = 0;
    end

    // lone writes
    env.set_aperture(RACE_BASE, RACE_LIMIT_OLD);
    env.ref_model.aperture_written(RACE_BASE, RACE_LIMIT_OLD);
    lone_write_latency(CSR_APERTURE_BASE, 32'(RACE_BASE), all_sms, aperture_latency);
    foreach (env.sms[s]) env.ref_model.mode_applied(s);
    carve_latency = new[env.num_sms];
    for (int s = 0; s < env.num_sms; s++) begin
      int latency[];
      env.set_carve(s, 2);
      env.ref_model.carve_written(s, 2);
      lone_write_latency(CSR_CARVE + 12'(4 * s), 32'd2, 32'd1 << s, latency);
      carve_latency[s] = latency;
      env.ref_model.mode_applied(s);
      if (latency[s] > widest) widest = latency[s];
    end
    foreach (aperture_latency[s]) if (aperture_latency[s] > widest) widest = aperture_latency[s];
    begin
      string text = "lone write to MODE_PENDING 0, in cycles:";
      foreach (aperture_latency[s])
        text = {text, $sformatf(" aperture sm%0d %0d, CARVE_%0d %0d", s, aperture_latency[s], s,
                                carve_latency[s][s])};
      env.note(text);
    end
    if (widest <= 0 || widest > 64) begin
      env.fail($sformatf("lone mode write took %0d cycles to clear, no sweep made", widest));
      return;
    end

    // sweeps
    for (int first_carve = 0; first_carve < 2; first_carve++) begin
      for (int second_carve = 0; second_carve < 2; second_carve++) begin
        for (int s = 0; s < env.num_sms; s++) begin
          if (!first_carve && !second_carve && s != 0) continue;
          for (int gap = 2; gap <= widest + 2; gap++) begin
            bit window, lost;
            int latency[] = aperture_latency;
            if (first_carve) latency = carve_latency[s];
            mode_race(first_carve, second_carve, s, gap, latency, window, lost);
            reached[first_carve][second_carve] += window;
            lost_count[first_carve][second_carve] += lost;
          end
        end
      end
    end
    env.set_aperture(0, FULL_LIMIT);
    env.csr_write(CSR_APERTURE_LIMIT, 32'(FULL_LIMIT));
    wait_pending(all_sms, cleared);
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, TB_L1_WAYS);

    foreach (reached[i, j]) begin
      env.note($sformatf("%s write after the %s write: %0d in the apply window, %0d trials on the old value",
                         kind_text[j], kind_text[i], reached[i][j], lost_count[i][j]));
      if (reached[i][j] == 0)
        env.fail($sformatf("no %s write after the %s write met the apply window", kind_text[j],
                           kind_text[i]));
    end
    begin
      rvm_err_rec_t recs[$];
      env.drain_records(recs);
    end
  endtask

  // A clean line, an atomic to one word of one of its sectors, a second atomic to another word
  // of that sector right behind it, then a load of the line. Double flips on 10% of the L2 data
  // reads make the first atomic's read meet an uncorrectable error in some trials. Every answer
  // without an error must then hold the stored or initial bytes.
  task amo_double_result();
    int warps = 8;
    int trials = 10;
    rvm_tb_op firsts[$], seconds[$], finals[$];
    longint unsigned words_first[$], words_second[$], lines[$];
    int hits = 0;
    int followed = 0;
    int wrong = 0;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("amo_double_result needs +rvm_flip_width=288 and double flips only");
    env.set_backpressure(0, 100, 100);
    env.defer_data = 1;
    env.start_collector();

    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog p = new();
        for (int t = 0; t < trials; t++) begin
          int index = (s * warps + w) * trials + t;
          longint unsigned line = 40'h00_0090_0000 + 40'h1080 * index;
          longint unsigned sector = line + 32 * (index % 4);
          int first_word = (index / 4) % 4;
          int second_word = (first_word + 1 + (index / 16) % 3) % 4;
          rvm_tb_op warm = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV,
                                    RVM_POL_NORMAL);
          rvm_tb_op final_load = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV,
                                          RVM_POL_NORMAL);
          rvm_tb_op a1 = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG,
                                  RVM_POL_NORMAL);
          rvm_tb_op a2 = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG,
                                  RVM_POL_NORMAL);
          longint unsigned word1 = sector + 8 * first_word;
          longint unsigned word2 = sector + 8 * second_word;
          for (int i = 0; i < 16; i++) begin
            set_lane(warm, i, line + 8 * i);
            set_lane(final_load, i, line + 8 * i);
          end
          a1.req.amo = rvm_amo_e'(index % 10);
          a2.req.amo = rvm_amo_e'((index + 3) % 10);
          set_lane(a1, 0, word1, 64'h0123_4567_89AB_CDEF ^ 64'(index) << 40,
                   (index % 2) ? initial_word(word1) : 64'(index));
          set_lane(a2, 0, word2, 64'hFEDC_BA98_7654_3210 ^ 64'(index) << 36,
                   (index % 3) ? initial_word(word2) : 64'(index));
          p.add(warm);
          p.add(make_item(ITEM_DRAIN, 0));
          p.add(a1);
          p.add(a2);
          p.add(make_item(ITEM_DRAIN, 0));
          p.add(final_load);
          p.add(make_item(ITEM_DRAIN, 0));
          firsts.push_back(a1);
          seconds.push_back(a2);
          finals.push_back(final_load);
          words_first.push_back(word1);
          words_second.push_back(word2);
          lines.push_back(line);
        end
        env.start_prog(s, 4 + w, p);
      end
    end
    env.wait_idle();
    env.stop_collector();
    env.show_records();

    foreach (firsts[k]) begin
      rvm_tb_op a1 = firsts[k];
      rvm_tb_op a2 = seconds[k];
      rvm_tb_op ld = finals[k];
      logic [63:0] old1 = initial_word(words_first[k]);
      logic [63:0] old2 = initial_word(words_second[k]);
      logic [63:0] new1 = amo_result(rvm_amo_e'(a1.req.amo), 1, old1, a1.req.lane[0].data,
                                     a1.req.lane[0].compare);
      logic [63:0] new2 = amo_result(rvm_amo_e'(a2.req.amo), 1, old2, a2.req.lane[0].data,
                                     a2.req.lane[0].compare);
      int lane1 = int'(words_first[k] - lines[k]) / 8;
      int lane2 = int'(words_second[k] - lines[k]) / 8;
      longint unsigned sector = words_first[k] & ~longint'(31);
      bit hit = a1.result_err[0] == RVM_ERR_DATA;
      string what = $sformatf(
          "line %h: atomic %0d to %h accepted at cycle %0d answered err %0d, atomic %0d to %h accepted at cycle %0d answered err %0d data %h, load accepted at cycle %0d",
          lines[k], a1.req.amo, words_first[k], a1.accept_cycle, a1.result_err[0], a2.req.amo,
          words_second[k], a2.accept_cycle, a2.result_err[0], a2.result[0], ld.accept_cycle);
      if (!a1.done || !a2.done || !ld.done) continue;
      hits += hit;
      if (hit && a2.accept_cycle < a1.done_cycle) followed++;

      // old values of atomics answered without an error
      if (a1.result_err[0] == RVM_ERR_NONE && a1.result[0] != old1)
        env.fail($sformatf("%s: first atomic returned %h, initial value %h", what, a1.result[0],
                           old1));
      if (a2.result_err[0] == RVM_ERR_NONE && a2.result[0] != old2) begin
        wrong++;
        env.fail($sformatf("%s: second atomic returned %h, initial value %h", what, a2.result[0],
                           old2));
      end

      // the words of both atomics in the load, the other words go through the scoreboard
      if (ld.result_err[lane1] == RVM_ERR_NONE &&
          !(ld.result[lane1] == new1 || (hit && ld.result[lane1] == old1))) begin
        wrong++;
        env.fail($sformatf("%s: load of %h returned %h, expected %h%s", what, words_first[k],
                           ld.result[lane1], new1, hit ? $sformatf(" or %h", old1) : ""));
      end
      if (ld.result_err[lane2] == RVM_ERR_NONE && !(ld.result[lane2] == new2 ||
          (a2.result_err[0] == RVM_ERR_DATA && ld.result[lane2] == old2))) begin
        wrong++;
        env.fail($sformatf("%s: load of %h returned %h, expected %h%s", what, words_second[k],
                           ld.result[lane2], new2,
                           a2.result_err[0] == RVM_ERR_DATA ? $sformatf(" or %h", old2) : ""));
      end
      for (int i = 0; i < 4; i++) begin
        int lane = int'(sector - lines[k]) / 8 + i;
        if (lane == lane1 || lane == lane2) continue;
        if (ld.result_err[lane] == RVM_ERR_NONE && ld.result[lane] != initial_word(lines[k] + 8 * lane)) begin
          wrong++;
          env.note($sformatf("%s: load of %h returned %h without an error, initial value %h",
                             what, lines[k] + 8 * lane, ld.result[lane],
                             initial_word(lines[k] + 8 * lane)));
        end
      end
    end
    env.note($sformatf(
             "%0d of %0d first atomics answered DATA, %0d of them with the second atomic accepted before that answer, %0d words read back wrong without an error",
             hits, firsts.size(), followed, wrong));
    if (hits == 0) env.fail("no atomic met a double error in its own read");
    if (followed == 0) env.fail("no atomic followed one that met a double error on its sector");
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // B cycles of the bursts that the memory models log, as they are logged
  task watch_bursts();
    int logged[];
    burst_b_cycle = new[env.num_ports];
    logged = new[env.num_ports];
    foreach (env.axis[p]) begin
      env.axis[p].burst_log.delete();
      env.axis[p].log_bursts = 1;
      logged[p] = 0;
    end
    burst_watch_on = 1;
    while (burst_watch_on) begin
      @(env.tick);
      foreach (env.axis[p]) begin
        while (logged[p] < env.axis[p].burst_log.size()) begin
          burst_b_cycle[p].push_back(env.cycle - 1);
          logged[p]++;
        end
      end
    end
  endtask

  // Full-line stores, one at a time, to lines of one L2 set, each followed at once by DEV loads
  // of the sixteen lines stored before it, oldest first. The set thrashes, so loads miss right
  // behind the eviction of their own dirty line, and double flips on 6% of the L2 data reads
  // poison some of those evictions. Each stream is one warp on a set of its own. Every line is
  // stored once by the warp that loads it, so a load lane without an error must return the
  // stored bytes. The test compares them itself rather than in the scoreboard, so that a line
  // read back wrong many times is counted rather than ending the run.
  task wbuf_poison_race();
    int streams = 4;
    int rounds = 48;
    longint unsigned lines[$];
    rvm_tb_op stores[$];
    rvm_tb_op loads[$];
    int load_line[$];
    int load_round_store[$];
    int reached = 0;
    int reached_data = 0;
    int reached_wrong = 0;
    int silent_loads = 0;
    int dropped_poison = 0;
    int poisoned_rewritten = 0;
    int unsigned maint_errors_seen;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("wbuf_poison_race needs +rvm_flip_width=288 and double flips only");
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[p]) begin
      env.axis[p].b_latency_min = 100;
      env.axis[p].b_latency_max = 300;
    end
    env.defer_data = 1;
    env.log_writes = 1;
    fork
      watch_bursts();
    join_none
    env.start_collector();

    for (int st = 0; st < streams; st++) begin
      rvm_tb_prog p = new();
      longint unsigned set_base = features.nth_line_in_slice(40'h00_05CB_0000, st % env.num_slices,
                                                             st / env.num_slices);
      int first_line = lines.size();
      for (int j = 0; j < rounds; j++) lines.push_back(set_base + (longint'(j) << 30));
      for (int j = 0; j < rounds; j++) begin
        rvm_tb_op store = line_op(RVM_OP_STORE, lines[first_line+j], RVM_SCOPE_WG,
                                  64'h5C00_0000 + 64'(st << 16) + 64'(j << 8));
        p.add(store);
        stores.push_back(store);
        if (j > 0) p.add(make_item(ITEM_DELAY, j % 6));
        for (int k = (j > 16 ? j - 16 : 0); k < j; k++) begin
          rvm_tb_op ld = line_op(RVM_OP_LOAD, lines[first_line+k], RVM_SCOPE_DEV);
          ld.no_data_check = 1;
          p.add(ld);
          loads.push_back(ld);
          load_line.push_back(first_line + k);
          load_round_store.push_back(stores.size() - 1);
        end
        p.add(make_item(ITEM_DRAIN, 0));
      end
      env.start_prog(st % env.num_sms, 5 + st / env.num_sms, p);
    end
    env.wait_idle();
    env.wait_cycles(400);
    burst_watch_on = 0;

    // loads answered between the AW and the B of a write-back of their line with WUSER that was
    // issued in their round
    foreach (loads[n]) begin
      rvm_tb_op ld = loads[n];
      rvm_tb_op store = stores[load_line[n]];
      longint unsigned line = lines[load_line[n]];
      longint unsigned round_start = stores[load_round_store[n]].accept_cycle;
      bit [3:0] poisoned = '0;
      bit [3:0] wrong = '0;
      if (!ld.done) continue;
      for (int i = 0; i < RVM_LANES; i++)
        if (ld.result_err[i] == RVM_ERR_NONE && ld.result[i] != {32'd0, store.req.lane[i].data[31:0]})
          wrong[i/8] = 1;
      foreach (env.axis[p]) begin
        foreach (env.axis[p].burst_log[i]) begin
          axi_write_t wr = env.axis[p].burst_log[i];
          if ((longint'(wr.addr) & ~longint'(127)) != line || wr.user == 0) continue;
          if (wr.aw_cycle < round_start || wr.aw_cycle > ld.done_cycle ||
              burst_b_cycle[p][i] <= ld.done_cycle)
            continue;
          for (int b = 0; b < int'(wr.beats); b++)
            if (wr.user[b]) poisoned[int'(wr.addr[6:5]) + b] = 1;
        end
      end
      if (wrong != 0) begin
        silent_loads++;
        if (silent_loads <= 4)
          env.fail($sformatf(
                   "%s of line %h accepted at cycle %0d, answered at cycle %0d%s: sectors %b returned bytes other than those of the store accepted at cycle %0d without an error",
                   ld.describe(), line, ld.accept_cycle, ld.done_cycle,
                   poisoned != 0 ? $sformatf(", write-back with WUSER on sectors %b unacknowledged",
                                             poisoned) : "",
                   wrong, store.accept_cycle));
      end
      if (poisoned == 0) continue;
      reached++;
      for (int s = 0; s < 4; s++) begin
        if (!poisoned[s]) continue;
        if (data_sectors(ld) [s]) reached_data++;
        else if (wrong[s]) reached_wrong++;
      end
    end
    if (silent_loads > 4)
      env.fail($sformatf("%0d loads in all returned bytes other than the stored ones without an error",
                         silent_loads));

    // A sector once written with WUSER is never cleared in memory again, because no
    // full-sector store follows. A beat with WUSER 0 and fewer strobes keeps the poison.
    begin
      bit user_seen[longint unsigned];
      bit rewritten[longint unsigned];
      bit dropped[longint unsigned];
      foreach (env.written_sector[i]) begin
        longint unsigned sector = env.written_sector[i];
        if (user_seen.exists(sector)) rewritten[sector] = 1;
        if (env.written_user[i]) user_seen[sector] = 1;
        else if (user_seen.exists(sector) && env.written_full[i] && !dropped.exists(sector)) begin
          dropped[sector] = 1;
          if (dropped.num() <= 4)
            env.fail($sformatf("sector %h written at cycle %0d with WUSER 0 and strobes %h after a write with WUSER 1",
                               sector, env.written_cycle[i], env.written_strb[i]));
        end
      end
      poisoned_rewritten = rewritten.num();
      dropped_poison = dropped.num();
      if (dropped_poison > 4)
        env.fail($sformatf("%0d sectors in all lost their poison in a later write", dropped_poison));
    end

    // memory after a write back all: poison, or the stored bytes
    env.stop_collector();
    features.maint_command(RVM_MAINT_WB_ALL);
    begin
      logic [31:0] status;
      longint unsigned start = env.cycle;
      do begin
        features.drain_into_seen(0);
        env.csr_read(CSR_MAINT_STATUS, status);
        if (env.cycle - start > 100000) begin
          env.fail("write back all still busy after 100000 cycles");
          break;
        end
      end while (status[MAINT_STATUS_BUSY]);
      maint_errors_seen = features.maint_errors(status);
      env.wait_cycles(400);
      features.drain_into_seen(0);
    end
    begin
      int bad = 0;
      foreach (stores[n]) begin
        rvm_tb_op store = stores[n];
        for (int s = 0; s < 4; s++) begin
          longint unsigned sector = longint'(store.req.lane[8*s].addr);
          int mismatch = 0;
          if (env.mem.poisoned(sector)) continue;
          for (int i = 8 * s; i < 8 * s + 8; i++)
            for (int b = 0; b < 4; b++)
              if (env.mem.read(longint'(store.req.lane[i].addr) + b) != store.req.lane[i].data[8*b+:8])
                mismatch++;
          if (mismatch == 0) continue;
          bad++;
          if (bad <= 4)
            env.fail($sformatf("memory sector %h after write back all: not poisoned and %0d bytes differ from the store accepted at cycle %0d",
                               sector, mismatch, store.accept_cycle));
        end
      end
      if (bad > 4) env.fail($sformatf("%0d sectors in all neither poisoned nor as stored", bad));
    end
    env.show_records();
    env.note($sformatf(
             "%0d of %0d loads answered between the AW and the B of a write-back of their line with WUSER: %0d poisoned sectors answered DATA, %0d returned other bytes without an error; %0d loads in all read other bytes without an error; %0d sectors written again after a write with WUSER, %0d of them with WUSER 0 and every strobe; write back all counted %0d errors",
             reached, loads.size(), reached_data, reached_wrong, silent_loads, poisoned_rewritten,
             dropped_poison, maint_errors_seen));
    if (reached == 0) env.fail("no load answered while a poisoned write-back of its line was in flight");
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // Every atomic operation, system-shared and not, to a sector whose every R beat fails by
  // SLVERR, DECERR or RUSER. Each lane must be answered with DATA within the answer bound, and
  // each failed beat must leave exactly one slice record.
  task amo_fill_fail();
    rvm_tb_op ops[$];
    longint unsigned sectors[$];
    int kinds[$];
    string kind_name[4] = '{"", "SLVERR", "DECERR", "RUSER"};
    bit reported = 0;
    bit listed;
    env.set_backpressure(0, 100, 100);

    for (int kind = 1; kind <= 3; kind++) begin
      for (int sys = 0; sys < 2; sys++) begin
        for (int amo = 0; amo <= int'(RVM_AMO_FADD); amo++) begin
          int index = ops.size();
          longint unsigned line = 40'h00_070D_0000 + 40'h1080 * index;
          longint unsigned sector = line + 32 * (index % 4);
          longint unsigned word = sector + 8 * ((index / 4) % 4);
          bit wide = amo != int'(RVM_AMO_FADD);
          rvm_scope_e scope = !sys ? RVM_SCOPE_WG : (amo % 2) ? RVM_SCOPE_SYS : RVM_SCOPE_DEV;
          rvm_tb_op o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, wide ? 2'd3 : 2'd2, scope,
                                 RVM_POL_NORMAL);
          o.req.amo = rvm_amo_e'(amo);
          o.req.sys_shared = sys;
          set_lane(o, 0, word, 64'h8000_0000_0000_0011 + 64'(index), initial_word(word));
          if (kind == 3) env.mem.poison[sector] = 1;
          else foreach (env.axis[p]) env.axis[p].read_fault_always[sector] = kind;
          ops.push_back(o);
          sectors.push_back(sector);
          kinds.push_back(kind);
        end
      end
    end
    env.start_collector();

    // The atomics are spread out so that the record collector keeps up with one record per
    // failed beat and the queue never drops one.
    foreach (ops[k]) begin
      rvm_tb_prog p = new();
      p.add(make_item(ITEM_DELAY, 10 * k));
      p.add(ops[k]);
      env.start_prog(k % env.num_sms, k / env.num_sms, p);
    end
    listed = 0;

    // Wait for every answer, up to the bound after each acceptance. The testbench's own
    // watchdog ends a run in which nothing is answered for 10000 cycles, so the atomics still
    // waiting are listed after 5000.
    forever begin
      int waiting = 0;
      bit late = 0;
      @(env.tick);
      foreach (ops[k]) begin
        if (ops[k].done) continue;
        waiting++;
        if (ops[k].accepted && env.cycle - 1 - ops[k].accept_cycle >= ANSWER_BOUND) late = 1;
        if (ops[k].accepted && env.cycle - 1 - ops[k].accept_cycle == 5000 && !listed) begin
          int count[4][2];
          int beats = 0;
          string text = "";
          foreach (count[i, j]) count[i][j] = 0;
          foreach (ops[j]) if (!ops[j].done) count[kinds[j]][ops[j].req.sys_shared]++;
          for (int kind = 1; kind <= 3; kind++)
            text = {text, $sformatf(" %s %0d and %0d", kind_name[kind], count[kind][0],
                                    count[kind][1])};
          foreach (env.axis[p]) foreach (env.axis[p].failed_beats[a]) beats += env.axis[p].failed_beats[a];
          env.note($sformatf("5000 cycles after an acceptance, atomics still waiting, not system-shared and system-shared:%s; %0d failed R beats so far",
                             text, beats));
          listed = 1;
        end
      end
      if (waiting == 0) break;
      if (late) begin
        string list = "";
        int shown = 0;
        foreach (ops[k]) begin
          if (ops[k].done) continue;
          shown++;
          list = {list, $sformatf("\n  %s amo %0d sys_shared %0d to %h, accepted at cycle %0d",
                                  kind_name[kinds[k]], ops[k].req.amo, ops[k].req.sys_shared,
                                  ops[k].req.lane[0].addr, ops[k].accept_cycle)};
        end
        env.fail($sformatf("%0d of %0d atomics to failing sectors not answered when the first of them had waited %0d cycles since its acceptance:%s",
                           shown, ops.size(), ANSWER_BOUND, list));
        reported = 1;
        break;
      end
    end
    if (reported) begin
      foreach (env.axis[p]) begin
        int beats = 0;
        foreach (env.axis[p].failed_beats[a]) beats += env.axis[p].failed_beats[a];
        env.note($sformatf("axi%0d: %0d failed R beats on %0d sectors", p, beats,
                           env.axis[p].failed_beats.num()));
      end
      return;
    end

    // lanes
    foreach (ops[k]) begin
      if (ops[k].result_err[0] != RVM_ERR_DATA)
        env.fail($sformatf("%s amo %0d sys_shared %0d to %h: lane answered err %0d, expected %0d",
                           kind_name[kinds[k]], ops[k].req.amo, ops[k].req.sys_shared,
                           ops[k].req.lane[0].addr, ops[k].result_err[0], RVM_ERR_DATA));
    end

    // one slice record per failed beat
    env.wait_cycles(200);
    env.stop_collector();
    env.show_records();
    if (env.overflow_count != 0)
      env.fail($sformatf("%0d records dropped, the records cannot be matched to the failed beats",
                         env.overflow_count));
    foreach (sectors[k]) begin
      int beats = 0;
      int records = 0;
      rvm_event_e want = kinds[k] == 3 ? RVM_EV_POISON_READ : RVM_EV_AXI_READ;
      foreach (env.axis[p]) if (env.axis[p].failed_beats.exists(sectors[k]))
        beats += env.axis[p].failed_beats[sectors[k]];
      foreach (env.seen_records[i]) begin
        rvm_err_rec_t r = env.seen_records[i];
        if (longint'(r.addr) != sectors[k]) continue;
        records++;
        if (r.event_type != want || r.unit != RVM_UNIT_SLICE || r.warp_valid ||
            int'(r.index) != int'(rvm_slice_of(rvm_line_t'(sectors[k] >> 7), env.hash_active,
                                               env.slice_bits, env.set_bits)) ||
            (want == RVM_EV_POISON_READ && r.syndrome != 0))
          env.fail($sformatf("record of sector %h: event %0d unit %0d index %0d warp valid %0d syndrome %0d, expected event %0d from its slice",
                             sectors[k], r.event_type, r.unit, r.index, r.warp_valid, r.syndrome,
                             want));
      end
      if (beats == 0) env.fail($sformatf("sector %h was never read", sectors[k]));
      if (records != beats)
        env.fail($sformatf("sector %h: %0d records for %0d failed R beats", sectors[k], records,
                           beats));
    end
    foreach (env.seen_records[i]) begin
      int hits[$] = sectors.find_index(x) with (x == longint'(env.seen_records[i].addr));
      if (hits.size() == 0)
        env.fail($sformatf("record event %0d of address %h outside the failing sectors",
                           env.seen_records[i].event_type, env.seen_records[i].addr));
    end
  endtask
endclass
