// mode writes against an idle apply, atomics and forwarding after double errors, failed atomic fills,
// atomics in an L2 set under eviction pressure

// atomic requests presented at an SM port and not yet answered, in all and per line
class rvm_tb_amo_flight;
  int atomics;
  int on_line[longint unsigned];

  function void count(rvm_tb_op op, int step);
    bit lines[longint unsigned];
    atomics += step;
    for (int i = 0; i < RVM_LANES; i++)
      if (op.req.lane_mask[i]) lines[longint'(op.req.lane[i].addr) & ~longint'(127)] = 1;
    foreach (lines[line]) on_line[line] = (on_line.exists(line) ? on_line[line] : 0) + step;
  endfunction

  function int on(longint unsigned line);
    return on_line.exists(line) ? on_line[line] : 0;
  endfunction
endclass

// A fixed program whose atomics are counted while outstanding. With forget set, a lane answered
// DATA leaves its word unknown to the model, because that atomic may or may not have updated it.
// The program must then drain after each atomic, so that no later atomic was predicted from it.
class rvm_tb_prog_amo_counted extends rvm_tb_prog;
  rvm_tb_amo_flight flight;
  bit forget;

  function new(rvm_tb_amo_flight flight, bit forget);
    this.flight = flight;
    this.forget = forget;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o = super.next(env, sm, warp, outstanding, now);
    if (o != null && o.req.op == RVM_OP_ATOMIC) flight.count(o, 1);
    return o;
  endfunction

  virtual function void complete(rvm_tb_env env, rvm_tb_op op);
    if (op.req.op != RVM_OP_ATOMIC) return;
    flight.count(op, -1);
    if (!forget) return;
    for (int i = 0; i < RVM_LANES; i++)
      if (op.req.lane_mask[i] && op.result_err[i] == RVM_ERR_DATA)
        env.ref_model.amo_unknown[longint'(op.req.lane[i].addr)] = 1;
  endfunction
endclass

// compare-and-swap increments per word, as their answers report them
class rvm_tb_cas_tally;
  int wins[longint unsigned];
  int unknown[longint unsigned];
  logic [63:0] win_olds[longint unsigned][$];
  int tries;
  int misses;
  longint unsigned longest;

  function void add_word(longint unsigned word);
    wins[word] = 0;
    unknown[word] = 0;
    win_olds[word] = {};
  endfunction

  function void win(longint unsigned word, logic [63:0] old_value);
    wins[word]++;
    win_olds[word].push_back(old_value);
  endfunction
endclass

// CAS loops between a DEV acquire and a DEV release. Each try compares with the value last seen
// and swaps in that value plus one, and a failed try takes the old value returned as its guess.
class rvm_tb_prog_cas_loop extends rvm_tb_prog;
  rvm_tb_amo_flight flight;
  rvm_tb_cas_tally tally;
  rvm_tb_rng rng;
  longint unsigned words[$];
  logic [63:0] guess[longint unsigned];
  longint unsigned word;
  int lane;
  int wins_left;
  int tries_left;
  bit opened;
  bit closed;
  rvm_tb_op waiting;
  longint unsigned resume_cycle;

  function new(rvm_tb_amo_flight flight, rvm_tb_cas_tally tally, longint unsigned seed,
               longint unsigned words[$], logic [63:0] start[longint unsigned], int wins,
               int tries);
    this.flight = flight;
    this.tally = tally;
    rng = new(seed);
    this.words = words;
    foreach (words[k]) guess[words[k]] = start[words[k]];
    word = words[rng.below(words.size())];
    wins_left = wins;
    tries_left = tries;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    if (waiting != null || now < resume_cycle) return null;
    if (!opened) begin
      opened = 1;
      waiting = make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV);
      return waiting;
    end
    if (wins_left > 0 && tries_left > 0) begin
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3,
                   rng.percent(50) ? RVM_SCOPE_DEV : RVM_SCOPE_WG, RVM_POL_NORMAL);
      o.req.amo = RVM_AMO_CAS;
      lane = rng.below(RVM_LANES);
      set_lane(o, lane, word, guess[word] + 64'd1, guess[word]);
      tries_left--;
      flight.count(o, 1);
      waiting = o;
      return o;
    end
    if (!closed) begin
      closed = 1;
      waiting = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV);
      return waiting;
    end
    return null;
  endfunction

  virtual function void complete(rvm_tb_env env, rvm_tb_op op);
    if (op != waiting) return;
    waiting = null;
    if (op.req.op != RVM_OP_ATOMIC) return;
    flight.count(op, -1);
    tally.tries++;
    if (op.done_cycle - op.accept_cycle > tally.longest)
      tally.longest = op.done_cycle - op.accept_cycle;

    // other error codes fail at the scoreboard
    if (op.result_err[lane] == RVM_ERR_DATA) begin
      tally.unknown[word]++;
      resume_cycle = env.cycle + rng.below(16);
    end else if (op.result_err[lane] == RVM_ERR_NONE) begin
      if (op.result[lane] == guess[word]) begin
        tally.win(word, op.result[lane]);
        guess[word] = guess[word] + 64'd1;
        wins_left--;
        if (rng.percent(50)) word = words[rng.below(words.size())];
        resume_cycle = env.cycle + rng.below(24);
      end else begin
        tally.misses++;
        guess[word] = op.result[lane];
      end
    end
  endfunction

  virtual function bit finished();
    return closed && waiting == null;
  endfunction
endclass

// AXI bursts of the lines of one L2 set, seen at the port handshakes
class rvm_tb_set_watch;
  rvm_tb_env env;
  rvm_tb_amo_flight flight;
  longint unsigned set_line;
  longint unsigned set_mask;
  bit amo_line[longint unsigned];
  bit sector_read[longint unsigned];
  bit running;
  bit stop;
  int unsigned fills;
  int unsigned fills_in_flight;
  int unsigned write_backs;
  int unsigned write_backs_in_flight;
  int unsigned sector_rereads;
  int unsigned amo_fills;
  int unsigned amo_write_backs;
  int unsigned amo_write_backs_busy;

  // lines agree with set_line in the line address bits of set_mask
  function new(rvm_tb_env env, rvm_tb_amo_flight flight, longint unsigned set_line,
               longint unsigned set_mask);
    this.env = env;
    this.flight = flight;
    this.set_line = set_line;
    this.set_mask = set_mask;
  endfunction

  function bit in_set(longint unsigned line_addr);
    return (((line_addr ^ set_line) >> 7) & set_mask) == 0;
  endfunction

  task run();
    running = 1;
    while (!stop) begin
      @(env.tick);
      if (env.in_reset) continue;
      foreach (env.axis[p]) begin
        rvm_tb_axi a = env.axis[p];
        if (a.ar_valid_in && a.ar_ready) begin
          longint unsigned line_addr = longint'(a.ar_in.addr) & ~longint'(127);
          if (in_set(line_addr)) begin
            fills++;
            if (flight.atomics > 0) fills_in_flight++;
            if (amo_line.exists(line_addr)) amo_fills++;
            for (int k = 0; k <= int'(a.ar_in.len); k++) begin
              longint unsigned sector = (longint'(a.ar_in.addr) & ~longint'(31)) + 32 * k;
              if (sector_read.exists(sector)) sector_rereads++;
              sector_read[sector] = 1;
            end
          end
        end
        if (a.aw_valid_in && a.aw_ready) begin
          longint unsigned line_addr = longint'(a.aw_in.addr) & ~longint'(127);
          if (in_set(line_addr)) begin
            write_backs++;
            if (flight.atomics > 0) write_backs_in_flight++;
            if (amo_line.exists(line_addr)) begin
              amo_write_backs++;
              if (flight.on(line_addr) > 0) amo_write_backs_busy++;
            end
          end
        end
      end
    end
    running = 0;
  endtask
endclass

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

  // lines read back after atomics to clean sectors, and those atomics
  longint unsigned checked_lines[$];
  int checked_index[longint unsigned];
  rvm_tb_op victims[$];
  int victim_at[longint unsigned];
  int excuse_from;

  // failures shown in full, and those only counted
  int shown;
  int hidden;

  // words of the set pressure test: kind, value before the epoch, and what the answers showed
  localparam int WORD_COUNTER = 0;
  localparam int WORD_SUM = 1;
  localparam int WORD_CAS = 2;
  localparam int WORD_EXCH = 3;
  localparam int WORD_PRIVATE = 4;
  int word_kind[longint unsigned];
  logic [63:0] word_start[longint unsigned];
  int ok_lanes[longint unsigned];
  int data_lanes[longint unsigned];
  logic [63:0] ok_olds[longint unsigned][$];
  logic [31:0] ok_sum[longint unsigned];
  logic [31:0] data_addends[longint unsigned][$];
  logic [63:0] exch_written[longint unsigned][$];
  rvm_tb_cas_tally cas_tally;
  int words_unchecked;
  rvm_tb_set_watch set_watch;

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
      "sys_amo_double_clean": sys_amo_double_clean();
      "amo_double_locks": amo_double_locks();
      "amo_set_pressure", "amo_set_pressure_double": amo_set_pressure();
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
    maint_drained(RVM_MAINT_WB_ALL, maint_errors_seen);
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

  function void report(string msg);
    if (shown < 12) begin
      shown++;
      env.fail(msg);
    end else hidden++;
  endfunction

  function void report_hidden();
    if (hidden != 0) env.fail($sformatf("%0d further failures not shown", hidden));
  endfunction

  function void clear_victims();
    checked_lines.delete();
    checked_index.delete();
    victims.delete();
    victim_at.delete();
    excuse_from = 0;
  endfunction

  function void add_checked_line(longint unsigned line);
    checked_index[line] = checked_lines.size();
    checked_lines.push_back(line);
  endfunction

  function void add_victim(rvm_tb_op amo);
    longint unsigned word = longint'(amo.req.lane[0].addr);
    victim_at[word & ~longint'(31)] = victims.size();
    victims.push_back(amo);
  endfunction

  function longint unsigned victim_word(int k);
    return longint'(victims[k].req.lane[0].addr);
  endfunction

  function int victim_bytes(int k);
    return victims[k].req.size == RVM_SIZE_8 ? 8 : 4;
  endfunction

  function logic [63:0] victim_old(int k);
    logic [63:0] v = initial_word(victim_word(k));
    return victim_bytes(k) == 8 ? v : {32'd0, v[31:0]};
  endfunction

  function logic [63:0] victim_new(int k);
    rvm_tb_op a = victims[k];
    return amo_result(rvm_amo_e'(a.req.amo), victim_bytes(k) == 8, victim_old(k),
                      a.req.lane[0].data, a.req.lane[0].compare);
  endfunction

  function bit victim_hit(int k);
    return victims[k].result_err[0] == RVM_ERR_DATA;
  endfunction

  function string victim_text(int k);
    rvm_tb_op a = victims[k];
    return $sformatf("atomic %0d (sys_shared %0d) to %h accepted at cycle %0d, answered at cycle %0d with err %0d",
                     a.req.amo, a.req.sys_shared, a.req.lane[0].addr, a.accept_cycle,
                     a.done_cycle, a.result_err[0]);
  endfunction

  function string after_victim(longint unsigned sector);
    return victim_at.exists(sector) ? {", after the ", victim_text(victim_at[sector])} : "";
  endfunction

  function int record_count(rvm_event_e ev, longint unsigned addr, int from);
    int n = 0;
    for (int i = from; i < env.seen_records.size(); i++)
      if (env.seen_records[i].event_type == ev && longint'(env.seen_records[i].addr) == addr) n++;
    return n;
  endfunction

  // A sector that its atomic updated is dirty, unless the line is system-shared, and a double
  // error found on it later poisons it legally. An atomic answered DATA may have updated its word
  // as well, so its sector is excused by a second ECC_DOUBLE record, the first being its own,
  // unless memory shows the word unchanged.
  function bit poison_excused(longint unsigned sector, bit dirty_possible);
    int k;
    if (!dirty_possible || !victim_at.exists(sector)) return 0;
    k = victim_at[sector];
    if (victim_hit(k) && word_unchanged(k)) return 0;
    return record_count(RVM_EV_ECC_DOUBLE, sector, excuse_from) > (victim_hit(k) ? 1 : 0);
  endfunction

  function bit word_unchanged(int k);
    return victim_new(k) != victim_old(k) &&
        memory_word(victim_word(k), victim_bytes(k)) == victim_old(k);
  endfunction

  // A clean sector that an atomic met with a double error is invalidated, and it is dirty
  // afterwards only when the atomic updated its word, so memory must not receive it again with
  // the word unchanged.
  function int kept_dirty(string what, output int updated, output int same);
    int bad = 0;
    updated = 0;
    same = 0;
    foreach (victims[k]) begin
      longint unsigned sector = victim_word(k) & ~longint'(31);
      int beat = -1;
      if (!victim_hit(k)) continue;
      foreach (env.written_sector[i])
        if (env.written_sector[i] == sector && env.written_strb[i] != 0) beat = i;
      if (beat < 0) continue;
      if (victim_new(k) == victim_old(k)) same++;
      else if (!word_unchanged(k)) updated++;
      else begin
        bad++;
        report($sformatf("%s: sector %h written to memory at cycle %0d with WUSER %0d and its atomic's word unchanged (%h), so it was kept valid and dirty%s%s",
                         what, sector, env.written_cycle[beat], env.written_user[beat],
                         victim_old(k), after_victim(sector), double_records(sector)));
      end
    end
    return bad;
  endfunction

  function string double_records(longint unsigned sector);
    return $sformatf(", %0d ECC_DOUBLE records of the sector",
                     record_count(RVM_EV_ECC_DOUBLE, sector, excuse_from));
  endfunction

  // the values a 4-byte lane of a checked line may hold: the initial bytes, or in an atomic's word
  // its new value, and its old value as well when the atomic was answered DATA
  function void lane_values(longint unsigned addr, output logic [31:0] want,
                            output logic [31:0] also);
    longint unsigned sector = addr & ~longint'(31);
    int k;
    longint unsigned word;
    want = 32'(initial_word(addr & ~longint'(7)) >> (8 * (addr % 8)));
    also = want;
    if (!victim_at.exists(sector)) return;
    k = victim_at[sector];
    word = victim_word(k);
    if (addr < word || addr >= word + victim_bytes(k)) return;
    want = 32'(victim_new(k) >> (8 * (addr - word)));
    also = victim_hit(k) ? 32'(victim_old(k) >> (8 * (addr - word))) : want;
  endfunction

  // One DEV load of every checked line, its lanes checked against the values above. A lane
  // answered DATA needs an ECC_DOUBLE record of its sector made while the loads ran, and a
  // POISON_READ record shows that memory holds the sector poisoned. Eight warps load, so that
  // the record queue keeps up.
  task read_phase(string phase, bit sys_shared, bit dirty_possible, output int failures);
    rvm_tb_op loads[$];
    int first;
    int unsigned dropped = env.overflow_count;
    int warps = 8;
    int data_sectors_seen = 0;
    failures = 0;
    env.start_collector();
    first = env.seen_records.size();
    foreach (checked_lines[i]) begin
      rvm_tb_op ld = line_op(RVM_OP_LOAD, checked_lines[i], RVM_SCOPE_DEV);
      ld.req.sys_shared = sys_shared;
      ld.no_data_check = 1;
      loads.push_back(ld);
    end
    for (int w = 0; w < warps; w++) begin
      rvm_tb_prog p = new();
      for (int i = w; i < loads.size(); i += warps) begin
        p.add(loads[i]);
        p.add(make_item(ITEM_DRAIN, 0));
      end
      env.start_prog(w % env.num_sms, 8 + w / env.num_sms, p);
    end
    env.wait_idle();
    env.stop_collector();
    dropped = env.overflow_count - dropped;

    foreach (loads[i]) begin
      rvm_tb_op ld = loads[i];
      if (!ld.done) continue;
      for (int s = 0; s < 4; s++) begin
        longint unsigned sector = checked_lines[i] + 32 * s;
        string what = $sformatf("%s: load of line %h accepted at cycle %0d, answered at cycle %0d",
                                phase, checked_lines[i], ld.accept_cycle, ld.done_cycle);
        bit excused = poison_excused(sector, dirty_possible);
        bit data = 0;
        string wrong = "";
        for (int lane = 8 * s; lane < 8 * s + 8; lane++) begin
          logic [31:0] want, also;
          if (ld.result_err[lane] == RVM_ERR_DATA) begin
            data = 1;
            continue;
          end
          lane_values(checked_lines[i] + 4 * lane, want, also);
          if (wrong == "" && ld.result_err[lane] == RVM_ERR_NONE && ld.result[lane] != 64'(want) &&
              ld.result[lane] != 64'(also))
            wrong = $sformatf("lane %0d returned %h without an error, expected %h%s", lane,
                              ld.result[lane], want, also != want ? $sformatf(" or %h", also) : "");
        end
        data_sectors_seen += data;
        if (record_count(RVM_EV_POISON_READ, sector, first) != 0 && !excused) begin
          failures++;
          report($sformatf("%s: sector %h came from memory with RUSER 1 (POISON_READ record)%s%s",
                           what, sector, after_victim(sector), double_records(sector)));
        end else if (data && !excused && record_count(RVM_EV_ECC_DOUBLE, sector, first) == 0) begin
          failures++;
          report($sformatf("%s: sector %h answered DATA with no ECC_DOUBLE record of it made by these loads%s%s%s",
                           what, sector, after_victim(sector), double_records(sector),
                           dropped != 0 ? $sformatf(" (%0d records dropped at a full queue)", dropped) : ""));
        end
        if (wrong != "") begin
          failures++;
          report($sformatf("%s: sector %h %s%s", what, sector, wrong, after_victim(sector)));
        end
      end
    end
    env.note($sformatf("%s: %0d line loads, %0d sectors answered DATA, %0d read back wrong, %0d records dropped",
                       phase, loads.size(), data_sectors_seen, failures, dropped));
  endtask

  // W beats with WUSER to sectors of checked lines
  function int wuser_beats(string what, bit dirty_possible);
    int bad = 0;
    foreach (env.written_sector[i]) begin
      longint unsigned sector = env.written_sector[i];
      if (!env.written_user[i] || !checked_index.exists(sector & ~longint'(127))) continue;
      if (poison_excused(sector, dirty_possible)) continue;
      bad++;
      report($sformatf("%s: W beat of sector %h with WUSER 1 and strobes %h at cycle %0d, though memory held its latest bytes%s%s",
                       what, sector, env.written_strb[i], env.written_cycle[i],
                       after_victim(sector), double_records(sector)));
    end
    return bad;
  endfunction

  // W beats of sectors that an atomic met with a double error, which the atomic rule allows
  // when the atomic updated its word
  function int written_after_data(bit with_user);
    int n = 0;
    foreach (env.written_sector[i]) begin
      longint unsigned sector = env.written_sector[i];
      if (!victim_at.exists(sector) || env.written_strb[i] == 0) continue;
      if (victim_hit(victim_at[sector]) && env.written_user[i] == with_user) n++;
    end
    return n;
  endfunction

  // memory's copy of every sector of the checked lines
  function int memory_copies(string what, bit dirty_possible);
    int bad = 0;
    foreach (checked_lines[i]) begin
      for (int s = 0; s < 4; s++) begin
        longint unsigned sector = checked_lines[i] + 32 * s;
        string wrong = "";
        if (poison_excused(sector, dirty_possible)) continue;
        if (env.mem.poisoned(sector)) wrong = "poisoned";
        for (int b = 0; b < 32 && wrong == ""; b += 4) begin
          logic [31:0] want, also, seen;
          lane_values(sector + b, want, also);
          seen = 32'(memory_word(sector + b, 4));
          if (seen != want && seen != also)
            wrong = $sformatf("%h at %h, expected %h%s", seen, sector + b, want,
                              also != want ? $sformatf(" or %h", also) : "");
        end
        if (wrong == "") continue;
        bad++;
        report($sformatf("%s: sector %h %s%s%s", what, sector, wrong, after_victim(sector),
                         double_records(sector)));
      end
    end
    return bad;
  endfunction

  // a maintenance operation of the whole L2, draining the record queue while it runs
  task maint_drained(rvm_maint_op_e op, output int unsigned errors_counted);
    logic [31:0] status;
    longint unsigned start = env.cycle;
    features.maint_command(op);
    do begin
      features.drain_into_seen(0);
      env.csr_read(CSR_MAINT_STATUS, status);
      if (env.cycle - start > 100000) begin
        env.fail($sformatf("%s still busy after 100000 cycles", op.name()));
        break;
      end
    end while (status[MAINT_STATUS_BUSY]);
    errors_counted = features.maint_errors(status);
    env.wait_cycles(400);
    features.drain_into_seen(0);
  endtask

  // A DEV load makes each line resident and clean, then a system-shared atomic updates one word
  // of one sector, with double flips on 10% of the L2 data reads. An atomic whose read meets an
  // uncorrectable error must leave memory's copy of its clean sector good, apart from its own
  // word, so no write of these lines carries WUSER, and the lines read back through the L2 and,
  // after an invalidate all, from memory hold the initial bytes and each atomic's old or new value.
  task sys_amo_double_clean();
    int warps = 16;
    int trials = 10;
    int hits = 0;
    int strobe_errors = 0;
    int wuser = 0;
    int memory_bad = 0;
    int reads_l2 = 0;
    int reads_memory = 0;
    int poison_writes;
    int beats_before;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("sys_amo_double_clean needs +rvm_flip_width=288 and double flips only");
    clear_victims();
    env.set_backpressure(0, 100, 100);
    env.defer_data = 1;
    env.log_writes = 1;
    env.start_collector();

    // warm load and atomic per line
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog p = new();
        for (int t = 0; t < trials; t++) begin
          int index = (s * warps + w) * trials + t;
          longint unsigned line = 40'h00_0094_0000 + 40'h1080 * index;
          longint unsigned word = line + 32 * (index % 4) + 8 * ((index / 4) % 4);
          bit wide = index % 11 != 10;
          rvm_tb_op warm = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
          rvm_tb_op amo = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, wide ? 2'd3 : 2'd2,
                                   rvm_scope_e'(2'(index % 3)), RVM_POL_NORMAL);
          warm.req.sys_shared = 1;
          warm.no_data_check = 1;
          amo.req.sys_shared = 1;
          amo.req.amo = wide ? rvm_amo_e'(index % 10) : RVM_AMO_FADD;
          set_lane(amo, 0, word,
                   wide ? 64'h0F1E_2D3C_4B5A_6978 ^ (64'(index) << 32) : 64'h3FC0_0000 + 64'(index),
                   (index % 2) ? initial_word(word) : 64'(index));
          add_checked_line(line);
          add_victim(amo);
          p.add(warm);
          p.add(make_item(ITEM_DRAIN, 0));
          p.add(amo);
          p.add(make_item(ITEM_DRAIN, 0));
        end
        env.start_prog(s, 4 + w, p);
      end
    end
    env.wait_idle();
    env.stop_collector();

    // old values of the atomics answered without an error
    foreach (victims[k]) begin
      rvm_tb_op a = victims[k];
      if (!a.done) continue;
      if (victim_hit(k)) hits++;
      else if (a.result_err[0] != RVM_ERR_NONE || a.result[0] != victim_old(k))
        report($sformatf("%s: old value %h, expected err 0 and %h", victim_text(k), a.result[0],
                         victim_old(k)));
    end

    // W beats of these lines write the atomic's word alone
    foreach (env.written_sector[i]) begin
      longint unsigned sector = env.written_sector[i];
      logic [31:0] allowed = '0;
      if (!checked_index.exists(sector & ~longint'(127))) continue;
      if (victim_at.exists(sector)) begin
        int k = victim_at[sector];
        allowed = ((32'd1 << victim_bytes(k)) - 1) << (victim_word(k) % 32);
      end
      if ((env.written_strb[i] & ~allowed) == 0) continue;
      strobe_errors++;
      report($sformatf("W beat of sector %h at cycle %0d with strobes %h, only %h may be written%s",
                       sector, env.written_cycle[i], env.written_strb[i], allowed,
                       after_victim(sector)));
    end

    wuser = wuser_beats("system-shared atomics", 0);

    // the L2 copy, then memory's copy after every line has left the L2
    read_phase("loads after the atomics", 1, 0, reads_l2);
    beats_before = env.written_sector.size();
    features.maint_run(RVM_MAINT_INV_ALL, 0, "invalidate all after the system-shared atomics");
    features.drain_into_seen(0);
    for (int i = beats_before; i < env.written_sector.size(); i++)
      if (checked_index.exists(env.written_sector[i] & ~longint'(127)))
        report($sformatf("invalidate all: W beat of sector %h with WUSER %0d at cycle %0d, though a system-shared line is never dirty%s",
                         env.written_sector[i], env.written_user[i], env.written_cycle[i],
                         after_victim(env.written_sector[i])));
    memory_bad = memory_copies("memory after invalidate all", 0);
    read_phase("loads after invalidate all", 1, 0, reads_memory);

    poison_writes = env.count_records(RVM_EV_POISON_WRITE);
    if (poison_writes != 0)
      report($sformatf("%0d POISON_WRITE records, though every line is system-shared and never dirty",
                       poison_writes));
    env.show_records();
    env.note($sformatf("%0d of %0d system-shared atomics to clean sectors answered DATA; %0d W beats with WUSER, %0d with other strobes, %0d sectors wrong in memory, %0d and %0d sectors read back wrong through the L2 and from memory",
                       hits, victims.size(), wuser, strobe_errors, memory_bad, reads_l2,
                       reads_memory));
    if (hits == 0) env.fail("no system-shared atomic met a double error in its own read");
    report_hidden();
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // Atomics to clean resident sectors while partial stores and atomics of other warps keep
  // read-modify-writes of other sectors of the same slice in flight, with double flips on 8% of
  // the L2 data reads. An atomic whose read meets an uncorrectable error leaves its clean sector
  // invalid, or valid with its own word updated. No later load of the sector may be answered DATA
  // without an error of its own, none may return other bytes, memory never receives the sector
  // with the word unchanged, and a write of the sector carries WUSER only after a later read of
  // it met a double error. Each epoch takes new lines and ends with an invalidate all.
  //
  // A victim counts as raced when read-modify-writes of at least eight other sectors of its
  // slice were in flight between its acceptance and its answer, as far as the ports show:
  // atomics answered after its acceptance and accepted before its answer, and stores accepted
  // from 24 cycles before its acceptance up to its answer. +rvm_rmw_rounds=N sets the number of
  // read-modify-writes per filler warp, and 0 leaves the slices unloaded for comparison.
  task amo_double_locks();
    int epochs = 6;
    int victim_lines = 48;
    int filler_lines = 16;
    int filler_warps = 24;
    int victim_warps = 16;
    int rounds = 64;
    int locks = 8;
    int victims_all = 0;
    int hits = 0;
    int raced = 0;
    int raced_hits = 0;
    longint unsigned busy_sum = 0;
    int reads_l2 = 0;
    int reads_memory = 0;
    int memory_bad = 0;
    int wuser = 0;
    int written = 0;
    int written_user = 0;
    int written_updated = 0;
    int written_same = 0;
    int unchanged = 0;
    int failed_epochs = 0;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("amo_double_locks needs +rvm_flip_width=288 and double flips only");
    void'($value$plusargs("rvm_rmw_rounds=%d", rounds));
    env.set_backpressure(0, 100, 100);
    env.defer_data = 1;
    env.log_writes = 1;

    for (int e = 0; e < epochs; e++) begin
      longint unsigned epoch_base = 40'h00_00A0_0000 + 40'h0010_0000 * e;
      longint unsigned fillers[][$];
      rvm_tb_op filler_ops[$];
      int filler_slice[$];
      longint unsigned filler_sector[$];
      longint unsigned filler_second[$];
      int epoch_hits = 0;
      int epoch_raced_hits = 0;
      int failures_before = shown + hidden;
      int read_failures;
      int unsigned maint_errors_seen;
      clear_victims();
      env.start_collector();

      // victim and filler lines, resident and clean
      for (int i = 0; i < victim_lines * env.num_slices; i++)
        add_checked_line(features.nth_line_in_slice(epoch_base, i % env.num_slices,
                                                    i / env.num_slices));
      fillers = new[env.num_slices];
      foreach (fillers[sl])
        for (int j = 0; j < filler_lines; j++)
          fillers[sl].push_back(features.nth_line_in_slice(epoch_base + 40'h4_0000, sl, j));
      begin
        longint unsigned warm[$] = checked_lines;
        int warm_warps = 16 * env.num_sms;
        foreach (fillers[sl]) foreach (fillers[sl][j]) warm.push_back(fillers[sl][j]);
        for (int w = 0; w < warm_warps; w++) begin
          rvm_tb_prog p = new();
          for (int i = w; i < warm.size(); i += warm_warps) begin
            rvm_tb_op ld = line_op(RVM_OP_LOAD, warm[i], RVM_SCOPE_DEV);
            ld.no_data_check = 1;
            p.add(ld);
          end
          env.start_prog(w % env.num_sms, 8 + w / env.num_sms, p);
        end
        env.wait_idle();
      end
      excuse_from = env.seen_records.size();

      // one atomic to every sector of the victim lines
      foreach (checked_lines[i]) begin
        for (int s = 0; s < 4; s++) begin
          int k = 4 * i + s;
          longint unsigned word = checked_lines[i] + 32 * s + 8 * ((i + s + e) % 4);
          rvm_tb_op amo = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG,
                                   RVM_POL_NORMAL);
          amo.req.amo = rvm_amo_e'((k + e) % 10);
          set_lane(amo, 0, word, 64'h7A69_5848_3726_1504 ^ (64'(k) << 24) ^ 64'(e),
                   (k % 2) ? initial_word(word) : 64'(k));
          add_victim(amo);
        end
      end
      for (int v = 0; v < victim_warps * env.num_sms; v++) begin
        rvm_tb_prog p = new();
        p.add(make_item(ITEM_DELAY, 100 + 3 * v));
        for (int k = v; k < victims.size(); k += victim_warps * env.num_sms) begin
          p.add(victims[k]);
          p.add(make_item(ITEM_DELAY, rng.range(20, 100)));
        end
        env.start_prog(v % env.num_sms, filler_warps + v / env.num_sms, p);
      end

      // read-modify-writes of the filler sectors: partial stores, two-lane atomics and partial
      // stores to lines not yet in the L2
      for (int m = 0; m < env.num_sms; m++) begin
        for (int w = 0; w < filler_warps; w++) begin
          rvm_tb_prog p = new();
          int sl = w % env.num_slices;
          int wi = (m * filler_warps + w) / env.num_slices;
          for (int r = 0; r < rounds; r++) begin
            int q = (wi * 5 + r * 7) % (4 * filler_lines);
            longint unsigned line = fillers[sl][q/4];
            longint unsigned sector = line + 32 * (q % 4);
            longint unsigned second = 0;
            rvm_tb_op o;
            case ((r + w) % 4)
              2: begin
                second = line + 32 * ((q + 2) % 4);
                o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
                o.req.amo = RVM_AMO_ADD;
                set_lane(o, 0, sector + 8 * (wi % 4), 64'(r + 1));
                set_lane(o, 1, second + 8 * (wi % 4), 64'(r + 1));
              end
              3: begin
                longint unsigned fresh = features.nth_line_in_slice(epoch_base + 40'h8_0000, sl,
                                                                    wi * (rounds / 4) + r / 4);
                sector = fresh + 32 * (r % 4);
                o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
                set_lane(o, 0, sector + 4 * (wi % 8), 64'h5300_0000 + 64'(r));
              end
              default: begin
                o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
                set_lane(o, 0, sector + 4 * ((wi + r) % 8), 64'h5100_0000 + 64'(wi << 8) + 64'(r));
              end
            endcase
            p.add(o);
            filler_ops.push_back(o);
            filler_slice.push_back(sl);
            filler_sector.push_back(sector);
            filler_second.push_back(second);
          end
          env.start_prog(m, w, p);
        end
      end
      env.wait_idle();
      env.stop_collector();

      // victims answered DATA, and the other read-modify-writes of their slice meanwhile
      foreach (victims[k]) begin
        rvm_tb_op a = victims[k];
        int sl = int'(rvm_slice_of(rvm_line_t'(victim_word(k) >> 7), env.hash_active,
                                   env.slice_bits, env.set_bits));
        bit sectors[longint unsigned];
        foreach (filler_ops[f]) begin
          rvm_tb_op o = filler_ops[f];
          if (filler_slice[f] != sl || !o.accepted || o.accept_cycle > a.done_cycle) continue;
          if (o.req.op == RVM_OP_ATOMIC ? o.done_cycle < a.accept_cycle :
              o.accept_cycle + 24 < a.accept_cycle)
            continue;
          sectors[filler_sector[f]] = 1;
          if (filler_second[f] != 0) sectors[filler_second[f]] = 1;
        end
        busy_sum += sectors.num();
        if (sectors.num() >= locks) raced++;
        if (!a.done) continue;
        if (victim_hit(k)) begin
          epoch_hits++;
          if (sectors.num() >= locks) epoch_raced_hits++;
        end else if (a.result_err[0] != RVM_ERR_NONE || a.result[0] != victim_old(k))
          report($sformatf("%s: old value %h, expected err 0 and %h", victim_text(k), a.result[0],
                           victim_old(k)));
      end
      victims_all += victims.size();
      hits += epoch_hits;
      raced_hits += epoch_raced_hits;

      // the victim lines through the L2, then from memory after every line has left the L2
      read_phase($sformatf("epoch %0d, loads after the atomics", e), 0, 1, read_failures);
      reads_l2 += read_failures;
      maint_drained(RVM_MAINT_INV_ALL, maint_errors_seen);
      memory_bad += memory_copies($sformatf("epoch %0d, memory after invalidate all", e), 1);
      wuser += wuser_beats($sformatf("epoch %0d, victim sectors", e), 1);
      written += written_after_data(0);
      written_user += written_after_data(1);
      begin
        int updated, same;
        unchanged += kept_dirty($sformatf("epoch %0d, after invalidate all", e), updated, same);
        written_updated += updated;
        written_same += same;
      end
      read_phase($sformatf("epoch %0d, loads after invalidate all", e), 0, 1, read_failures);
      reads_memory += read_failures;
      if (shown + hidden != failures_before) failed_epochs++;
      env.note($sformatf("epoch %0d: %0d of %0d atomics to clean sectors answered DATA, %0d of them raced; invalidate all counted %0d errors",
                         e, epoch_hits, victims.size(), epoch_raced_hits, maint_errors_seen));
    end

    env.show_records();
    env.note($sformatf("%0d of %0d atomics to clean sectors answered DATA, %0d of them raced (%0d victims raced in all, mean %0d.%0d other sectors of the slice in flight); W beats of sectors after such an atomic: %0d with WUSER 0, %0d with WUSER 1, of %0d sectors with the word updated, %0d with an atomic that changes nothing and %0d with the word unchanged; %0d epochs of %0d failed: %0d W beats of victim sectors with WUSER unexcused, %0d sectors wrong in memory, %0d and %0d sectors read back wrong through the L2 and from memory",
                       hits, victims_all, raced_hits, raced, busy_sum / victims_all,
                       (busy_sum * 10 / victims_all) % 10, written, written_user,
                       written_updated, written_same, unchanged, failed_epochs, epochs, wuser,
                       memory_bad, reads_l2, reads_memory));
    if (raced_hits == 0)
      env.fail($sformatf("no atomic to a clean sector answered DATA with read-modify-writes of %0d other sectors of its slice in flight",
                         locks));
    report_hidden();
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // hash 0 of the specification
  function int hash0_slice(longint unsigned line);
    longint unsigned x = (line ^ (line >> (env.slice_bits + env.set_bits))) & 15;
    return int'(x & ((longint'(1) << env.slice_bits) - 1));
  endfunction

  function int free_lane(rvm_tb_op o);
    int lane;
    do lane = rng.below(RVM_LANES); while (o.req.lane_mask[lane]);
    return lane;
  endfunction

  int place_next[];
  int place_count;

  // warps of every role spread over the SMs in turn, the top two warps of SM 0 kept back
  function void place(output int sm, output int warp);
    sm = place_count % env.num_sms;
    warp = place_next[sm];
    place_next[sm]++;
    place_count++;
    if (warp >= env.num_warps - 2) env.fail($sformatf("set pressure: no warp left on sm%0d", sm));
  endfunction

  function rvm_tb_op pressure_fence(rvm_sem_e sem, bit write_ok);
    rvm_tb_op f = make_fence(sem, RVM_SCOPE_DEV);
    f.status_write_ok = write_ok;
    return f;
  endfunction

  // whether the 4-byte adds answered DATA can make up the difference, when there are few of them
  function bit addends_reach(longint unsigned word, logic [31:0] difference, output bit checked);
    int n = data_lanes[word];
    checked = n <= 16;
    if (!checked) return 1;
    for (int mask = 0; mask < (1 << n); mask++) begin
      logic [31:0] total = 0;
      for (int i = 0; i < n; i++) if (mask[i]) total += data_addends[word][i];
      if (total == difference) return 1;
    end
    return 0;
  endfunction

  // The value of one 8-byte word of the pressure lines, from a load through the L2 or from memory.
  // Bytes that no atomic writes must be the model's. An atomic word must show each lane answered
  // without an error exactly once, and each lane answered DATA at most once.
  function int check_pressure_word(string where, longint unsigned addr, logic [63:0] value);
    string wrong = "";
    bit checked = 1;
    logic [63:0] want = '0;
    logic [63:0] start = word_start.exists(addr) ? word_start[addr] : '0;
    int kind = word_kind.exists(addr) ? word_kind[addr] : -1;
    int ok = ok_lanes.exists(addr) ? ok_lanes[addr] : 0;
    int data = data_lanes.exists(addr) ? data_lanes[addr] : 0;
    for (int b = 0; b < 8; b++) want[8*b+:8] = env.ref_model.current_value(addr + b);
    case (kind)
      WORD_COUNTER: begin
        logic [63:0] added = value - start;
        if (added < 64'(ok) || added > 64'(ok + data))
          wrong = $sformatf("counter holds %h, start %h plus %0d adds of 1 answered without an error%s",
                            value, start, ok, data != 0 ? $sformatf(" and up to %0d answered DATA", data) : "");
      end
      WORD_SUM: begin
        logic [31:0] difference = value[31:0] - start[31:0] - ok_sum[addr];
        if (value[63:32] != want[63:32])
          wrong = $sformatf("bytes 4 to 7 beside the sum hold %h, the model's are %h", value[63:32],
                            want[63:32]);
        else if (data == 0 && difference != 0)
          wrong = $sformatf("4-byte sum holds %h, start %h plus %0d adds make %h", value[31:0],
                            start[31:0], ok, start[31:0] + ok_sum[addr]);
        else if (data != 0 && !addends_reach(addr, difference, checked))
          wrong = $sformatf("4-byte sum holds %h, start %h plus %0d adds make %h, and no subset of the %0d adds answered DATA makes up %h",
                            value[31:0], start[31:0], ok, start[31:0] + ok_sum[addr], data,
                            difference);
      end
      WORD_CAS: begin
        logic [63:0] added = value - start;
        int wins = cas_tally.wins[addr];
        int unknown = cas_tally.unknown[addr];
        if (added < 64'(wins) || added > 64'(wins + unknown))
          wrong = $sformatf("CAS word holds %h, start %h plus %0d successful increments%s",
                            value, start, wins,
                            unknown != 0 ? $sformatf(" and up to %0d answered DATA", unknown) : "");
      end
      WORD_EXCH: begin
        bit allowed[logic [63:0]];
        bit seen[logic [63:0]];
        allowed.delete();
        seen.delete();
        allowed[start] = 1;
        foreach (exch_written[addr][i]) allowed[exch_written[addr][i]] = 1;
        foreach (ok_olds[addr][i]) begin
          logic [63:0] v = ok_olds[addr][i];
          if (wrong == "" && (!allowed.exists(v) || seen.exists(v)))
            wrong = $sformatf("exchange returned %h %s", v,
                              seen.exists(v) ? "twice" : "which was never written");
          seen[v] = 1;
        end
        if (wrong == "" && (!allowed.exists(value) || seen.exists(value)))
          wrong = $sformatf("exchange word holds %h, %s", value,
                            seen.exists(value) ? "which an exchange also returned" : "which was never written");
        seen[value] = 1;
        if (wrong == "" && data == 0 && seen.num() != allowed.num())
          wrong = $sformatf("exchange word holds %h, and %0d of the %0d values written were lost",
                            value, allowed.num() - seen.num(), allowed.num());
      end
      WORD_PRIVATE: begin
        if (env.ref_model.amo_unknown.exists(addr)) checked = 0;
        else if (value != env.ref_model.amo_shadow[addr])
          wrong = $sformatf("word of one warp holds %h, the model's is %h", value,
                            env.ref_model.amo_shadow[addr]);
      end
      default:
        if (value != want) wrong = $sformatf("holds %h, the model's bytes are %h", value, want);
    endcase
    if (!checked) words_unchecked++;
    if (wrong == "") return 0;
    report($sformatf("%s: word %h %s", where, addr, wrong));
    return 1;
  endfunction

  // Atomics from every SM to the words of four lines of one L2 set, while other warps load and
  // store three times as many other lines of that set as it has ways, so the slice keeps choosing
  // victims in the set that the atomics use. Each sector of an atomic line holds a counter of adds
  // of one, a 4-byte sum beside four bytes that one warp stores, a word of CAS loops, and an
  // exchange word or a word of one warp whose old values the model predicts. Every sector of the
  // other lines has one writer. Each epoch writes the atomic sectors whole first, which also
  // clears poison, and ends with DEV loads of every line, an invalidate all and a look at memory.
  // The scrubber runs throughout.
  task amo_set_pressure();
`ifdef RVM_TB_FULL
    int ways = RVM_CFG_DEFAULT.l2_ways;
`else
    int ways = RVM_CFG_SMALL.l2_ways;
`endif
    int epochs = 3;
    int amo_lines = 4;
    int stream_lines = 3 * ways;
    int adders = 12;
    int cas_warps = 8;
    int neighbours = 4;
    int streamers = 24;
    int adds = 40;
    int cas_wins = 20;
    int cas_tries = 80;
    int private_ops = 30;
    int neighbour_ops = 40;
    int stream_ops = 100;

    // lines that agree in line[s+t+3:0] share the slice of hash 0 and the set index line[s+t-1:s]
    int field = env.slice_bits + env.set_bits + 4;
    longint unsigned stride = longint'(1) << (field + 7);
    longint unsigned base = 40'h20_0000_3A80;
    bit flips = env.flip_double_ppm != 0;
    longint unsigned lines[$];
    longint unsigned counters[$];
    longint unsigned sums[$];
    longint unsigned cas_words[$];
    longint unsigned exch_words[$];
    longint unsigned private_list[$];
    int amo_lanes_all = 0;
    int amo_data_all = 0;
    int fills_all = 0;
    int write_backs_all = 0;
    int amo_write_backs_all = 0;
    int unanswered = 0;
    int failed_epochs = 0;
    int poison_beats = 0;
    int poison_unexplained = 0;
    int amo_doubles = 0;
    int stray_bytes = 0;
    longint unsigned longest = 0;
    bit own_line[longint unsigned];

    if (flips && (env.flip_width != 288 || env.flip_single_ppm != 0))
      env.fail("amo_set_pressure with flips needs +rvm_flip_width=288 and double flips only");
    if (!flips && env.flip_single_ppm != 0)
      env.fail("amo_set_pressure takes double flips only");
    if (env.test_name == "amo_set_pressure_double" && !flips)
      env.fail("amo_set_pressure_double needs +rvm_flip_double_ppm");
    env.set_backpressure(5, 90, 85);
    env.defer_data = flips;
    env.log_writes = 1;
    env.csr_write(CSR_SCRUB_INTERVAL, 1);

    for (int k = 0; k < amo_lines + stream_lines; k++) begin
      lines.push_back(base + stride * k);
      own_line[base+stride*k] = 1;
    end
    for (int a = 0; a < amo_lines; a++) begin
      for (int q = 0; q < 4; q++) begin
        longint unsigned sector = lines[a] + 32 * q;
        counters.push_back(sector);
        sums.push_back(sector + 8);
        cas_words.push_back(sector + 16);
        word_kind[sector] = WORD_COUNTER;
        word_kind[sector+8] = WORD_SUM;
        word_kind[sector+16] = WORD_CAS;
        if (q % 2 == 0) begin
          exch_words.push_back(sector + 24);
          word_kind[sector+24] = WORD_EXCH;
        end else begin
          private_list.push_back(sector + 24);
          word_kind[sector+24] = WORD_PRIVATE;
          env.private_words[sector+24] = 1;
        end
      end
    end
    env.note($sformatf("set pressure: lines %h + k * %h, slice %0d, set %0d, %0d ways, %0d atomic lines and %0d others",
                       base, stride, hash0_slice(base >> 7),
                       (base >> (7 + env.slice_bits)) & ((longint'(1) << env.set_bits) - 1), ways,
                       amo_lines, stream_lines));

    for (int e = 0; e < epochs; e++) begin
      rvm_tb_amo_flight flight = new();
      rvm_tb_op amo_ops[$];
      rvm_tb_op loads[$];
      int failures_before = shown + hidden;
      int amo_lanes = 0;
      int amo_data = 0;
      int wrong_l2 = 0;
      int wrong_memory = 0;
      int unchecked_before = words_unchecked;
      int unsigned maint_errors_seen;

      // start values, written whole
      begin
        rvm_tb_prog p = new();
        foreach (counters[m]) begin
          longint unsigned sector = counters[m];
          logic [63:0] v[4];
          logic [63:0] r = rng.next();
          rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG,
                                  RVM_POL_NORMAL);
          v[0] = 64'hFFFF_FFFF_FFFF_FFE0 + 64'(rng.below(32));
          v[1] = rng.next();
          v[2] = rng.next();
          v[3] = {8'h3C, r[55:0]};
          for (int i = 0; i < 8; i++)
            set_lane(st, i, sector + 4 * i, 64'(v[i/2] >> (32 * (i % 2))));
          for (int w = 0; w < 4; w++) word_start[sector+8*w] = v[w];
          p.add(st);
        end
        p.add(pressure_fence(RVM_SEM_RELEASE, 0));
        env.start_prog(0, env.num_warps - 1, p);
        env.wait_idle();
      end
      foreach (private_list[k]) begin
        env.ref_model.amo_unknown.delete(private_list[k]);
        env.ref_model.track_word(private_list[k]);
        if (env.ref_model.amo_shadow[private_list[k]] != word_start[private_list[k]])
          env.fail($sformatf("set pressure: the model starts word %h at %h, %h was stored",
                             private_list[k], env.ref_model.amo_shadow[private_list[k]],
                             word_start[private_list[k]]));
      end
      ok_lanes.delete();
      data_lanes.delete();
      ok_olds.delete();
      ok_sum.delete();
      data_addends.delete();
      exch_written.delete();
      foreach (word_kind[w]) begin
        ok_lanes[w] = 0;
        data_lanes[w] = 0;
        ok_sum[w] = 0;
        ok_olds[w] = {};
        data_addends[w] = {};
        exch_written[w] = {};
      end
      cas_tally = new();
      foreach (cas_words[k]) cas_tally.add_word(cas_words[k]);
      place_next = new[env.num_sms];
      foreach (place_next[i]) place_next[i] = 0;
      place_count = 0;

      set_watch = new(env, flight, base, (longint'(1) << field) - 1);
      foreach (lines[a]) if (a < amo_lines) set_watch.amo_line[lines[a]] = 1;
      fork
        set_watch.run();
      join_none
      while (!set_watch.running) env.wait_cycles(1);
      env.start_collector();

      // adds of one to the counters, 4-byte adds to the sums, exchanges
      for (int w = 0; w < adders; w++) begin
        rvm_tb_prog_amo_counted p = new(flight, 0);
        int sm, warp;
        p.add(pressure_fence(RVM_SEM_ACQUIRE, 0));
        for (int n = 0; n < adds; n++) begin
          int pick = rng.below(100);
          rvm_scope_e scope = rvm_scope_e'(2'(rng.below(3)));
          rvm_policy_e policy = rng.percent(20) ? RVM_POL_STREAM : RVM_POL_NORMAL;
          rvm_tb_op o;
          if (pick < 45) begin
            longint unsigned one = counters[rng.below(counters.size())];
            int lanes = 1 + rng.below(4);
            o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, scope, policy);
            o.req.amo = RVM_AMO_ADD;
            for (int i = 0; i < lanes; i++)
              set_lane(o, free_lane(o),
                       rng.percent(30) ? one : counters[rng.below(counters.size())], 64'd1);
          end else if (pick < 80) begin
            longint unsigned one = sums[rng.below(sums.size())];
            int lanes = 1 + rng.below(4);
            o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, scope, policy);
            o.req.amo = RVM_AMO_ADD;
            for (int i = 0; i < lanes; i++)
              set_lane(o, free_lane(o), rng.percent(30) ? one : sums[rng.below(sums.size())],
                       rng.next());
          end else begin
            int lanes = 1 + rng.below(2);
            o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, scope, policy);
            o.req.amo = RVM_AMO_EXCH;
            for (int i = 0; i < lanes; i++)
              set_lane(o, free_lane(o), exch_words[rng.below(exch_words.size())],
                       {8'hE5, 8'(e), 16'(w), 16'(n), 16'(i)});
          end
          p.add(o);
          amo_ops.push_back(o);
          case (rng.below(10))
            0: p.add(make_item(ITEM_DELAY, rng.range(150, 500)));
            1, 2: p.add(make_item(ITEM_DELAY, rng.range(5, 40)));
            default: ;
          endcase
        end
        p.add(pressure_fence(RVM_SEM_RELEASE, 0));
        place(sm, warp);
        env.start_prog(sm, warp, p);
      end

      for (int w = 0; w < cas_warps; w++) begin
        rvm_tb_prog_cas_loop p = new(flight, cas_tally, env.seed * 4099 + e * 97 + w, cas_words,
                                     word_start, cas_wins, cas_tries);
        int sm, warp;
        place(sm, warp);
        env.start_prog(sm, warp, p);
      end

      // One warp per private word, one atomic at a time. With flips each request has one lane,
      // because a later lane of a request whose earlier lane was answered DATA may see the word
      // with or without that lane's update, and the model predicts every lane at acceptance.
      foreach (private_list[k]) begin
        rvm_tb_prog_amo_counted p = new(flight, flips);
        longint unsigned word = private_list[k];
        int sm, warp;
        p.add(pressure_fence(RVM_SEM_ACQUIRE, 0));
        for (int n = 0; n < private_ops; n++) begin
          rvm_amo_e amo = rvm_amo_e'(4'(rng.below(11)));
          bit wide = amo != RVM_AMO_FADD && rng.percent(60);
          int lanes = flips ? 1 : 1 + rng.below(3);
          rvm_tb_op o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, wide ? 2'd3 : 2'd2,
                                 rng.percent(50) ? RVM_SCOPE_DEV : RVM_SCOPE_WG, RVM_POL_NORMAL);
          o.req.amo = amo;
          for (int i = 0; i < lanes; i++)
            set_lane(o, free_lane(o), word, rng.next(), rng.percent(50) ? 64'd0 : rng.next());
          p.add(o);
          p.add(make_item(ITEM_DRAIN, 0));
          if (rng.percent(20)) p.add(make_item(ITEM_DELAY, rng.range(10, 200)));
        end
        p.add(pressure_fence(RVM_SEM_RELEASE, 0));
        place(sm, warp);
        env.start_prog(sm, warp, p);
      end

      // stores to the bytes beside the sums, and loads of the atomic lines
      for (int w = 0; w < neighbours; w++) begin
        rvm_tb_prog p = new();
        longint unsigned own[$];
        int sm, warp;
        for (int m = w; m < counters.size(); m += neighbours) own.push_back(counters[m] + 12);
        p.add(pressure_fence(RVM_SEM_ACQUIRE, 0));
        for (int n = 0; n < neighbour_ops; n++) begin
          if (rng.percent(50)) begin
            int size_code = rng.below(3);
            int bytes = 1 << size_code;
            rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size_code), RVM_SCOPE_WG,
                                    RVM_POL_NORMAL);
            set_lane(st, rng.below(RVM_LANES),
                     own[rng.below(own.size())] + bytes * rng.below(4 / bytes), rng.next());
            p.add(st);
          end else begin
            rvm_tb_op ld = line_op(RVM_OP_LOAD, lines[rng.below(amo_lines)],
                                   rng.percent(50) ? RVM_SCOPE_DEV : RVM_SCOPE_WG);
            ld.req.policy = rvm_policy_e'(2'(rng.below(3)));
            p.add(ld);
          end
          if (rng.percent(10)) p.add(make_item(ITEM_DELAY, rng.range(10, 100)));
        end
        p.add(pressure_fence(RVM_SEM_RELEASE, flips));
        place(sm, warp);
        env.start_prog(sm, warp, p);
      end

      // full and partial stores to own sectors of the other lines, loads of any of them
      for (int w = 0; w < streamers; w++) begin
        rvm_tb_prog p = new();
        longint unsigned own[$];
        int sm, warp;
        for (int m = w; m < 4 * stream_lines; m += streamers)
          own.push_back(lines[amo_lines+m/4] + 32 * (m % 4));
        p.add(pressure_fence(RVM_SEM_ACQUIRE, 0));
        for (int n = 0; n < stream_ops; n++) begin
          int pick = rng.below(100);
          rvm_policy_e policy = rng.percent(30) ? RVM_POL_STREAM : RVM_POL_NORMAL;
          longint unsigned sector = own[rng.below(own.size())];
          if (pick < 30) begin
            rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, policy);
            for (int i = 0; i < 8; i++) set_lane(st, i, sector + 4 * i, rng.next());
            p.add(st);
          end else if (pick < 55) begin
            int size_code = rng.below(4);
            int bytes = 1 << size_code;
            int lanes = 1 + rng.below(3);
            rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size_code), RVM_SCOPE_WG,
                                    policy);
            for (int i = 0; i < lanes; i++)
              set_lane(st, free_lane(st), sector + bytes * rng.below(32 / bytes), rng.next());
            p.add(st);
          end else begin
            longint unsigned line = rng.percent(40) ? sector & ~longint'(127) :
                lines[amo_lines+rng.below(stream_lines)];
            rvm_scope_e scope = rng.percent(70) ? RVM_SCOPE_WG : RVM_SCOPE_DEV;
            rvm_tb_op ld;
            if (rng.percent(50)) ld = line_op(RVM_OP_LOAD, line, scope);
            else begin
              ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, scope, RVM_POL_NORMAL);
              for (int i = 0; i < 16; i++) set_lane(ld, i, line + 8 * i);
            end
            ld.req.policy = rng.percent(15) ? RVM_POL_UNCACHED : policy;
            p.add(ld);
          end
          if (rng.percent(5)) p.add(make_item(ITEM_DELAY, rng.range(20, 100)));
        end
        p.add(pressure_fence(RVM_SEM_RELEASE, flips));
        place(sm, warp);
        env.start_prog(sm, warp, p);
      end

      env.wait_idle();
      set_watch.stop = 1;
      while (set_watch.running) env.wait_cycles(1);

      // every line through the L2
      begin
        rvm_tb_prog p = new();
        p.add(pressure_fence(RVM_SEM_ACQUIRE, 0));
        foreach (lines[j]) begin
          rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV,
                                  RVM_POL_NORMAL);
          for (int i = 0; i < 16; i++) set_lane(ld, i, lines[j] + 8 * i);
          ld.no_data_check = 1;
          loads.push_back(ld);
          p.add(ld);
        end
        env.start_prog(0, env.num_warps - 2, p);
        env.wait_idle();
      end
      env.stop_collector();

      // what the answers of the adders showed
      foreach (amo_ops[k]) begin
        rvm_tb_op o = amo_ops[k];
        if (!o.done) begin
          unanswered++;
          continue;
        end
        if (o.done_cycle - o.accept_cycle > longest) longest = o.done_cycle - o.accept_cycle;
        for (int i = 0; i < RVM_LANES; i++) begin
          longint unsigned word = longint'(o.req.lane[i].addr);
          if (!o.req.lane_mask[i]) continue;
          amo_lanes++;
          if (o.req.amo == RVM_AMO_EXCH) exch_written[word].push_back(o.req.lane[i].data);
          if (o.result_err[i] == RVM_ERR_NONE) begin
            ok_lanes[word]++;
            ok_olds[word].push_back(o.result[i]);
            if (word_kind[word] == WORD_SUM) ok_sum[word] += o.req.lane[i].data[31:0];
          end else if (o.result_err[i] == RVM_ERR_DATA) begin
            data_lanes[word]++;
            amo_data++;
            if (word_kind[word] == WORD_SUM) data_addends[word].push_back(o.req.lane[i].data[31:0]);
          end
        end
      end
      foreach (cas_words[k]) amo_data += cas_tally.unknown[cas_words[k]];

      // old values: each count of a counter or a CAS word returned once
      foreach (counters[m]) begin
        longint unsigned word = counters[m];
        int limit = ok_lanes[word] + data_lanes[word];
        bit seen[longint unsigned];
        seen.delete();
        foreach (ok_olds[word][i]) begin
          logic [63:0] count = ok_olds[word][i] - word_start[word];
          if (count >= 64'(limit) || seen.exists(count))
            report($sformatf("epoch %0d: counter %h returned %h to an add, %s", e, word,
                             ok_olds[word][i],
                             seen.exists(count) ? "which an earlier add also returned" :
                             $sformatf("beyond start %h and %0d adds", word_start[word], limit)));
          seen[count] = 1;
        end
      end
      foreach (cas_words[k]) begin
        longint unsigned word = cas_words[k];
        int limit = cas_tally.wins[word] + cas_tally.unknown[word];
        bit seen[longint unsigned];
        seen.delete();
        foreach (cas_tally.win_olds[word][i]) begin
          logic [63:0] count = cas_tally.win_olds[word][i] - word_start[word];
          if (count >= 64'(limit) || seen.exists(count))
            report($sformatf("epoch %0d: CAS word %h swapped from %h, %s", e, word,
                             cas_tally.win_olds[word][i],
                             seen.exists(count) ? "as an earlier CAS also did" :
                             $sformatf("beyond start %h and %0d increments", word_start[word], limit)));
          seen[count] = 1;
        end
      end

      // every word through the L2, then in memory after an invalidate all
      foreach (loads[j]) begin
        if (!loads[j].done) continue;
        for (int i = 0; i < 16; i++) begin
          if (loads[j].result_err[i] == RVM_ERR_DATA) begin
            words_unchecked++;
            continue;
          end
          wrong_l2 += check_pressure_word(
              $sformatf("epoch %0d, DEV load through the L2 at cycle %0d", e, loads[j].done_cycle),
              lines[j] + 8 * i, loads[j].result[i]);
        end
      end
      maint_drained(RVM_MAINT_INV_ALL, maint_errors_seen);
      if (!flips && maint_errors_seen != 0)
        env.fail($sformatf("epoch %0d: invalidate all counted %0d errors in a run without flips", e,
                           maint_errors_seen));
      foreach (lines[j]) begin
        for (int i = 0; i < 16; i++) begin
          longint unsigned addr = lines[j] + 8 * i;
          if (env.mem.poisoned(addr & ~longint'(31))) begin
            words_unchecked++;
            continue;
          end
          wrong_memory += check_pressure_word(
              $sformatf("epoch %0d, memory after invalidate all at cycle %0d", e, env.cycle), addr,
              memory_word(addr, 8));
        end
      end

      if (set_watch.write_backs == 0 || set_watch.fills_in_flight < 2 * ways)
        env.fail($sformatf("epoch %0d: set not under pressure, %0d fills of its lines while atomics were outstanding and %0d write-backs",
                           e, set_watch.fills_in_flight, set_watch.write_backs));
      amo_lanes_all += amo_lanes;
      amo_data_all += amo_data;
      fills_all += set_watch.fills;
      write_backs_all += set_watch.write_backs;
      amo_write_backs_all += set_watch.amo_write_backs;
      if (cas_tally.longest > longest) longest = cas_tally.longest;
      if (shown + hidden != failures_before) failed_epochs++;
      env.note($sformatf("epoch %0d: %0d adder lanes, %0d CAS tries with %0d misses, %0d atomic lanes answered DATA; set lines: %0d fills (%0d while atomics were outstanding, %0d sector re-reads), %0d write-backs of dirty lines, each an eviction (%0d while atomics were outstanding); atomic lines: %0d fills, %0d write-backs (%0d with an atomic to the line outstanding); %0d words wrong through the L2 and %0d in memory, %0d word checks skipped for DATA, poison or a value that DATA lanes leave open; invalidate all counted %0d errors",
                         e, amo_lanes, cas_tally.tries, cas_tally.misses, amo_data, set_watch.fills,
                         set_watch.fills_in_flight, set_watch.sector_rereads, set_watch.write_backs,
                         set_watch.write_backs_in_flight, set_watch.amo_fills, set_watch.amo_write_backs,
                         set_watch.amo_write_backs_busy, wrong_l2, wrong_memory,
                         words_unchecked - unchecked_before, maint_errors_seen));
    end
    env.csr_write(CSR_SCRUB_INTERVAL, 0);

    // memory is poisoned only where a double error was found
    foreach (env.written_sector[i]) begin
      if (!env.written_user[i]) continue;
      poison_beats++;
      if (env.count_records(RVM_EV_ECC_DOUBLE, env.written_sector[i], 0) != 0) continue;
      poison_unexplained++;
      report($sformatf("W beat of sector %h with WUSER 1 at cycle %0d, and no ECC_DOUBLE record of the sector%s",
                       env.written_sector[i], env.written_cycle[i],
                       env.overflow_count != 0 ? $sformatf(" (%0d records dropped at a full queue)",
                                                           env.overflow_count) : ""));
    end
    // no line outside the test's own was ever written
    foreach (env.mem.data[a]) begin
      if (own_line.exists(a & ~longint'(127))) continue;
      stray_bytes++;
      if (stray_bytes <= 4) report($sformatf("memory byte %h written, outside the lines of the test", a));
    end
    foreach (env.seen_records[i])
      if (env.seen_records[i].event_type == RVM_EV_ECC_DOUBLE &&
          set_watch.amo_line.exists(longint'(env.seen_records[i].addr) & ~longint'(127)))
        amo_doubles++;
    if (unanswered != 0) env.fail($sformatf("%0d atomic requests never answered", unanswered));
    if (!flips && env.seen_records.size() != 0)
      env.fail($sformatf("%0d error records in a run without flips", env.seen_records.size()));
    if (flips && amo_data_all == 0) env.fail("no atomic lane of the set met a double error");
    env.show_records();
    env.note($sformatf("set pressure: %0d adder lanes, %0d atomic lanes answered DATA, %0d ECC_DOUBLE records of atomic sectors, longest atomic answer %0d cycles, %0d fills and %0d write-backs of lines of the set, %0d of atomic lines, %0d W beats with WUSER (%0d without an ECC_DOUBLE record), %0d word checks skipped, %0d bytes written outside the test's lines; %0d epochs of %0d failed",
                       amo_lanes_all, amo_data_all, amo_doubles, longest, fills_all, write_backs_all,
                       amo_write_backs_all, poison_beats, poison_unexplained, words_unchecked,
                       stray_bytes, failed_epochs, epochs));
    report_hidden();
    env.check_data_lanes();
    env.check_slice_records();
  endtask
endclass
