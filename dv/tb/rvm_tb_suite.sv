// shared by the core test list and the feature test files
virtual class rvm_tb_suite;
  rvm_tb_env env;
  rvm_tb_rng rng;

  // start of a read bandwidth window
  longint unsigned window_cycle;
  longint unsigned window_beats;
  bit watching_waits;

  function new(rvm_tb_env env, longint unsigned rng_seed);
    this.env = env;
    rng = new(rng_seed);
  endfunction

  // found is cleared when the name is not one of this suite's tests
  pure virtual task run_case(string name, output bit found);

  function rvm_tb_op one_lane(rvm_op_e op, longint unsigned addr, int size_code,
                              rvm_scope_e scope = RVM_SCOPE_WG,
                              rvm_policy_e policy = RVM_POL_NORMAL, logic [63:0] data = '0);
    rvm_tb_op o = make_req(op, RVM_SPACE_GLOBAL, 2'(size_code), scope, policy);
    set_lane(o, 0, addr, data);
    return o;
  endfunction

  function rvm_tb_prog one_item(rvm_tb_op op);
    rvm_tb_prog p = new();
    p.add(op);
    return p;
  endfunction

  function logic [63:0] memory_word(longint unsigned addr, int n);
    logic [63:0] v = '0;
    for (int b = 0; b < n; b++) v[8*b+:8] = env.mem.read(addr + b);
    return v;
  endfunction

  // address of a line in a chosen slice, for the small and full hashes alike
  function longint unsigned line_in_slice(longint unsigned base, int slice, int index);
    longint unsigned a = base + 128 * index;
    for (int k = 0; k < 64; k++) begin
      longint unsigned c = a + 128 * k * 1024;
      if (int'(rvm_slice_of(
              rvm_line_t'(c >> 7), env.hash_active, env.slice_bits, env.set_bits
          )) == slice)
        return c;
      c = a + 128 * k;
      if (int'(rvm_slice_of(
              rvm_line_t'(c >> 7), env.hash_active, env.slice_bits, env.set_bits
          )) == slice)
        return c;
    end
    return a;
  endfunction

  // background traffic of some warps, optionally aimed at one slice
  // random programs keep the total work of the two-SM run, spread over every SM, so that a
  // 16-SM run takes about as many cycles as a two-SM one
  function int warp_ops(int ops);
    if (env.num_sms <= 2) return ops;
    return (ops * 2 + env.num_sms - 1) / env.num_sms;
  endfunction

  function void background(int first_warp, int warps, int ops, int slice = -1);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = first_warp; w < first_warp + warps; w++) begin
        rvm_tb_prog_random p = new(env.seed * 7777 + s * 100 + w, warp_ops(ops), s * TB_WARPS + w);
        p.fence_pct  = 4;
        p.shared_pct = 0;
        if (slice >= 0) begin
          for (longint unsigned a = 40'h00_0030_0000; p.lines.size() < 16; a += 128)
          if (int'(rvm_slice_of(
                  rvm_line_t'(a >> 7), env.hash_active, env.slice_bits, env.set_bits
              )) == slice)
            p.lines.push_back(a);
          p.sys_size = 0;
        end
        env.start_prog(s, w, p);
      end
    end
  endfunction

  // lines of one slice and one L2 set: equal line[11:0], so equal slice and low index bits
  function longint unsigned set_line(longint unsigned base, int k);
    return base + longint'(k) * (longint'(1) << 19);
  endfunction

  function void require_flips(int width);
    if (env.flip_width != width || env.flip_single_ppm + env.flip_double_ppm == 0)
      env.fail($sformatf("test needs +rvm_flip_width=%0d and a flip rate", width));
  endfunction

  // one line as 32 words, store data counting up from seed_value
  function rvm_tb_op line_op(rvm_op_e op, longint unsigned line, rvm_scope_e scope,
                             logic [63:0] seed_value = 0);
    rvm_tb_op o = make_req(op, RVM_SPACE_GLOBAL, 2'd2, scope, RVM_POL_NORMAL);
    for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, line + 4 * i, seed_value + 64'(i));
    return o;
  endfunction

  function rvm_tb_op sector_store(longint unsigned sector, logic [63:0] seed_value);
    rvm_tb_op o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    for (int i = 0; i < 8; i++) set_lane(o, i, sector + 4 * i, seed_value + 64'(i));
    return o;
  endfunction

  // sectors of a line whose lanes came back with DATA
  function bit [3:0] data_sectors(rvm_tb_op ld);
    bit [3:0] m = '0;
    for (int i = 0; i < RVM_LANES; i++) if (ld.result_err[i] == RVM_ERR_DATA) m[i/8] = 1;
    return m;
  endfunction

  // push a line out of the L2 with loads of other lines of its set
  task evict_line(longint unsigned line, int round);
    rvm_tb_prog p = new();
    for (int k = 1; k <= 40; k++) begin
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(ld, 0, set_line(line, 64 * round + k));
      p.add(ld);
    end
    env.start_prog(0, 40, p);
    env.wait_idle();
    env.wait_cycles(300);
  endtask

  // DEV line loads of every line of a footprint, spread over every warp of every SM
  task warm_lines(longint unsigned base, longint unsigned lines);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog p = new();
        for (
            longint unsigned l = s * env.num_warps + w;
            l < lines;
            l += env.num_sms * env.num_warps
        ) begin
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * l + 4 * i);
          ld.no_data_check = 1;
          p.add(ld);
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
  endtask

  // L1 parity flips on loads with stores of the same warp right behind them. Each warp stores
  // its line, then in every round loads it twice and stores to it again. The first load refills
  // the L1 after the stores, so the second one reads the L1 banks. Every load returns the value
  // from before the stores behind it, one word per lane, and an L1_PARITY record is made.
  task parity_rounds(longint unsigned base, logic [63:0] value_step, int first_value, int warps,
                     int rounds, int stores, string stores_text);
    rvm_tb_op loads[$];
    logic [63:0] expect_value[$];
    require_flips(34);
    env.set_backpressure(0, 100, 100);
    foreach (env.sms[s]) env.sms[s].sticky = 1;
    env.start_collector();
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog p = new();
        longint unsigned line = base + 40'h1000 * (s * warps + w);
        logic [63:0] value = value_step * (s * warps + w + first_value);
        p.add(line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, value));
        for (int r = 0; r < rounds; r++) begin
          rvm_tb_op fill = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
          rvm_tb_op ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
          p.add(make_item(ITEM_DRAIN, 0));
          p.add(fill);
          p.add(make_item(ITEM_DRAIN, 0));
          p.add(ld);
          for (int k = 1; k <= stores; k++)
          p.add(line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, value + 64'h100 * (stores * r + k)));
          loads.push_back(fill);
          loads.push_back(ld);
          expect_value.push_back(value + 64'h100 * (stores * r));
          expect_value.push_back(value + 64'h100 * (stores * r));
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    env.stop_collector();
    env.show_records();
    foreach (loads[k]) begin
      for (int i = 0; i < RVM_LANES; i++) begin
        logic [63:0] want = (expect_value[k] + 64'(i)) & 64'hFFFF_FFFF;
        if (loads[k].result_err[i] != RVM_ERR_NONE || loads[k].result[i] != want) begin
          env.fail($sformatf(
                   "%s: lane %0d err %0d data %h, expected %h from before %s",
                   loads[k].describe(),
                   i,
                   loads[k].result_err[i],
                   loads[k].result[i],
                   want,
                   stores_text
                   ));
          break;
        end
      end
    end
    if (env.count_records(RVM_EV_L1_PARITY) == 0) env.fail("no L1_PARITY record");
  endtask

  // index of the last logged write beat of a sector, or -1
  function int last_write(longint unsigned sector, longint unsigned after);
    int found = -1;
    foreach (env.written_sector[i])
    if (env.written_sector[i] == sector && env.written_cycle[i] > after) found = i;
    return found;
  endfunction

  function void start_read_window();
    window_cycle = env.cycle;
    window_beats = env.read_beats_total;
  endfunction

  // AXI read beats since the window start, in percent of the read bandwidth of every port
  function real read_bandwidth();
    return 100.0 * real'(env.read_beats_total - window_beats) /
        (real'(env.cycle - window_cycle) * real'(env.num_ports));
  endfunction

  // the oldest unanswered load, and the number of loads accepted before a cycle
  function rvm_tb_op oldest_load(longint unsigned cutoff, output int older);
    rvm_tb_op oldest;
    older = 0;
    foreach (env.sb.inflight[s]) begin
      foreach (env.sb.inflight[s][k]) begin
        rvm_tb_op op = env.sb.inflight[s][k];
        if (op.req.op != RVM_OP_LOAD || op.malformed) continue;
        if (op.accept_cycle < cutoff) older++;
        if (oldest == null || op.accept_cycle < oldest.accept_cycle) oldest = op;
      end
    end
    return oldest;
  endfunction

  // A load still unanswered past the bound is reported every 64 cycles, one cycle ahead of the
  // scoreboard watchdog, which then ends the run.
  task watch_load_waits();
    watching_waits = 1;
    while (watching_waits) begin
      rvm_tb_op op;
      int late;
      env.wait_cycles(1);
      if (env.cycle % 64 != 0 || env.cycle <= WATCHDOG_CYCLES) continue;
      op = oldest_load(env.cycle - WATCHDOG_CYCLES, late);
      if (late == 0) continue;
      report_late_load(op, late);
      watching_waits = 0;
    end
  endtask

  function void report_late_load(rvm_tb_op op, int late);
    longint unsigned line = env.first_line(op);
    string address = "ARs not logged";
    if (env.log_reads && !env.read_address_cycle.exists(line)) address = "no AR of its line";
    else if (env.log_reads)
      address = $sformatf("last AR of its line at cycle %0d", env.read_address_cycle[line]);
    $display("load wait: %s line %h accepted at cycle %0d, not answered at cycle %0d, %s",
             op.describe(), line, op.accept_cycle, env.cycle, address);
    $display(
        "load wait: %0d loads past the bound, %0d requests accepted, longest answered wait %0d cycles",
        late, env.requests_accepted, env.load_wait_max);
    if (window_cycle != 0 && env.cycle > window_cycle)
      $display(
          "streaming reads: %0.1f%% of AXI read bandwidth from cycle %0d to %0d",
          read_bandwidth(),
          window_cycle,
          env.cycle
      );
    env.fail($sformatf(
             "load not answered within %0d cycles: %s line %h accepted at cycle %0d",
             WATCHDOG_CYCLES,
             op.describe(),
             line,
             op.accept_cycle
             ));
  endfunction

  function void check_load_waits();
    if (env.load_wait_worst == "") begin
      env.fail("no load answered");
      return;
    end
    $display("load wait: longest %0d cycles (bound %0d), %s", env.load_wait_max, WATCHDOG_CYCLES,
             env.load_wait_worst);
    if (env.load_wait_max > WATCHDOG_CYCLES)
      env.fail($sformatf(
               "load answered %0d cycles after acceptance, bound %0d: %s",
               env.load_wait_max,
               WATCHDOG_CYCLES,
               env.load_wait_worst
               ));
  endfunction

  // a write-back-all that makes the given slice hash active, before any traffic
  task select_hash(bit hash);
    logic [31:0] value;
    longint unsigned start = env.cycle;
    env.csr_write(CSR_HASH, 32'(hash));
    env.csr_write(CSR_MAINT_CMD, 32'h0);
    do begin
      env.csr_read(CSR_MAINT_STATUS, value);
      if (env.cycle - start > 20000) begin
        env.fail("write-back-all not done after 20000 cycles");
        return;
      end
    end while (!value[1]);
    env.csr_read(CSR_HASH, value);
    if (value[8] != hash) env.fail($sformatf("HASH reads %h after the change to %0d", value, hash));
    env.hash_active = hash;
  endtask
endclass
