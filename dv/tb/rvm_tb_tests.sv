class rvm_tb_tests extends rvm_tb_suite;
  rvm_tb_suite suites[$];

  function new(rvm_tb_env env);
    rvm_tb_corner_tests corner;
    rvm_tb_hazard_tests hazard;
    super.new(env, env.seed * 7 + 3);
    corner = new(env);
    hazard = new(env);
    suites.push_back(corner);
    suites.push_back(hazard);
  endfunction

  task run(string name);
    bit found;
    int hash;
    while (env.in_reset || env.since_reset < 2) env.wait_cycles(1);
    if ($value$plusargs("rvm_hash_select=%d", hash)) select_hash(1'(hash));
    run_case(name, found);
    foreach (suites[i]) if (!found) suites[i].run_case(name, found);
    if (!found) env.fail({"unknown test ", name});
    env.finish_test();
  endtask

  task run_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "first_access": first_access();
      "csr_regs": csr_regs();
      "single_access": single_access();
      "coalescing": coalescing();
      "checker_errors": checker_errors();
      "fence_open": fence_open();
      "shared_banks": shared_banks();
      "carve_traffic": carve_traffic();
      "byte_mask": byte_mask();
      "mp_wg": message_passing(RVM_SCOPE_WG, 0);
      "mp_dev": message_passing(RVM_SCOPE_DEV, 0);
      "mp_dev_flag_in_flight": message_passing(RVM_SCOPE_DEV, 1);
      "mp_wg_flag_in_flight": message_passing(RVM_SCOPE_WG, 1);
      "sb_wg": store_buffering(RVM_SCOPE_WG);
      "sb_dev": store_buffering(RVM_SCOPE_DEV);
      "fill_race": fill_race();
      "write_order": write_order();
      "partial_uncached": partial_uncached();
      "fill_error": fill_error();
      "write_error": write_error();
      "sys_acquire_fill": sys_acquire_fill();
      "atomics": atomics();
      "hot_atomics": hot_atomics(32);
      "hot_atomics_all_sms": hot_atomics(16);
      "reset_mid": reset_mid();
      "release_latency": release_latency();
      "random", "random_seed2", "random_seed3", "random_hash1":
      random_traffic(0, random_ops(60), 0);
      "random_long": random_traffic(0, random_ops(150), 0);
      "random_atomics": random_traffic(0, random_ops(60), 10);
      "random_faults": random_faults();
      "random_faults_full", "random_faults_mixed": random_faults_full();
      "ecc_single": ecc_single();
      "ecc_double": ecc_double();
      "l1_parity": l1_parity();
      "atomic_lock": atomic_lock();
      "atomic_victim": atomic_victim();
      "fill_race_atomic": fill_race_atomic();
      "perf_l2_hit": perf_l2_hit();
      "perf_stream": perf_stream();
      "stream_wait": stream_wait();
      default: found = 1'b0;
    endcase
  endtask

  // program length of the random tests, +rvm_random_ops=N overrides the default
  function int random_ops(int ops);
    void'($value$plusargs("rvm_random_ops=%d", ops));
    return ops;
  endfunction

  task first_access();
    rvm_tb_op ops[$];
    logic [31:0] id;
    bit err;
    longint unsigned first;
    env.set_backpressure(0, 100, 100);
    env.reset_request = 6;
    while (!env.in_reset) env.wait_cycles(1);
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_op st = one_lane(
          RVM_OP_STORE,
          40'h00_0004_0000 + 128 * s,
          3,
          RVM_SCOPE_WG,
          RVM_POL_NORMAL,
          64'hA5A5_0000_0000_0000 | s
      );
      rvm_tb_prog p = new();
      p.add(st);
      ops.push_back(st);
      env.start_prog(s, 0, p);
    end
    while (env.in_reset || env.since_reset < 2) env.wait_cycles(1);
    first = env.cycle;
    env.apb_access(0, CSR_ID, 0, 4'h0, id, err);
    if (env.since_reset != 4)
      env.fail(
          $sformatf(
          "APB read in the first cycle after reset completed %0d cycles late", env.since_reset - 4
          ));
    if (err || id != 32'h52564D53) env.fail($sformatf("ID read %h, pslverr %0d", id, err));
    env.wait_idle();
    foreach (ops[i]) begin
      if (!ops[i].done) env.fail("request from the first cycle after reset not answered");
      else if (ops[i].accept_cycle > first + RESET_SWEEP_LIMIT)
        env.fail($sformatf(
                 "sm%0d request accepted %0d cycles after reset, limit %0d",
                 i,
                 ops[i].accept_cycle - first,
                 RESET_SWEEP_LIMIT
                 ));
      else
        env.note($sformatf(
                 "sm%0d request accepted %0d cycles after reset", i, ops[i].accept_cycle - first
                 ));
    end
    single_access();
  endtask

  task csr_regs();
    logic [31:0] v;
    bit err;
    logic [11:0] absent[] = '{12'h0C0, 12'h118, 12'h1F4, 12'h278, 12'h2FC, 12'h3F0};
    env.apb_access(0, CSR_ID, 0, 0, v, err);
    if (err || v != 32'h52564D53) env.fail($sformatf("ID %h", v));
    env.apb_access(0, CSR_VERSION, 0, 0, v, err);
    if (err || v != 32'h0000_0100) env.fail($sformatf("VERSION %h", v));
    env.apb_access(0, CSR_CONFIG, 0, 0, v, err);
    if (err || v != {8'd16, 8'(env.num_ports), 8'(env.num_slices), 8'(env.num_sms)})
      env.fail($sformatf("CONFIG %h", v));
    env.apb_access(0, CSR_APERTURE_LIMIT, 0, 0, v, err);
    if (err || v != 32'h0FFF_FFFF) env.fail($sformatf("APERTURE_LIMIT reset %h", v));
    env.apb_access(0, CSR_APERTURE_BASE, 0, 0, v, err);
    if (err || v != 0) env.fail($sformatf("APERTURE_BASE reset %h", v));
    for (int s = 0; s < env.num_sms; s++) begin
      env.apb_access(0, CSR_CARVE + 12'(4 * s), 0, 0, v, err);
      if (err || v != 4) env.fail($sformatf("CARVE_%0d reset %h", s, v));
    end
    env.apb_access(0, CSR_ERR_STATUS, 0, 0, v, err);
    if (err || v != 0) env.fail($sformatf("ERR_STATUS reset %h", v));
    env.apb_access(0, CSR_ERR_INFO, 0, 0, v, err);
    if (err || v != 0) env.fail($sformatf("ERR_INFO of an empty queue %h", v));

    // rejected writes
    env.apb_access(1, CSR_ID, 32'h1234, 4'hF, v, err);
    if (!err || v != 0) env.fail("write to ID not answered with pslverr");
    env.apb_access(1, CSR_CARVE, 32'd5, 4'hF, v, err);
    if (!err) env.fail("CARVE value 5 not answered with pslverr");
    env.apb_access(1, CSR_CARVE, 32'd1, 4'h3, v, err);
    if (!err) env.fail("write with pstrb 3 not answered with pslverr");
    env.apb_access(0, CSR_CARVE, 0, 0, v, err);
    if (err || v != 4) env.fail($sformatf("CARVE_0 changed by rejected writes to %h", v));
    env.apb_access(0, CSR_MAINT_CMD, 0, 0, v, err);
    if (err || v != 0) env.fail($sformatf("MAINT_CMD reset %h, pslverr %0d", v, err));
    env.apb_access(0, CSR_MAINT_STATUS, 0, 0, v, err);
    if (err || v != 0) env.fail($sformatf("MAINT_STATUS reset %h, pslverr %0d", v, err));
    env.apb_access(0, CSR_COUNTER, 0, 0, v, err);
    if (err) env.fail("read of COUNTER_0_LO answered with pslverr");
    env.apb_access(1, CSR_COUNTER, 32'h1, 4'hF, v, err);
    if (!err) env.fail("write to COUNTER_0_LO not answered with pslverr");
    foreach (absent[i]) begin
      env.apb_access(0, absent[i], 0, 0, v, err);
      if (!err || v != 0) env.fail($sformatf("read of unmapped %h not answered with pslverr", absent[i]));
    end
    env.apb_access(0, CSR_CARVE + 12'(4 * env.num_sms), 0, 0, v, err);
    if (!err && env.num_sms < 16)
      env.fail("read of CARVE past num_sms not answered with pslverr");

    // read and write registers
    env.apb_access(1, CSR_IRQ_ENABLE, 32'h7, 4'hF, v, err);
    if (err || v != 0) env.fail("IRQ_ENABLE write");
    env.apb_access(0, CSR_IRQ_ENABLE, 0, 0, v, err);
    if (err || v != 7) env.fail($sformatf("IRQ_ENABLE read %h", v));
    env.apb_access(1, CSR_HASH, 32'h1, 4'hF, v, err);
    env.apb_access(0, CSR_HASH, 0, 0, v, err);
    if (err || v != 32'h1) env.fail($sformatf("HASH read %h, SELECT 1 and ACTIVE 0 expected", v));
    env.apb_access(1, CSR_HASH, 32'h0, 4'hF, v, err);
    for (int ways = 0; ways <= 4; ways++) begin
      env.set_carve(0, ways);
      env.apb_access(0, CSR_CARVE, 0, 0, v, err);
      if (err || v != 32'(ways))
        env.fail($sformatf("CARVE_0 read %h after writing %0d", v, ways));
    end
    env.set_aperture(28'h10, 28'hFFFF);
    env.apb_access(0, CSR_APERTURE_BASE, 0, 0, v, err);
    if (v != 32'h10) env.fail($sformatf("APERTURE_BASE read %h", v));
    env.apb_access(0, CSR_APERTURE_LIMIT, 0, 0, v, err);
    if (v != 32'hFFFF) env.fail($sformatf("APERTURE_LIMIT read %h", v));
    env.set_aperture(0, 28'hFFF_FFFF);

    // one access to count the test as checked
    single_access();
  endtask

  // one store and the loads of it from every SM
  task single_access();
    for (int s = 0; s < env.num_sms; s++) begin
      longint unsigned a = 40'h00_0001_0000 + 64 * s + 8;
      logic [63:0] d = {32'hC0DE_0000 + 32'(s), 32'h1234_5678};
      rvm_tb_op st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, d);
      rvm_tb_op ld_wg = one_lane(RVM_OP_LOAD, a, 3);
      rvm_tb_op ld_dev = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
      rvm_tb_op ld_half = one_lane(RVM_OP_LOAD, a + 4, 2, RVM_SCOPE_WG, RVM_POL_UNCACHED);
      env.run_op(s, 0, st);
      env.run_op(s, 0, ld_wg);
      env.run_op(s, 0, ld_dev);
      env.run_op(s, 0, ld_half);
      env.expect_lane(ld_wg, 0, RVM_ERR_NONE, d, 1, "WG load after store");
      env.expect_lane(ld_dev, 0, RVM_ERR_NONE, d, 1, "DEV load after store");
      env.expect_lane(ld_half, 0, RVM_ERR_NONE, {32'd0, d[63:32]}, 1, "upper word load");
    end
    for (int s = 0; s < env.num_sms; s++) begin
      longint unsigned a = 40'h00_0002_0000 + 128 * s;
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3);
      env.run_op(s, 1, ld);
      env.expect_lane(ld, 0, RVM_ERR_NONE, memory_word(a, 8), 1, "cold load");
    end
  endtask

  // lane patterns stored and read back by the same warp
  task coalescing();
    env.set_backpressure(10, 70, 70);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 5; w++) begin
        rvm_tb_prog p = new();
        longint unsigned base = 40'h00_0100_0000 + 40'h10_0000 * w + 40'h1_0000 * s;
        for (int size = 0; size < 4; size++) begin
          int unsigned n = 1 << size;
          rvm_tb_op st = make_req(
              RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          for (int i = 0; i < RVM_LANES; i++) begin
            longint unsigned a;
            case (w)
              0: a = base + i * n;
              1: a = base + i * 128 + 32 * (i % 4);
              2: a = base + rng.below(64 * 1024 / n) * n;
              3: a = base + (i / 2) * n;
              default: a = base + ((i * 7) % 32) * n + ((i % 3) * 4096);
            endcase
            set_lane(st, i, a, rng.next());
          end
          p.add(st);
          for (int k = 0; k < 3; k++) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'(size), rvm_scope_e'(2'(k)), rvm_policy_e'(2'(k))
            );
            ld.req.lane_mask = st.req.lane_mask;
            ld.req.lane = st.req.lane;
            p.add(ld);
          end
          // mixed sizes over the same bytes
          if (size == 3) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd0, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, st.req.lane[i/8].addr + i % 8);
            p.add(ld);
          end
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
  endtask

  task checker_errors();
    rvm_tb_prog p = new();
    rvm_tb_op ops[$];
    rvm_tb_op o;
    rvm_err_rec_t recs[$];
    logic [31:0] v;
    env.set_backpressure(0, 100, 100);
    env.set_carve(0, 2);
    env.set_aperture(28'h100, 28'h1FFFF);

    // global lanes: good, misaligned, below and above the aperture
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0000);
    set_lane(o, 1, 40'h00_0010_0102);
    set_lane(o, 2, 40'h00_000F_FFFC);
    set_lane(o, 3, 40'h00_2000_0000);
    set_lane(o, 4, 40'h00_1FFF_FFFC);
    set_lane(o, 7, 40'h00_000F_FFFE);
    ops.push_back(o);

    // shared lanes: good, past the window, high bits, misaligned past the window
    o = make_req(RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h0_0000, 64'h1111);
    set_lane(o, 1, 40'h0_FFF8, 64'h2222);
    set_lane(o, 2, 40'h1_0000, 64'h3333);
    set_lane(o, 3, 40'h2_0000, 64'h4444);
    set_lane(o, 4, 40'h1_0004, 64'h5555);
    ops.push_back(o);

    // atomic checks
    o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd1, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0200, 64'd1);
    set_lane(o, 5, 40'h00_0010_0203, 64'd1);
    ops.push_back(o);
    o = make_req(RVM_OP_ATOMIC, RVM_SPACE_SHARED, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h0_0100, 64'd1);
    ops.push_back(o);
    o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    o.req.amo = RVM_AMO_FADD;
    set_lane(o, 0, 40'h00_0010_0300, 64'd1);
    ops.push_back(o);
    o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    o.req.amo = rvm_amo_e'(4'd12);
    set_lane(o, 3, 40'h00_0010_0300, 64'd1);
    ops.push_back(o);
    o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    set_lane(o, 1, 40'h00_0010_0302, 64'd1);
    set_lane(o, 2, 40'h00_0000_0300, 64'd1);
    ops.push_back(o);

    // malformed requests
    o = make_req(rvm_op_e'(3'd5), RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0000);
    set_lane(o, 9, 40'h00_0010_0040);
    ops.push_back(o);
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_RESERVED, RVM_POL_NORMAL);
    set_lane(o, 2, 40'h00_0010_0000);
    ops.push_back(o);
    o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_RESERVED);
    set_lane(o, 2, 40'h00_0010_0000, 64'hBAD);
    ops.push_back(o);
    ops.push_back(make_fence(RVM_SEM_RESERVED, RVM_SCOPE_DEV));
    ops.push_back(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_RESERVED));
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0000);
    o.warp_override = 50;
    ops.push_back(o);

    // empty lane mask and a store whose failed lanes must not write
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
    ops.push_back(o);
    foreach (ops[i]) p.add(ops[i]);
    o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0400, 64'h0123_4567_89AB_CDEF);
    set_lane(o, 1, 40'h00_0010_0444, 64'hFFFF_FFFF_FFFF_FFFF);
    p.add(o);
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    set_lane(o, 0, 40'h00_0010_0400);
    set_lane(o, 1, 40'h00_0010_0440);
    set_lane(o, 2, 40'h00_0010_0448);
    p.add(o);
    env.start_prog(0, 5, p);
    env.wait_idle();

    // one record per failing request, in order
    env.drain_records(recs);
    if (recs.size() != env.ref_model.records[0].size())
      env.fail($sformatf(
               "%0d error records, expected %0d", recs.size(), env.ref_model.records[0].size()));
    foreach (recs[i]) begin
      rvm_err_rec_t want;
      if (i >= env.ref_model.records[0].size()) break;
      want = env.ref_model.records[0][i];
      if (recs[i].event_type != want.event_type || recs[i].unit != want.unit ||
          recs[i].index != want.index || recs[i].warp_valid != want.warp_valid ||
          recs[i].warp != want.warp || recs[i].addr != want.addr ||
          recs[i].syndrome != want.syndrome)
        env.fail($sformatf(
                 "record %0d: event %0d unit %0d index %0d warp %0d/%0d addr %h syndrome %0d, expected event %0d unit %0d index %0d warp %0d/%0d addr %h syndrome %0d",
                 i,
                 recs[i].event_type,
                 recs[i].unit,
                 recs[i].index,
                 recs[i].warp_valid,
                 recs[i].warp,
                 recs[i].addr,
                 recs[i].syndrome,
                 want.event_type,
                 want.unit,
                 want.index,
                 want.warp_valid,
                 want.warp,
                 want.addr,
                 want.syndrome
                 ));
    end
    env.csr_read(CSR_ERR_OVERFLOW, v);
    if (v != 0) env.fail($sformatf("ERR_OVERFLOW %0d", v));
    env.set_aperture(0, 28'hFFF_FFFF);
  endtask

  task fence_open();
    rvm_tb_prog p = new();
    rvm_tb_op fence = make_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_DEV);
    rvm_tb_op early = one_lane(RVM_OP_LOAD, 40'h00_0005_0000, 3);
    rvm_tb_op st = one_lane(
        RVM_OP_STORE, 40'h00_0005_0080, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'h55
    );
    rvm_err_rec_t recs[$];
    env.set_backpressure(0, 100, 100);
    early.ignore_fence = 1;
    p.add(st);
    p.add(fence);
    p.add(early);
    env.sms[0].rsp_ready_pct = 0;
    env.start_prog(0, 7, p);
    env.wait_cycles(400);
    env.sms[0].rsp_ready_pct = 100;
    env.wait_idle();
    env.expect_lane(early, 0, RVM_ERR_MALFORMED, 0, 0, "request behind an open fence");
    if (early.status != RVM_ERR_MALFORMED)
      env.fail($sformatf("request behind an open fence has status %0d", early.status));
    env.drain_records(recs);
    if (recs.size() != 1 || recs[0].event_type != RVM_EV_MALFORMED || recs[0].warp != 7)
      env.fail($sformatf(
               "%0d records after the open-fence request, one MALFORMED expected", recs.size()));
    single_access();
  endtask

  task shared_banks();
    env.ref_model.strict_shared = 1;
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 6; w++) begin
        rvm_tb_prog p = new();
        for (int size = 0; size < 4; size++) begin
          int unsigned n = 1 << size;
          rvm_tb_op st = make_req(
              RVM_OP_STORE, RVM_SPACE_SHARED, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_SHARED, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          longint unsigned base = 40'h0_2000 * w;
          for (int i = 0; i < RVM_LANES; i++) begin
            longint unsigned a;
            case (w)
              0: a = base + i * n;
              1: a = base + i * 8 + (i % 2) * 4 * (n < 4);
              2: a = base + i * 128;
              3: a = base;
              4: a = base + (i % 4) * 128 + (i / 4) * n;
              default: a = base + rng.below(8192 / n) * n;
            endcase
            set_lane(st, i, a, rng.next());
          end
          ld.req.lane_mask = st.req.lane_mask;
          ld.req.lane = st.req.lane;
          p.add(st);
          p.add(ld);
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();

    // publish across warps of one SM with WG fences
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, 40'h0_F000 + 8 * i, rng.next());
      ld.req.lane_mask = st.req.lane_mask;
      ld.req.lane = st.req.lane;
      env.run_op(s, 10, st);
      env.run_op(s, 10, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG));
      env.run_op(s, 11, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG));
      env.run_op(s, 11, ld);
      for (int i = 0; i < RVM_LANES; i++)
      env.expect_lane(ld, i, RVM_ERR_NONE, st.req.lane[i].data, 1,
                      "shared data after WG acquire");
    end
  endtask

  // every carve-out value, changed while traffic runs
  task carve_traffic();
    env.set_backpressure(10, 80, 80);
    for (int round = 0; round < 5; round++) begin
      int ways = (round + 2) % 5;
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 8; w++) begin
          rvm_tb_prog_random p = new(
              env.seed * 5000 + round * 100 + s * 10 + w, 30, s * TB_WARPS + w
          );
          p.shared_window = 128 * 1024;
          p.shared_pct = 30;
          env.start_prog(s, w, p);
        end
      end
      env.wait_cycles(100);
      for (int s = 0; s < env.num_sms; s++) begin
        env.csr_write(CSR_CARVE + 12'(4 * s), 32'(ways));
        env.ref_model.carve_written(s, ways);
      end
      for (int s = 0; s < env.num_sms; s++) env.wait_applied(s);
      env.wait_idle();

      // window edges at this value
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned window = longint'(TB_L1_WAYS - ways) * 32768;
        rvm_tb_op o = make_req(
            RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        rvm_tb_op ld = make_req(
            RVM_OP_LOAD, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        set_lane(o, 0, 0, 64'h0F0F);
        set_lane(o, 1, (window >= 8) ? window - 8 : 0, 64'h7777);
        set_lane(o, 2, window, 64'h8888);
        set_lane(o, 3, 40'h1_FFF8, 64'h9999);
        ld.req.lane_mask = o.req.lane_mask;
        ld.req.lane = o.req.lane;
        env.run_op(s, 20, o);
        env.run_op(s, 20, ld);
        env.expect_lane(ld, 2, RVM_ERR_SHARED, 0, 0, "shared lane at the window end");
        // at zero ways the last word is also lane 3's address, and the higher lane wins
        if (ways == 0) env.expect_lane(ld, 1, RVM_ERR_NONE, 64'h9999, 1, "last shared word");
        else if (ways < 4) env.expect_lane(ld, 1, RVM_ERR_NONE, 64'h7777, 1, "last shared word");
        else env.expect_lane(ld, 1, RVM_ERR_SHARED, 0, 0, "no shared window");
      end
    end
    begin
      rvm_err_rec_t recs[$];
      env.drain_records(recs);
    end
  endtask

  // byte-masked stores to sectors resident in the L1
  task byte_mask();
    for (int s = 0; s < env.num_sms; s++) begin
      longint unsigned line = 40'h00_0006_0000 + 40'h1000 * s;
      rvm_tb_prog p = new();
      rvm_tb_op warm = make_req(
          RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
      );
      for (int i = 0; i < RVM_LANES; i++) set_lane(warm, i, line + 4 * i);
      p.add(warm);
      for (int k = 0; k < 12; k++) begin
        int size = k % 3;
        rvm_tb_op st = make_req(
            RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        rvm_tb_op ld = make_req(
            RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        set_lane(st, 0, line + rng.below(128 >> size) * (1 << size), rng.next());
        set_lane(st, 1, line + rng.below(128 >> size) * (1 << size), rng.next());
        for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, line + 4 * i);
        p.add(st);
        p.add(ld);
      end
      p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      env.start_prog(s, 2, p);
    end
    env.wait_idle();

    // the merged lines seen from other warps and the other SM
    for (int s = 0; s < env.num_sms; s++) begin
      for (int t = 0; t < env.num_sms; t++) begin
        longint unsigned line = 40'h00_0006_0000 + 40'h1000 * s;
        rvm_tb_op ld = make_req(
            RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        for (int i = 0; i < 16; i++) set_lane(ld, i, line + 8 * i);
        env.run_op(t, 3, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        env.run_op(t, 3, ld);
      end
    end
  endtask

  task message_passing(rvm_scope_e scope, bit flag_in_flight);
    int rounds = 12;
    int producer_sm = 0;
    int consumer_sm = (scope == RVM_SCOPE_WG) ? 0 : env.num_sms - 1;
    longint unsigned data_addr = line_in_slice(40'h00_0008_0000, 0, 0);
    longint unsigned flag_addr = line_in_slice(40'h00_0008_8000, 0, 1);
    rvm_tb_prog producer = new();
    rvm_tb_prog_mp_consumer consumer = new();
    logic [RVM_LANES-1:0][63:0] round_data;
    env.set_backpressure(5, 90, 60);
    consumer.flag_addr = flag_addr;
    consumer.data_addr = data_addr;
    consumer.scope = scope;
    consumer.flag_scope = (scope == RVM_SCOPE_WG) ? RVM_SCOPE_WG : RVM_SCOPE_DEV;
    consumer.flag_in_flight = flag_in_flight;
    consumer.rounds = rounds;
    consumer.done_flag_base = 1000;

    // flag starts at zero, published to everyone
    env.run_op(producer_sm, 1, one_lane(
               RVM_OP_STORE, flag_addr, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'd0));
    env.run_op(producer_sm, 1, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
    background(20, 12, 150, 0);
    for (int r = 1; r <= rounds; r++) begin
      rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) begin
        logic [63:0] d = {32'(r), 32'(rng.next())};
        set_lane(st, i, data_addr + 8 * i, d);
        round_data[i] = d;
      end
      consumer.expect_rounds.push_back(round_data);
      if (r > 1) producer.add(make_item(ITEM_WAIT_FLAG, 1000 + r - 1));
      producer.add(st);
      producer.add(make_fence(RVM_SEM_RELEASE, scope));
      producer.add(one_lane(RVM_OP_STORE, flag_addr, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'(r)));
    end
    env.start_prog(producer_sm, 1, producer);
    env.start_prog(consumer_sm, 2, consumer);
    env.wait_idle(400000);
    if (consumer.round <= rounds)
      env.fail($sformatf("consumer stopped in round %0d", consumer.round));
    env.note($sformatf(
             "message passing: %0d flag loads, %0d flag loads returned before the acquire",
             consumer.spins,
             consumer.early_acquires
             ));
  endtask

  task store_buffering(rvm_scope_e scope);
    int rounds = 16;
    int both_old = 0;
    int sm_b = (scope == RVM_SCOPE_WG) ? 0 : env.num_sms - 1;
    longint unsigned x = line_in_slice(40'h00_0009_0000, 0, 0);
    longint unsigned y = line_in_slice(40'h00_0009_8000, 1 % env.num_slices, 0);
    env.set_backpressure(5, 90, 60);
    env.run_op(0, 1, one_lane(RVM_OP_STORE, x, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 0));
    env.run_op(0, 1, one_lane(RVM_OP_STORE, y, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 0));
    env.run_op(0, 1, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
    background(20, 12, 200, 0);
    for (int r = 1; r <= rounds; r++) begin
      rvm_tb_prog pa = new();
      rvm_tb_prog pb = new();
      rvm_tb_op   la = one_lane(RVM_OP_LOAD, y, 3, scope);
      rvm_tb_op   lb = one_lane(RVM_OP_LOAD, x, 3, scope);
      pa.add(one_lane(RVM_OP_STORE, x, 3, scope, RVM_POL_NORMAL, 64'(r)));
      pa.add(make_fence(RVM_SEM_ACQ_REL, scope));
      pa.add(la);
      pb.add(make_item(ITEM_DELAY, rng.below(6)));
      pb.add(one_lane(RVM_OP_STORE, y, 3, scope, RVM_POL_NORMAL, 64'(r)));
      pb.add(make_fence(RVM_SEM_ACQ_REL, scope));
      pb.add(lb);
      env.start_prog(0, 3, pa);
      env.start_prog(sm_b, 4, pb);
      while (!la.done || !lb.done) env.wait_cycles(1);
      if (la.result[0] < 64'(r) && lb.result[0] < 64'(r)) begin
        both_old++;
        env.fail($sformatf("store buffering round %0d: both loads returned the old value", r));
      end
    end
    env.wait_idle();
    env.note($sformatf("store buffering: %0d of %0d rounds saw both old values", both_old, rounds
             ));
  endtask

  // a store, an acquire and an atomic racing an L1 fill
  task fill_race();
    longint unsigned l1 = 40'h00_000A_0000;
    longint unsigned l2 = 40'h00_000A_1000;
    rvm_tb_op a_ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
    rvm_tb_op b_st = one_lane(
        RVM_OP_STORE, l1 + 8, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'hFEED_0001
    );
    rvm_tb_op c_ld = one_lane(RVM_OP_LOAD, l1 + 8, 3);
    rvm_tb_op c_ld2 = one_lane(RVM_OP_LOAD, l1 + 8, 3);
    rvm_tb_prog pa = new();
    rvm_tb_prog pb = new();
    rvm_tb_prog pc = new();
    env.set_backpressure(0, 100, 100);
    for (int i = 0; i < 16; i++) set_lane(a_ld, i, l1 + 8 * i);
    pa.add(a_ld);
    pb.add(make_item(ITEM_DELAY, 6));
    pb.add(b_st);
    pb.add(make_item(ITEM_SET_FLAG, 1));
    pc.add(make_item(ITEM_WAIT_FLAG, 1));
    pc.add(make_item(ITEM_DELAY, 2));
    pc.add(c_ld);
    env.start_prog(0, 0, pa);
    env.start_prog(0, 1, pb);
    env.start_prog(0, 2, pc);
    env.wait_idle();
    if (c_ld.accept_cycle > b_st.accept_cycle)
      env.expect_lane(c_ld, 0, RVM_ERR_NONE, 64'hFEED_0001, 1,
                      "load after a store racing a fill");
    env.run_op(0, 2, c_ld2);
    env.expect_lane(c_ld2, 0, RVM_ERR_NONE, 64'hFEED_0001, 1, "load after the raced fill ended");

    // another SM publishes while this SM's fill is in flight
    if (env.num_sms > 1) begin
      rvm_tb_op a2 = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_op p_st = one_lane(RVM_OP_STORE, l2, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'hFEED_0002);
      rvm_tb_op c2 = one_lane(RVM_OP_LOAD, l2, 3);
      rvm_tb_prog p0 = new();
      rvm_tb_prog p1 = new();
      rvm_tb_prog p2 = new();
      for (int i = 0; i < 16; i++) set_lane(a2, i, l2 + 8 * i);
      p0.add(a2);
      p1.add(make_item(ITEM_DELAY, 4));
      p1.add(p_st);
      p1.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      p1.add(make_item(ITEM_SET_FLAG, 2));
      p2.add(make_item(ITEM_WAIT_FLAG, 2));
      p2.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      p2.add(c2);
      env.start_prog(0, 4, p0);
      env.start_prog(1, 4, p1);
      env.start_prog(0, 5, p2);
      env.wait_idle();
      env.expect_lane(c2, 0, RVM_ERR_NONE, 64'hFEED_0002, 1,
                      "load after a DEV acquire racing a fill");
      if (!a2.done || a2.accept_cycle + 100 < c2.accept_cycle)
        env.note("the acquire did not overlap the fill");
    end
  endtask

  // write-throughs of one line completed out of order by memory
  task write_order();
    env.set_backpressure(0, 100, 70);
    foreach (env.axis[i]) begin
      env.axis[i].b_latency_min = 5;
      env.axis[i].b_latency_max = 300;
    end
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_prog p = new();
      for (int k = 0; k < 24; k++) begin
        longint unsigned a = 40'h00_0081_0000 + 40'h1000 * s + 128 * (k % 3) + 8 * (k % 5);
        rvm_tb_op st = one_lane(
            RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, {32'(s), 32'(k)}
        );
        st.req.sys_shared = 1;
        p.add(st);
        if (k % 6 == 5) begin
          rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_SYS);
          ld.req.sys_shared = 1;
          p.add(ld);
        end
      end
      p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS));
      env.start_prog(s, 6, p);
    end
    env.wait_idle();

    // a system release leaves every stored byte in memory
    for (int s = 0; s < env.num_sms; s++) begin
      for (int k = 0; k < 24; k++) begin
        longint unsigned a = 40'h00_0081_0000 + 40'h1000 * s + 128 * (k % 3) + 8 * (k % 5);
        int last = k;
        for (int j = k; j < 24; j++)
        if ((128 * (j % 3) + 8 * (j % 5)) == (128 * (k % 3) + 8 * (k % 5))) last = j;
        if (memory_word(a, 8) != {32'(s), 32'(last)})
          env.fail($sformatf(
                   "memory at %h holds %h after the SYS release, expected %h",
                   a,
                   memory_word(
                       a, 8
                   ),
                   {
                     32'(s), 32'(last)
                   }
                   ));
      end
    end
  endtask

  // partial uncached store, then a load miss before the write response
  task partial_uncached();
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[i]) begin
      env.axis[i].b_latency_min = 300;
      env.axis[i].b_latency_max = 400;
    end
    for (int s = 0; s < env.num_sms; s++) begin
      longint unsigned line = 40'h00_000C_0000 + 40'h2000 * s;
      rvm_tb_prog p = new();
      rvm_tb_op st = one_lane(
          RVM_OP_STORE, line + 36, 2, RVM_SCOPE_WG, RVM_POL_UNCACHED, 64'hCAFE_F00D
      );
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      for (int i = 0; i < 16; i++) set_lane(ld, i, line + 8 * i);
      p.add(st);
      p.add(make_item(ITEM_DELAY, 30));
      p.add(ld);
      env.start_prog(s, 8, p);
      env.wait_idle();
      for (int i = 0; i < 16; i++) begin
        logic [63:0] want = memory_word(line + 8 * i, 8);
        if (i == 4) want[63:32] = 32'hCAFE_F00D;
        env.expect_lane(ld, i, RVM_ERR_NONE, want, 1, "load after a partial uncached store");
      end
    end
  endtask

  // a failed beat of a merged fill costs only the lanes of that sector
  task fill_error();
    env.set_backpressure(0, 100, 100);
    for (int kind = 1; kind <= 3; kind++) begin
      longint unsigned line = 40'h00_000D_0000 + 40'h1000 * kind;
      rvm_tb_op loads[$];
      rvm_err_rec_t recs[$];
      env.axis[0].read_fault[line+64] = kind;
      for (int port = 1; port < env.num_ports; port++) env.axis[port].read_fault[line+64] = kind;
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 3; w++) begin
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          rvm_tb_prog p = new();
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, line + 4 * ((i + 8 * w) % 32));
          p.add(ld);
          loads.push_back(ld);
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      foreach (loads[k]) begin
        for (int i = 0; i < RVM_LANES; i++) begin
          longint unsigned a = longint'(loads[k].req.lane[i].addr);
          bool_check(loads[k], i, (a - line) / 32 == 2, a);
        end
      end
      for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault.delete();

      // the sector was not installed, a reload fetches it again
      begin
        rvm_tb_op again = make_req(
            RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        for (int i = 0; i < 8; i++) set_lane(again, i, line + 64 + 4 * i);
        env.run_op(0, 9, again);
        for (int i = 0; i < 8; i++)
        env.expect_lane(again, i, RVM_ERR_NONE, memory_word(line + 64 + 4 * i, 4), 1,
                        "reload of a failed sector");
      end
      env.drain_records(recs);
      if (recs.size() != 1) env.fail($sformatf("%0d records for one failed beat", recs.size()));
      else begin
        rvm_event_e want = (kind == 3) ? RVM_EV_POISON_READ : RVM_EV_AXI_READ;
        logic [7:0] syndrome = (kind == 1) ? 8'd2 : (kind == 2) ? 8'd3 : 8'd0;
        if (recs[0].event_type != want || recs[0].unit != RVM_UNIT_SLICE ||
            recs[0].addr != rvm_addr_t'(line + 64) || recs[0].syndrome != syndrome ||
            recs[0].warp_valid)
          env.fail($sformatf(
                   "record event %0d unit %0d addr %h syndrome %0d, expected %0d %0d %h %0d",
                   recs[0].event_type,
                   recs[0].unit,
                   recs[0].addr,
                   recs[0].syndrome,
                   want,
                   RVM_UNIT_SLICE,
                   line + 64,
                   syndrome
                   ));
      end
    end

    // bytes merged into a failed fill still reach memory
    begin
      longint unsigned line = 40'h00_000D_8000;
      rvm_tb_op st = one_lane(
          RVM_OP_STORE, line + 40, 2, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'h0BAD_F111
      );
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, line + 40, 2, RVM_SCOPE_DEV);
      rvm_err_rec_t recs[$];
      rvm_tb_op rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV);
      rel.status_write_ok = 1;
      for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault[line+32] = 1;
      env.run_op(0, 10, st);
      env.run_op(0, 10, rel);
      env.wait_cycles(400);
      env.run_op(0, 10, ld);
      env.expect_lane(ld, 0, RVM_ERR_NONE, 64'h0BAD_F111, 1, "store merged into a failed fill");
      for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault.delete();
      env.drain_records(recs);
    end
  endtask

  function void bool_check(rvm_tb_op ld, int lane, bit failed, longint unsigned a);
    if (failed) env.expect_lane(ld, lane, RVM_ERR_DATA, 0, 0, "lane on the failed sector");
    else env.expect_lane(ld, lane, RVM_ERR_NONE, memory_word(a, 4), 1, "lane on a good sector");
  endfunction

  // write errors: retried, persistent on a write-through, persistent on a write-back
  task write_error();
    longint unsigned a = 40'h00_0082_0000;
    longint unsigned line = a & ~longint'(127);
    rvm_err_rec_t recs[$];
    rvm_tb_op st, rel;
    logic [31:0] v;
    int lost;
    env.set_backpressure(0, 100, 100);

    // one error, then the retry lands
    for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[line] = 1;
    st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, 64'h1111_2222_3333_4444);
    st.req.sys_shared = 1;
    rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
    env.run_op(0, 12, st);
    env.run_op(0, 12, rel);
    if (rel.status != RVM_ERR_NONE)
      env.fail($sformatf("release after a retried write has status %0d", rel.status));
    if (memory_word(a, 8) != 64'h1111_2222_3333_4444)
      env.fail("retried write-through not in memory");
    env.drain_records(recs);
    if (recs.size() != 1 || recs[0].event_type != RVM_EV_AXI_WRITE || recs[0].syndrome != 1)
      env.fail(
          $sformatf(
          "%0d records for one write error, one AXI_WRITE with attempt 1 expected", recs.size()));

    // three errors on a write-through
    for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[line] = 3;
    st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, 64'h5555_6666_7777_8888);
    st.req.sys_shared = 1;
    rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
    rel.status_write_ok = 1;
    env.ref_model.sticky_possible = 1;
    env.run_op(0, 12, st);
    env.run_op(0, 12, rel);
    if (rel.status != RVM_ERR_WRITE)
      env.fail($sformatf(
               "release after a failed write-through has status %0d, WRITE expected", rel.status
               ));
    if (memory_word(a, 8) != 64'h1111_2222_3333_4444)
      env.fail("failed write-through changed memory");
    rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
    env.run_op(0, 12, rel);
    if (rel.status != RVM_ERR_NONE) env.fail("sticky write error not cleared by the release");
    env.drain_records(recs);
    if (recs.size() != 3)
      env.fail($sformatf(
               "%0d records for a write-through failing three times, 3 expected", recs.size()));
    foreach (recs[i])
      if (recs[i].event_type != RVM_EV_AXI_WRITE || recs[i].syndrome != 8'(i + 1) ||
        recs[i].uncontained)
        env.fail($sformatf(
                 "record %0d event %0d syndrome %0d", i, recs[i].event_type, recs[i].syndrome));
    for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault.delete();

    // dirty victims whose write-backs always fail
    env.csr_write(CSR_IRQ_STATUS, 32'h7);
    env.csr_write(CSR_IRQ_ENABLE, 32'h4);
    begin
      rvm_tb_prog p = new();
      longint unsigned base = 40'h00_0100_0000;
      for (int k = 0; k < 20; k++) begin
        longint unsigned la = base + longint'(k) * (longint'(128) << (env.slice_bits + env.set_bits + 4));
        rvm_tb_op s2 = make_req(
            RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        for (int i = 0; i < 16; i++) set_lane(s2, i, la + 8 * i, rng.next());
        for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[la] = 3;
        p.add(s2);
      end
      p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      env.start_prog(0, 13, p);
      env.wait_idle();
      env.wait_cycles(3000);
    end
    env.drain_records(recs);
    lost = 0;
    foreach (recs[i])
      if (recs[i].event_type == RVM_EV_LOST_WRITE) begin
        lost++;
        if (!recs[i].uncontained || recs[i].syndrome != 3)
          env.fail($sformatf(
                   "LOST_WRITE record with uncontained %0d syndrome %0d",
                   recs[i].uncontained,
                   recs[i].syndrome
                   ));
      end
    if (lost == 0) env.fail("no LOST_WRITE record after write-backs failed three times");
    env.csr_read(CSR_IRQ_STATUS, v);
    if (!v[2]) env.fail($sformatf("IRQ_STATUS %h without FATAL after a lost write", v));
    if (env.errors == 0 && lost != 0) env.note($sformatf("%0d lost write-backs logged", lost));
    env.csr_write(CSR_IRQ_STATUS, 32'h7);
    for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault.delete();
  endtask

  // system acquire racing a system-shared L2 fill and a host write
  task sys_acquire_fill();
    longint unsigned a = 40'h00_0083_0000;
    rvm_tb_op warm = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
    rvm_tb_op acq = make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_SYS);
    rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
    rvm_tb_op ld_wg = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_WG);
    rvm_tb_prog p0 = new();
    int other = env.num_sms - 1;
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[i]) env.axis[i].snapshot_at_ar = 1;
    warm.req.sys_shared = 1;
    ld.req.sys_shared = 1;
    ld_wg.req.sys_shared = 1;
    p0.add(warm);
    env.start_prog(0, 14, p0);
    while (env.axis[0].reads_accepted == 0) env.wait_cycles(1);
    env.wait_cycles(2);
    for (int b = 0; b < 8; b++) begin
      env.mem.write(a + b, 8'h60 + 8'(b));
      env.ref_model.host_write(a + b, 8'h60 + 8'(b), env.cycle);
    end
    env.run_op(other, 14, acq);
    env.run_op(other, 14, ld);
    env.run_op(other, 14, ld_wg);
    env.expect_lane(ld, 0, RVM_ERR_NONE, 64'h6766_6564_6362_6160, 1,
                    "DEV load after a SYS acquire that raced a fill");
    env.expect_lane(ld_wg, 0, RVM_ERR_NONE, 64'h6766_6564_6362_6160, 1,
                    "WG load after a SYS acquire that raced a fill");
    if (warm.done && warm.done_cycle < acq.accept_cycle)
      env.note("the system acquire did not overlap the fill");
    env.wait_idle();
    foreach (env.axis[i]) env.axis[i].snapshot_at_ar = 0;
  endtask

  // Every lane of every request adds one to one 64-bit word. The old values must be the counts
  // start .. start + lanes - 1, each once, and the word is served at the atomic unit's rate of one
  // lane per cycle plus a fixed allowance for the network and the first miss.
  task hot_atomics(int warps);
    longint unsigned counter = 40'h00_0022_8000;
    int requests = (4 + env.num_sms - 1) / env.num_sms;
    rvm_tb_op ops[$];
    bit seen[longint unsigned];
    logic [63:0] start;
    longint unsigned first_cycle;
    longint unsigned elapsed;
    int total = 0;
    int bad = 0;

    env.wait_idle();
    start = memory_word(counter, 8);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < warps; w++) begin
        rvm_tb_prog p = new();
        for (int n = 0; n < requests; n++) begin
          rvm_tb_op o = make_req(
              RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, counter, 64'd1);
          total += RVM_LANES;
          ops.push_back(o);
          p.add(o);
        end
        env.start_prog(s, w, p);
      end
    end
    first_cycle = env.cycle;
    env.wait_idle();
    elapsed = env.cycle - first_cycle;

    foreach (ops[k]) begin
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned old_value = ops[k].result[i] - start;
        if (ops[k].result_err[i] != RVM_ERR_NONE || old_value >= longint'(total)
            || seen.exists(old_value)) begin
          bad++;
        end
        seen[old_value] = 1;
      end
    end
    if (bad != 0) env.fail($sformatf("%0d of %0d atomic lanes returned a wrong old value", bad, total));

    begin
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, counter, 3, RVM_SCOPE_DEV);
      env.run_op(0, 40, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      env.run_op(0, 40, ld);
      ld.no_data_check = 1;
      env.expect_lane(ld, 0, RVM_ERR_NONE, start + 64'(total), 1, "word after every add");
    end

    $display("hot word: %0d lanes in %0d cycles", total, elapsed);
    if (elapsed > longint'(total) + 2000) begin
      env.fail($sformatf(
               "%0d lanes on one word took %0d cycles, beyond one atomic per cycle plus 2000",
               total, elapsed));
    end
  endtask

  task atomics();
    rvm_tb_prog p;
    longint unsigned counter = 40'h00_0021_8000;
    int total = 0;
    logic [31:0] fp_cases[$] = '{
        32'h3F800000,
        32'h3F800000,
        32'h00000001,
        32'h80000001,
        32'h7F7FFFFF,
        32'h7F7FFFFF,
        32'h7FC00001,
        32'h3F800000,
        32'hFF800000,
        32'h7F800000,
        32'h00400000,
        32'h00400000,
        32'h3F800001,
        32'hB3800000,
        32'h4B800000,
        32'h3F800000,
        32'h4B7FFFFF,
        32'h3F000000,
        32'h80000000,
        32'h80000000
    };
    env.set_backpressure(5, 90, 80);

    // private words of each warp, exact old values
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 8; w++) begin
        longint unsigned base = 40'h00_0020_0000 + 64 * (s * TB_WARPS + w);
        p = new();
        for (int k = 0; k < 4; k++) begin
          env.private_words[base+16*k]   = 1;
          env.private_words[base+16*k+8] = 1;
          env.ref_model.track_word(base + 16 * k);
          env.ref_model.track_word(base + 16 * k + 8);
        end
        for (int n = 0; n < 30; n++) begin
          rvm_tb_op o = make_req(
              RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          int lanes = 1 + rng.below(4);
          o.req.amo = rvm_amo_e'(4'(rng.below(11)));
          if (o.req.amo != RVM_AMO_FADD && rng.percent(50)) o.req.size = RVM_SIZE_8;
          for (int i = 0; i < lanes; i++) begin
            int word = rng.below(4);
            set_lane(o, i * 8 + rng.below(8),
                     base + 16 * word + ((o.req.size == RVM_SIZE_8) ? 0 : 8), rng.next(),
                     rng.percent(50) ? 64'd0 : rng.next());
          end
          if (o.req.amo == RVM_AMO_CAS && rng.percent(50)) begin
            for (int i = 0; i < RVM_LANES; i++) o.req.lane[i].compare = 0;
          end
          p.add(o);
        end
        env.start_prog(s, w, p);
      end
    end

    // one shared counter from every SM. The L2 performs one lane a cycle on one word, so the
    // requests per warp shrink with the SM count to keep the stream inside the watchdog bound.
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 8; w < 16; w++) begin
        p = new();
        for (int n = 0; n < (20 + env.num_sms - 1) / env.num_sms; n++) begin
          rvm_tb_op o = make_req(
              RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          int lanes = 1 + rng.below(32);
          for (int i = 0; i < lanes; i++) set_lane(o, i, counter, 64'd1);
          total += lanes;
          p.add(o);
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    begin
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, counter, 3, RVM_SCOPE_DEV);
      logic [63:0] start = memory_word(counter, 8);
      env.run_op(0, 20, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      env.run_op(0, 20, ld);
      ld.no_data_check = 1;
      env.expect_lane(ld, 0, RVM_ERR_NONE, start + 64'(total), 1,
                      "counter after every atomic add");
    end

    // FP32 add cases against the reference adder
    for (int k = 0; k + 1 < fp_cases.size(); k += 2) begin
      longint unsigned word = 40'h00_0021_0000 + 8 * k;
      rvm_tb_op init = one_lane(
          RVM_OP_STORE, word, 2, RVM_SCOPE_WG, RVM_POL_NORMAL, {32'd0, fp_cases[k]}
      );
      rvm_tb_op add = one_lane(
          RVM_OP_ATOMIC, word, 2, RVM_SCOPE_DEV, RVM_POL_NORMAL, {32'd0, fp_cases[k+1]}
      );
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, word, 2, RVM_SCOPE_DEV);
      add.req.amo = RVM_AMO_FADD;
      env.run_op(0, 21, init);
      env.run_op(0, 21, add);
      env.run_op(0, 21, ld);
      env.expect_lane(add, 0, RVM_ERR_NONE, {32'd0, fp_cases[k]}, 1, "FADD old value");
      env.expect_lane(ld, 0, RVM_ERR_NONE, {32'd0, fp32_add(fp_cases[k], fp_cases[k+1])}, 1,
                      $sformatf("FADD %h + %h", fp_cases[k], fp_cases[k+1]));
    end
  endtask

  task reset_mid();
    logic [31:0] v;
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
    random_start(0, 100, 0);
    env.wait_cycles(3000);
    env.note($sformatf("reset with %0d requests outstanding", env.sb.pending()));
    env.do_reset(20);
    env.end_progs();
    while (env.since_reset < 2) env.wait_cycles(1);
    first_access_checks();
    env.csr_read(CSR_CARVE, v);
    if (v != 4) env.fail($sformatf("CARVE_0 reads %0d after reset, 4 expected", v));
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 1);
    random_start(0, 40, 0);
    env.wait_idle();
  endtask

  task first_access_checks();
    logic [31:0] id;
    bit err;
    rvm_tb_op ops[$];
    longint unsigned first = env.cycle;
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_op   ld = one_lane(RVM_OP_LOAD, 40'h00_0004_1000 + 128 * s, 3);
      rvm_tb_prog p = new();
      p.add(ld);
      ops.push_back(ld);
      env.sms[s].gap_pct = 0;
      env.start_prog(s, 47, p);
    end
    env.apb_access(0, CSR_ID, 0, 4'h0, id, err);
    if (env.since_reset != 4)
      env.fail($sformatf(
               "APB read in the first cycle after reset took until cycle %0d", env.since_reset));
    if (err || id != 32'h52564D53) env.fail($sformatf("ID read %h after reset", id));
    env.wait_idle();
    foreach (ops[i])
      if (ops[i].done && ops[i].accept_cycle > first + RESET_SWEEP_LIMIT)
        env.fail($sformatf(
                 "sm%0d request accepted %0d cycles after reset", i, ops[i].accept_cycle - first
                 ));
  endtask

  task release_latency();
    env.set_backpressure(0, 100, 90);
    env.sms[0].sticky = 1;
    background(30, 4, 100, -1);
    for (int w = 0; w < 16; w++) begin
      rvm_tb_prog p = new();
      for (int r = 0; r < 12; r++) begin
        int stores = 1 + rng.below(3);
        for (int k = 0; k < stores; k++) begin
          rvm_tb_op st = make_req(
              RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          longint unsigned base = 40'h00_0050_0000 + 40'h1000 * w + 128 * rng.below(32);
          for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, base + 8 * (i % 16), rng.next());
          p.add(st);
        end

        // loads that miss to memory, so some releases wait for a load instead of an ack
        if (rng.percent(50)) begin
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD,
              RVM_SPACE_GLOBAL,
              2'd2,
              rng.percent(
                  50
              ) ? RVM_SCOPE_DEV : RVM_SCOPE_WG,
              RVM_POL_NORMAL
          );
          longint unsigned base = 40'h00_0060_0000 + 40'h4000 * w + 128 * (4 * r + rng.below(4));
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 4 * i);
          p.add(ld);
        end
        p.add(make_fence(
              (r % 3 == 2) ? RVM_SEM_ACQ_REL : RVM_SEM_RELEASE,
              (r % 4 == 3) ? RVM_SCOPE_SYS : RVM_SCOPE_DEV
              ));
        p.add(make_item(ITEM_DELAY, rng.below(20)));
      end
      env.start_prog(0, w, p);
    end
    env.wait_idle();
    if (env.release_latency_count == 0)
      env.fail("no release waited for an acknowledgment or a load");
    $display("release latency: max %0d cycles (target 12)", env.release_latency_max);
    $display(
        "releases measured %0d, %0d timed from a load, %0d later than 12 cycles, %0d acks seen",
        env.release_latency_count, env.release_after_read, env.release_late_count, env.acks_seen);
    if (env.release_after_read == 0) env.fail("no release was timed from a load");
    if (env.release_latency_max > 12)
      env.fail($sformatf(
               "release answered %0d cycles late: %s", env.release_latency_max, env.release_worst
               ));
  endtask

  function void random_start(int unsigned bad_per_10k, int ops, int unsigned atomic_pct);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog_random p = new(
            env.seed * 100000 + s * 100 + w + env.cycle, warp_ops(ops), s * TB_WARPS + w
        );
        p.bad_per_10k = bad_per_10k;
        p.atomic_pct = atomic_pct;
        p.shared_window = longint'(TB_L1_WAYS - env.ref_model.carve[s]) * 32768;
        env.start_prog(s, w, p);
      end
    end
  endfunction

  function void setup_private_atomics();
    for (int g = 0; g < env.num_sms * TB_WARPS; g++) begin
      longint unsigned base = 40'h00_0020_0000 + 64 * g;
      for (int k = 0; k < 8; k++) begin
        env.private_words[base+8*k] = 1;
        env.ref_model.track_word(base + 8 * k);
      end
    end
  endfunction

  task random_traffic(int unsigned bad_per_10k, int ops, int unsigned atomic_pct);
    env.set_backpressure(15, 80, 75);
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
    if (atomic_pct != 0) setup_private_atomics();
    random_start(bad_per_10k, ops, atomic_pct);
    env.wait_idle();
  endtask

  task random_faults();
    foreach (env.axis[i]) begin
      env.axis[i].slverr_ppm = 400;
      env.axis[i].decerr_ppm = 300;
      env.axis[i].poison_ppm = 300;
      env.axis[i].write_err_ppm = 1000;
    end
    random_traffic(200, 80, 0);
    env.note($sformatf(
             "%0d read faults and %0d write faults injected, %0d DATA lanes",
             env.ref_model.read_faults,
             env.ref_model.write_faults,
             env.sb.data_errors_seen
             ));
    begin
      rvm_err_rec_t recs[$];
      env.drain_records(recs);
      if (recs.size() == 0) env.fail("no error records after malformed requests");
    end
  endtask

  // random loads and stores with the error queue drained throughout
  task fault_traffic(int unsigned bad_per_10k, int ops, int unsigned shared_pct = 10);
    env.set_backpressure(15, 80, 75);
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
    env.start_collector();
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog_random p = new(
            env.seed * 100000 + s * 100 + w + env.cycle, warp_ops(ops), s * TB_WARPS + w
        );
        p.bad_per_10k = bad_per_10k;
        p.shared_pct = shared_pct;
        p.shared_window = longint'(TB_L1_WAYS - env.ref_model.carve[s]) * 32768;
        env.start_prog(s, w, p);
      end
    end

    // the mix of 2% malformed requests at 120 requests per warp runs for about 215,000 cycles
    env.wait_idle(380000);
  endtask

  task ecc_single();
    require_flips(288);
    if (env.flip_double_ppm != 0) env.fail("ecc_single runs without double flips");
    fault_traffic(0, 80);
    env.stop_collector();
    env.show_records();
    env.check_slice_records();
    if (env.count_records(RVM_EV_ECC_SINGLE) == 0) env.fail("no ECC_SINGLE record");
    for (int e = RVM_EV_ECC_DOUBLE; e <= RVM_EV_POISON_WRITE; e++)
      if (env.count_records(rvm_event_e'(e)) != 0)
        env.fail($sformatf(
                 "%0d records of event %0d with single flips only",
                 env.count_records(
                     rvm_event_e'(e)
                 ),
                 e
                 ));
  endtask

  // Poison of a dirty sector: reads, write-back with WUSER, clear by a full-sector store. The
  // flips are made per read, so after the first double error the sector is poisoned only when
  // the correction's second read is flipped as well. Later loads settle which: DATA without a
  // new ECC_DOUBLE record means poisoned, exact data means clean.
  task poison_sequence();
    longint unsigned line = 40'h00_0066_0000;
    longint unsigned sector;
    logic [63:0] line_seed;
    bit [3:0] bad = '0;
    rvm_tb_op ld;
    int tries = 0;
    int k;
    longint unsigned mark;
    longint unsigned poisoned_at;
    bit settled = 0;
    bit poisoned = 0;
    bit written_user;
    int doubles;
    int fresh;
    env.log_writes = 1;
    env.set_backpressure(0, 100, 100);

    // dirty a line, then read it until a double flip meets a sector
    while (bad == 0 && tries < 40) begin
      line = line + 40'h1000;
      line_seed = 64'h5A00 * (tries + 1);
      env.run_op(0, 41, line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, line_seed));
      for (int n = 0; n < 60 && bad == 0; n++) begin
        ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        env.run_op(0, 41, ld);
        bad = data_sectors(ld);
        poisoned_at = ld.accept_cycle;
      end
      tries++;
    end
    if (bad == 0) begin
      env.fail("no double flip met a dirty sector in 2400 line reads");
      return;
    end
    k = 0;
    while (!bad[k]) k++;
    sector = line + 32 * k;
    env.note($sformatf("sector %h met a double flip while dirty", sector));
    env.settle_records();
    doubles = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0);

    // later reads settle the poison, and a settled state must hold
    for (int n = 0; n < 4 || (!settled && n < 16); n++) begin
      ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
      env.run_op(0, 41, ld);
      env.settle_records();
      fresh = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) - doubles;
      doubles += fresh;
      if (!data_sectors(ld) [k]) begin
        if (settled && poisoned)
          env.fail($sformatf("read %0d of poisoned sector %h answered without DATA", n, sector));
        if (fresh != 0)
          env.fail($sformatf("read %0d of sector %h answered data beside %0d new ECC_DOUBLE records",
                             n, sector, fresh));
        settled  = 1;
        poisoned = 0;
      end else if (fresh == 0) begin
        if (settled && !poisoned)
          env.fail($sformatf(
                   "read %0d of sector %h answered DATA without a new ECC_DOUBLE record after a clean read",
                   n, sector));
        settled  = 1;
        poisoned = 1;
      end else begin
        if (settled && poisoned)
          env.fail($sformatf("read %0d of poisoned sector %h made a new ECC_DOUBLE record", n,
                             sector));
        settled = 0;
      end
    end
    env.note($sformatf("sector %h %0s after its reads", sector,
                       !settled ? "not settled" : poisoned ? "poisoned" : "clean"));

    // every write of the sector from now on carries the state it was seen in
    evict_line(line, 1);
    env.settle_records();
    fresh = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) - doubles;
    doubles += fresh;
    begin
      int writes = 0;
      int last = last_write(sector, poisoned_at);
      written_user = last >= 0 && env.written_user[last];
      foreach (env.written_sector[i]) begin
        if (env.written_sector[i] != sector || env.written_cycle[i] < poisoned_at) continue;
        writes++;
        if (env.written_user[i] != written_user)
          env.fail($sformatf("writes of sector %h with and without WUSER", sector));
      end
      if (writes == 0) env.fail($sformatf("dirty sector %h not written back after eviction", sector));
      else if (settled && poisoned && !written_user)
        env.fail($sformatf("write of poisoned sector %h at cycle %0d without WUSER", sector,
                           env.written_cycle[last]));
      else if (settled && poisoned && fresh != 0)
        env.fail($sformatf("write-back of poisoned sector %h made a new ECC_DOUBLE record", sector));
      else if (written_user && settled && !poisoned && fresh == 0)
        env.fail($sformatf(
                 "write of clean sector %h at cycle %0d with WUSER and no ECC_DOUBLE record",
                 sector, env.written_cycle[last]));
      else if (!written_user && fresh != 0)
        env.fail($sformatf("write of sector %h without WUSER after %0d ECC_DOUBLE records of its read",
                           sector, fresh));
      if (env.mem.poisoned(sector) != written_user)
        env.fail($sformatf("memory poison of sector %h is %0d after a write with WUSER %0d",
                           sector, env.mem.poisoned(sector), written_user));
      if (!written_user)
        for (int i = 0; i < 32; i++) begin
          logic [63:0] word = line_seed + 64'(8 * k + i / 4);
          if (env.mem.read(sector + i) != word[8*(i%4)+:8]) begin
            env.fail($sformatf("memory byte %h is %02x after the write-back of clean sector %h",
                               sector + i, env.mem.read(sector + i), sector));
            break;
          end
        end
    end
    if (env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) == 0)
      env.fail($sformatf("no ECC_DOUBLE record for sector %h", sector));
    begin
      bit any = 0;
      foreach (env.seen_records[i])
      if (env.seen_records[i].event_type == RVM_EV_POISON_WRITE &&
          longint'(env.seen_records[i].addr) >> 7 == sector >> 7)
        any = 1;
      if (any != written_user)
        env.fail($sformatf("%0s POISON_WRITE record for the line of sector %h after a write with WUSER %0d",
                           any ? "a" : "no", sector, written_user));
    end

    // a reload from poisoned memory answers DATA, from clean memory a new record is needed
    ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
    env.run_op(0, 41, ld);
    env.settle_records();
    fresh = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) - doubles;
    doubles += fresh;
    if (written_user && !data_sectors(ld) [k])
      env.fail($sformatf("reload of poisoned sector %h answered without DATA", sector));
    if (!written_user && data_sectors(ld) [k] && fresh == 0)
      env.fail($sformatf("reload of clean sector %h answered DATA without a new ECC_DOUBLE record",
                         sector));

    // a full-sector store clears the poison
    env.run_op(0, 41, sector_store(sector, 64'h7700_0000));
    ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
    env.run_op(0, 41, ld);
    env.settle_records();
    fresh = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) - doubles;
    doubles += fresh;
    if (data_sectors(ld) [k] && fresh == 0)
      env.fail($sformatf("sector %h still answers DATA after a full-sector store", sector));
    for (int i = 8 * k; i < 8 * k + 8; i++)
    if (ld.result_err[i] == RVM_ERR_NONE && ld.result[i] != 64'h7700_0000 + 64'(i - 8 * k))
      env.fail($sformatf("lane %0d read %h after the full-sector store", i, ld.result[i]));
    if (data_sectors(ld) [k]) env.note("a new double flip met the sector after the store");
    else begin
      int w;
      mark = env.cycle;
      evict_line(line, 2);
      env.settle_records();
      fresh = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) - doubles;
      w = last_write(sector, mark);

      // the write-back's own read can meet a double flip, which WUSER then carries
      if (w < 0) env.fail($sformatf("sector %h not written back after its store", sector));
      else if (env.written_user[w] != (fresh != 0) || !env.written_full[w])
        env.fail($sformatf(
                 "write-back of cleared sector %h with WUSER %0d, full strobes %0d, %0d new ECC_DOUBLE records",
                 sector,
                 env.written_user[w],
                 env.written_full[w],
                 fresh
                 ));
      else if (env.mem.poisoned(sector) != env.written_user[w])
        env.fail($sformatf("memory poison of sector %h is %0d after its write-back",
                           sector, env.mem.poisoned(sector)));
    end
  endtask

  task ecc_double();
    require_flips(288);
    env.defer_data = 1;
    // a partial store to a poisoned sector makes the next DEV or SYS release report WRITE
    env.ref_model.sticky_possible = 1;
    fault_traffic(0, 60);
    poison_sequence();
    env.stop_collector();
    env.show_records();
    env.check_slice_records();
    env.check_data_lanes();
    if (env.count_records(RVM_EV_ECC_DOUBLE) == 0) env.fail("no ECC_DOUBLE record");
    env.note($sformatf("%0d DATA lanes matched to records", env.data_sectors.size()));
  endtask

  // shared words written in full first, so DATA can only come from a parity error
  task l1_parity();
    require_flips(34);
    env.set_backpressure(10, 85, 80);
    for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 8; w++) begin
        rvm_tb_prog p = new();
        for (int k = 0; k < 64; k++) begin
          rvm_tb_op st = make_req(
              RVM_OP_STORE, RVM_SPACE_SHARED, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          longint unsigned base = 128 * (w * 64 + k);
          for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, base + 4 * i, rng.next());
          p.add(st);
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    env.ref_model.strict_shared = 1;
    env.shm_parity_ok = 1;
    env.start_collector();
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog_random p = new(env.seed * 100000 + s * 100 + w, 80, s * TB_WARPS + w);
        p.shared_pct = 45;
        p.sys_size = 0;
        p.fence_pct = 4;
        p.shared_window = 65536;
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    env.stop_collector();
    env.show_records();
    env.note($sformatf("%0d shared lanes answered DATA", env.shm_data_lanes));
    if (env.shm_data_lanes == 0) env.fail("no shared-memory lane met a parity error");
    if (env.count_records(RVM_EV_SHM_PARITY) == 0) env.fail("no SHM_PARITY record");
    if (env.count_records(RVM_EV_L1_PARITY) == 0) env.fail("no L1_PARITY record");
    foreach (env.seen_records[i]) begin
      rvm_err_rec_t r = env.seen_records[i];
      if (r.event_type == RVM_EV_SHM_PARITY &&
          (r.unit != RVM_UNIT_L1 || !r.warp_valid || int'(r.index) >= env.num_sms))
        env.fail(
            $sformatf(
            "SHM_PARITY record unit %0d index %0d warp valid %0d", r.unit, r.index, r.warp_valid
            ));
      if (r.event_type == RVM_EV_L1_PARITY && (r.unit != RVM_UNIT_L1 || r.addr[6:0] != 0))
        env.fail($sformatf("L1_PARITY record unit %0d addr %h", r.unit, r.addr));
      if (r.event_type != RVM_EV_SHM_PARITY && r.event_type != RVM_EV_L1_PARITY &&
          r.event_type != RVM_EV_MALFORMED)
        env.fail($sformatf("record of event %0d with L1 flips only", r.event_type));
    end
  endtask

  // 2% malformed requests, L2 data flips from the plusargs, 1e-3 AXI error responses
  task random_faults_full();
    require_flips(288);
    foreach (env.axis[i]) begin
      env.axis[i].slverr_ppm = 500;
      env.axis[i].decerr_ppm = 500;
      env.axis[i].write_err_ppm = 1000;
    end
    env.defer_data = 1;
    if (env.flip_double_ppm != 0) env.ref_model.sticky_possible = 1;
    fault_traffic(200, 120);
    env.stop_collector();
    env.show_records();
    env.note($sformatf(
             "%0d read faults and %0d write faults injected, %0d DATA lanes",
             env.ref_model.read_faults,
             env.ref_model.write_faults,
             env.sb.data_errors_seen
             ));
    env.check_slice_records();
    env.check_data_lanes();
    if (env.flip_double_ppm == 0 && env.count_records(RVM_EV_ECC_DOUBLE) != 0)
      env.fail("ECC_DOUBLE record with single flips only");
    if (env.count_records(RVM_EV_MALFORMED) == 0) env.fail("no MALFORMED record");
  endtask

  task atomic_lock();
    longint unsigned lock_addr = 40'h00_0068_0040;
    longint unsigned far_counter = 40'h00_0069_0100;
    rvm_tb_lock_state shared = new();
    int owners = 0;
    rvm_tb_op init = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
    rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    env.set_backpressure(5, 90, 85);
    set_lane(init, 0, lock_addr, 0);
    set_lane(init, 1, lock_addr + 8, 0);
    set_lane(init, 2, far_counter, 0);
    env.run_op(0, 0, init);
    env.run_op(0, 0, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 6; w++) begin
        rvm_tb_prog_lock p = new(
            shared, env.seed * 31 + 7 * s + w, lock_addr, far_counter, 1 + s * TB_WARPS + w, 5
        );
        env.start_prog(s, w, p);
        owners++;
      end
    end
    background(20, 2, 60, -1);
    env.wait_idle();
    env.run_op(1, 9, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
    set_lane(ld, 0, lock_addr);
    set_lane(ld, 1, lock_addr + 8);
    set_lane(ld, 2, far_counter);
    env.run_op(1, 9, ld);
    env.expect_lane(ld, 0, RVM_ERR_NONE, 0, 1, "lock word at the end");
    env.expect_lane(ld, 1, RVM_ERR_NONE, 64'(owners * 5), 1, "counter beside the lock");
    env.expect_lane(ld, 2, RVM_ERR_NONE, 64'(owners * 5), 1, "counter in another line");
    if (shared.completed != owners * 5)
      env.fail($sformatf("%0d critical sections, %0d expected", shared.completed, owners * 5));
    env.note($sformatf(
             "%0d critical sections, %0d failed CAS", shared.completed, shared.failed_cas));
  endtask

  // atomics and plain stores to the sectors of more lines than one L2 set holds
  task atomic_victim();
    longint unsigned base = 40'h00_006A_0000;
    int lines = 24;
    int writers = 2 * env.num_sms;
    int adds[];
    logic [63:0] last_value[longint unsigned];
    logic [63:0] start[];
    env.set_backpressure(5, 90, 80);
    env.log_writes = 1;
    adds = new[lines];
    start = new[lines];
    foreach (adds[k]) begin
      adds[k]  = 0;
      start[k] = memory_word(set_line(base, k), 8);
    end
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 8; w++) begin
        rvm_tb_prog p = new();
        int writer = s * 8 + w;
        for (int n = 0; n < 40; n++) begin
          int k = rng.below(lines);
          rvm_tb_op o = make_req(
              RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          int lanes = 1 + rng.below(4);
          o.req.amo = RVM_AMO_ADD;
          for (int i = 0; i < lanes; i++)
          set_lane(o, 4 * i + rng.below(4), set_line(base, k), 64'd1);
          adds[k] += lanes;
          p.add(o);

          // the other words of sector 0 each have one writer
          if (rng.percent(50)) begin
            int word = 1 + rng.below(3);
            int line_k = rng.below(lines);
            if ((line_k * 3 + word) % (8 * env.num_sms) == writer) begin
              longint unsigned a = set_line(base, line_k) + 8 * word;
              logic [63:0] v = rng.next();
              rvm_tb_op st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, v);
              last_value[a] = v;
              p.add(st);
            end
          end
          if (rng.percent(20)) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            set_lane(ld, 0, set_line(base, lines + rng.below(24)) + 64);
            p.add(ld);
          end
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    env.run_op(0, 30, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
    for (int k = 0; k < lines; k++) begin
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      longint unsigned line = set_line(base, k);
      for (int word = 0; word < 4; word++) set_lane(ld, word, line + 8 * word);
      env.run_op(0, 30, ld);
      env.expect_lane(ld, 0, RVM_ERR_NONE, start[k] + 64'(adds[k]), 1, $sformatf(
                      "counter of line %h", line));
      for (int word = 1; word < 4; word++)
      if (last_value.exists(line + 8 * word))
        env.expect_lane(ld, word, RVM_ERR_NONE, last_value[line+8*word], 1, $sformatf(
                        "stored word %h beside the counter", line + 8 * word));
    end
    // the counters must have left the L2 under the pressure at least once
    begin
      int written = 0;
      foreach (env.written_sector[i])
      for (int k = 0; k < lines; k++) if (env.written_sector[i] == set_line(base, k)) written++;
      env.note($sformatf(
               "%0d stored words checked, %0d write-backs of counter sectors",
               last_value.num(),
               written
               ));
      if (written == 0)
        env.fail("no counter sector was written back, the set was not overfilled");
    end
  endtask

  // an atomic meets a fill of its line in flight for another warp
  task fill_race_atomic();
    env.set_backpressure(0, 100, 100);
    for (int d = 0; d <= 36; d += 3) begin
      longint unsigned line = 40'h00_006C_0000 + 40'h1000 * d;
      logic [63:0] old_same = memory_word(line + 8, 8);
      logic [63:0] old_dev = memory_word(line + 16, 8);
      rvm_tb_op fill = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
      rvm_tb_op amo = one_lane(RVM_OP_ATOMIC, line + 8, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'd5);
      rvm_tb_op after_same = one_lane(RVM_OP_LOAD, line + 8, 3);
      rvm_tb_op after_wg = one_lane(RVM_OP_LOAD, line + 8, 3);
      rvm_tb_op amo_dev = one_lane(
          RVM_OP_ATOMIC, line + 16, 3, RVM_SCOPE_DEV, RVM_POL_NORMAL, 64'd9
      );
      rvm_tb_op after_dev = one_lane(RVM_OP_LOAD, line + 16, 3);
      rvm_tb_prog pa = new();
      rvm_tb_prog pb = new();
      rvm_tb_prog pc = new();
      rvm_tb_prog pd = new();
      rvm_tb_prog pe = new();
      amo.req.amo = RVM_AMO_ADD;
      amo_dev.req.amo = RVM_AMO_ADD;
      pa.add(fill);
      pb.add(make_item(ITEM_DELAY, d));
      pb.add(amo);
      pb.add(after_same);
      pb.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG));
      pb.add(make_item(ITEM_SET_FLAG, 100 + d));
      pc.add(make_item(ITEM_WAIT_FLAG, 100 + d));
      pc.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG));
      pc.add(after_wg);
      env.start_prog(0, 0, pa);
      env.start_prog(0, 1, pb);
      env.start_prog(0, 2, pc);
      if (env.num_sms > 1) begin
        pd.add(make_item(ITEM_DELAY, d));
        pd.add(amo_dev);
        pd.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        pd.add(make_item(ITEM_SET_FLAG, 200 + d));
        pe.add(make_item(ITEM_WAIT_FLAG, 200 + d));
        pe.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        pe.add(after_dev);
        env.start_prog(1, 3, pd);
        env.start_prog(0, 4, pe);
      end
      env.wait_idle();
      env.expect_lane(amo, 0, RVM_ERR_NONE, old_same, 1, "atomic old value during a fill");
      env.expect_lane(after_same, 0, RVM_ERR_NONE, old_same + 5, 1, $sformatf(
                      "same-warp load after an atomic racing a fill, delay %0d", d));
      env.expect_lane(after_wg, 0, RVM_ERR_NONE, old_same + 5, 1, $sformatf(
                      "WG-acquired load after an atomic racing a fill, delay %0d", d));
      if (env.num_sms > 1) begin
        env.expect_lane(amo_dev, 0, RVM_ERR_NONE, old_dev, 1, "other-SM atomic old value");
        env.expect_lane(after_dev, 0, RVM_ERR_NONE, old_dev + 9, 1, $sformatf(
                        "DEV-acquired load after another SM's atomic, delay %0d", d));
      end
      if (fill.done && amo.accept_cycle > fill.done_cycle)
        env.note($sformatf("delay %0d: the atomic came after the fill", d));
    end
  endtask

  task perf_l2_hit();
    longint unsigned footprint = 2 * 1024 * 1024;
    longint unsigned base = 40'h00_4000_0000;
    longint unsigned lines = footprint / 128;
    longint unsigned start_bytes, start_cycle;
    real bytes_per_cycle, pct;
    env.set_backpressure(0, 100, 100);
    foreach (env.sms[i]) env.sms[i].max_outstanding = 4;

    // warm the footprint into the L2
    warm_lines(base, lines);
    env.note("footprint warm");

    // measured window
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog p = new();
        for (int k = 0; k < 600; k++) begin
          longint unsigned l = rng.below(int'(lines));
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
          );
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * l + 4 * i);
          ld.no_data_check = (k % 16 != 0);
          p.add(ld);
        end
        env.start_prog(s, w, p);
      end
    end
    env.wait_cycles(500);
    start_bytes = env.beat_bytes;
    start_cycle = env.cycle;
    env.wait_cycles(20000);
    bytes_per_cycle = real'(env.beat_bytes - start_bytes) / real'(env.cycle - start_cycle);
    pct = 100.0 * bytes_per_cycle / 512.0;
    $display("L2-hit throughput: %0.1f B/cycle = %0.1f%% of 512 (target 85%%)", bytes_per_cycle,
             pct);
    if (pct < 85.0) env.fail($sformatf("L2-hit throughput missed, %0.1f%% against 85%%", pct));
    env.end_progs();
    env.wait_idle();
  endtask

  task perf_stream();
    real pct;
    env.set_backpressure(0, 100, 100);
    foreach (env.sms[i]) env.sms[i].max_outstanding = 4;
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog p = new();
        longint unsigned base = 40'h01_0000_0000 + 40'h100_0000 * s + 40'h8_0000 * w;
        for (int k = 0; k < 200; k++) begin
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_STREAM
          );
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * k + 4 * i);
          ld.no_data_check = (k % 16 != 0);
          p.add(ld);
        end
        env.start_prog(s, w, p);
      end
    end
    fork
      watch_load_waits();
    join_none
    env.wait_cycles(2000);
    start_read_window();
    env.wait_cycles(6000);
    pct = read_bandwidth();
    $display("streaming reads: %0.1f%% of AXI read bandwidth (target 90%%)", pct);
    if (pct < 90.0) env.fail($sformatf("streaming reads missed, %0.1f%% against 90%%", pct));
    env.end_progs();
    env.wait_idle();
    watching_waits = 0;
    check_load_waits();
  endtask

  // Every SM presents a STREAM line load in every cycle in which its port takes one, each load
  // the next line of one sequence from +rvm_stream_base, for 24,000 cycles or +rvm_stream_cycles.
  // The memory port's read admission is then the bottleneck, and every load must still be
  // answered within the bound.
  task stream_wait();
    rvm_tb_prog_stream stream;
    longint unsigned base = 40'h07_C000_0000;
    longint unsigned stop_cycle;
    int cycles = 24000;
    real pct;
    void'($value$plusargs("rvm_stream_base=%h", base));
    void'($value$plusargs("rvm_stream_cycles=%d", cycles));
    stream = new(base);
    if (cycles <= 2000) begin
      env.fail("+rvm_stream_cycles must exceed the 2000 cycles before the window");
      return;
    end
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[p]) begin
      env.axis[p].latency = AXI_LATENCY;
      env.axis[p].latency_random = AXI_LATENCY_RANDOM;
      env.axis[p].interleave = 0;
      env.axis[p].b_latency_min = 2;
      env.axis[p].b_latency_max = 10;
    end
    env.log_reads = 1;
    foreach (env.sms[s]) begin
      env.sms[s].max_outstanding = 16;
      for (int w = 0; w < 12; w++) env.start_prog(s, w, stream);
    end
    fork
      watch_load_waits();
    join_none
    env.wait_cycles(2000);
    start_read_window();
    env.wait_cycles(cycles - 2000);
    stream.stopped = 1;
    pct = read_bandwidth();
    stop_cycle = env.cycle;
    env.wait_idle();
    watching_waits = 0;
    $display("streaming reads: %0.1f%% of AXI read bandwidth from cycle %0d to %0d, %0d lines",
             pct, window_cycle, stop_cycle, stream.lines);
    foreach (env.axis[p]) begin
      int sectors = env.axis[p].outstanding_sectors_max;
      env.note($sformatf("axi%0d: at most %0d read sectors outstanding", p, sectors));
    end
    check_load_waits();
  endtask
endclass
