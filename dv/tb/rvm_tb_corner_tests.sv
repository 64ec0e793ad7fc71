class rvm_tb_corner_tests extends rvm_tb_suite;

  function new(rvm_tb_env env);
    super.new(env, env.seed * 11 + 5);
  endfunction

  task run_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "release_burst": release_burst();
      "l1_parity_order": l1_parity_order();
      "l1_waiters": l1_waiters();
      "l2_waiters": l2_waiters();
      "l2_waiters_all_sms": l2_waiters_all_sms();
      "port_sector_limit": port_sector_limit();
      "err_storm": err_storm(0);
      "err_storm_ecc": err_storm(1);
      "sys_acquire_stale": sys_acquire_stale();
      "wbuf_poison_forward": wbuf_poison_forward();
      default: found = 1'b0;
    endcase
  endtask

  function void hold_axi(bit reads, bit writes);
    foreach (env.axis[i]) begin
      env.axis[i].ar_ready_pct = reads ? 0 : 100;
      env.axis[i].aw_ready_pct = writes ? 0 : 100;
    end
  endfunction

  function int fences_open(int sm, int first_warp, int warps);
    int n = 0;
    for (int w = first_warp; w < first_warp + warps; w++) n += env.sms[sm].warps[w].fence_open;
    return n;
  endfunction

  // warps with nothing outstanding that wait for a flag or have finished
  function int parked(int sm, int warps);
    int n = 0;
    for (int w = 0; w < warps; w++) begin
      rvm_tb_warp warp = env.sms[sm].warps[w];
      if (warp.outstanding != 0 || warp.prog == null) continue;
      if (warp.prog.items.size() == 0 || warp.prog.items[0].kind == ITEM_WAIT_FLAG) n++;
    end
    return n;
  endfunction

  task wait_fences(int sm, int first_warp, int warps, int want, int limit);
    longint unsigned start = env.cycle;
    while (fences_open(
        sm, first_warp, warps
    ) != want && env.cycle - start < limit)
      env.wait_cycles(1);
  endtask

  task report_release_latency();
    $display("release latency: max %0d cycles (target 12)", env.release_latency_max);
    $display("releases measured %0d, %0d timed from a load, %0d later than 12 cycles",
             env.release_latency_count, env.release_after_read, env.release_late_count);
    $display("most fence completions in one transfer: %0d", env.sb.fence_done_max);
    if (env.release_latency_count == 0)
      env.fail("no release waited for an acknowledgment or a load");
    if (env.release_latency_max > 12)
      env.fail($sformatf(
               "release answered %0d cycles late: %s", env.release_latency_max, env.release_worst));
  endtask

  // every warp of sm0 releases in the same window while load data streams on its port
  task release_burst();
    int warps = env.num_warps;
    int rounds = 4;
    longint unsigned load_base = 40'h00_0070_0000;
    longint unsigned store_base = 40'h00_00A0_0000;
    env.set_backpressure(0, 100, 100);
    for (int w = 0; w < warps; w++) begin
      rvm_tb_prog p = new();
      longint unsigned own_line = store_base + 40'h1000 * w;
      p.add(line_op(RVM_OP_STORE, own_line, RVM_SCOPE_WG, 64'h100 * w));
      p.add(make_item(ITEM_DRAIN, 0));
      p.add(make_item(ITEM_WAIT_FLAG, 700));
      for (int r = 0; r < rounds; r++) begin
        // six warps on each sector of two lines, below the eight waiters of an L1 sector
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
        longint unsigned sector = load_base + 40'h1000 * r + 128 * (w / 24) + 32 * (w % 4);
        for (int i = 0; i < 8; i++) set_lane(ld, i, sector + 4 * i);
        p.add(ld);
        p.add(line_op(RVM_OP_STORE, own_line, RVM_SCOPE_WG, rng.next()));
        p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        p.add(make_item(ITEM_WAIT_FLAG, 701 + r));
      end
      env.start_prog(0, w, p);
    end
    while (parked(0, warps) != warps) env.wait_cycles(1);
    env.set_flag(700);

    // reads held until every fence of the round is open, so all loads and releases end together
    for (int r = 0; r < rounds; r++) begin
      int open;
      hold_axi(1, 0);
      wait_fences(0, 0, warps, warps, 3000);
      open = fences_open(0, 0, warps);
      env.note($sformatf("round %0d: %0d of %0d fences open when reads are let go", r, open, warps
               ));
      if (open < warps / 2) env.fail($sformatf("round %0d: only %0d fences open", r, open));
      hold_axi(0, 0);
      while (parked(0, warps) != warps) env.wait_cycles(1);
      env.set_flag(701 + r);
    end
    env.wait_idle();
    release_behind_stall();
    report_release_latency();
  endtask

  // a release of one warp while another warp's line request cannot leave the L1
  task release_behind_stall();
    longint unsigned cold = 40'h00_0100_0000;
    longint unsigned warm = 40'h00_0110_0000;
    int fillers = 32;
    int stalled = 40;
    int releasing = 41;
    rvm_tb_op blocked;
    rvm_tb_op st;
    rvm_tb_op fence;
    rvm_tb_prog p;
    int measured = env.release_latency_count;
    env.run_op(0, releasing, one_lane(RVM_OP_LOAD, warm, 3, RVM_SCOPE_WG));

    // misses of other warps fill the L1 MSHRs while reads are held
    hold_axi(1, 0);
    for (int w = 0; w < fillers; w++) begin
      rvm_tb_prog f = new();
      f.add(one_lane(RVM_OP_LOAD, cold + 40'h1000 * w, 2, RVM_SCOPE_WG));
      env.start_prog(0, w, f);
    end
    env.wait_cycles(300);
    blocked = one_lane(RVM_OP_LOAD, cold + 40'h1000 * fillers, 2, RVM_SCOPE_WG);
    p = new();
    p.add(blocked);
    env.start_prog(0, stalled, p);
    env.wait_cycles(50);

    st = one_lane(RVM_OP_STORE, warm, 3, RVM_SCOPE_DEV, RVM_POL_NORMAL, rng.next());
    fence = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV);
    p = new();
    p.add(st);
    p.add(fence);
    env.start_prog(0, releasing, p);
    env.wait_cycles(600);
    env.note($sformatf(
             "behind the stall: store %s, fence %s, blocked load %s",
             st.done ? "answered" : "waiting",
             fence.done ? "answered" : "waiting",
             blocked.done ? "answered" : "waiting"
             ));
    hold_axi(0, 0);
    env.wait_idle();
    if (!fence.done) env.fail("the release behind the stalled request was not answered");
    if (env.release_latency_count == measured)
      env.note("the release behind the stalled request had nothing left to wait for");
  endtask

  // a global load that meets a parity error in the L1, then a store of the same warp to its bytes
  task l1_parity_order();
    parity_rounds(40'h00_0140_0000, 64'h1000, 0, 16, 24, 1, "the next store");
    parity_mshrs_busy();
  endtask

  // hits that meet parity errors while every L1 MSHR waits for memory
  task parity_mshrs_busy();
    longint unsigned line = 40'h00_0160_0000;
    env.run_op(0, 40, line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG));
    hold_axi(1, 0);
    for (int w = 0; w < 31; w++) begin
      rvm_tb_prog p = new();
      p.add(one_lane(RVM_OP_LOAD, 40'h00_0170_0000 + 40'h1000 * w, 2, RVM_SCOPE_DEV));
      env.start_prog(0, w, p);
    end
    env.wait_cycles(200);
    begin
      rvm_tb_prog p = new();
      for (int k = 0; k < 20; k++) p.add(line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG));
      p.add(one_lane(RVM_OP_LOAD, 40'h00_0170_0000 + 40'h1000 * 31, 2, RVM_SCOPE_DEV));
      env.start_prog(0, 40, p);
    end
    env.wait_cycles(400);
    hold_axi(0, 0);
    env.wait_idle();
  endtask

  // eight loads on every sector of one missing L1 line and a ninth on one of them
  task l1_waiters();
    longint unsigned line = 40'h00_0120_0000;
    rvm_tb_op loads[$];
    env.set_backpressure(0, 100, 100);
    hold_axi(1, 0);
    for (int k = 0; k < 4 * 8 + 1; k++) begin
      int sector = (k == 4 * 8) ? 0 : k / 8;
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_prog p = new();
      for (int i = 0; i < 8; i++) set_lane(ld, i, line + 32 * sector + 4 * i);
      p.add(ld);
      env.start_prog(0, k, p);
      loads.push_back(ld);
    end
    env.wait_cycles(400);
    foreach (loads[k])
      if (loads[k].done)
        env.fail($sformatf("%s answered while reads were held", loads[k].describe()));
    hold_axi(0, 0);
    env.wait_idle();
    if (env.axis[0].reads_accepted == 0) env.fail("no read reached memory");
  endtask

  // sixteen and more requests of both SMs meeting one L2 miss
  task l2_waiters();
    longint unsigned line = 40'h00_0124_0000;
    rvm_tb_op first;
    env.set_backpressure(0, 100, 100);
    hold_axi(1, 0);
    first = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
    begin
      rvm_tb_prog p = new();
      p.add(first);
      env.start_prog(0, 0, p);
    end
    env.wait_cycles(60);
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 1; w <= 12; w++) begin
        rvm_tb_prog p = new();
        int lane = (s * 12 + w) % RVM_LANES;
        p.add(one_lane(
              RVM_OP_STORE,
              line + 4 * lane,
              2,
              RVM_SCOPE_WG,
              RVM_POL_NORMAL,
              64'(32'hC0DE_0000 + s * 256 + w)
              ));
        env.start_prog(s, w, p);
      end
      begin
        rvm_tb_prog p = new();
        p.add(line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV));
        env.start_prog(s, 20, p);
      end

      // loads that bypass the L1, each a request of its own at the slice
      for (int w = 21; w < 33; w++) begin
        rvm_tb_prog p = new();
        p.add(one_lane(
              RVM_OP_LOAD,
              line + 4 * (w % RVM_LANES),
              2,
              (w % 2 != 0) ? RVM_SCOPE_DEV : RVM_SCOPE_WG,
              (w % 2 != 0) ? RVM_POL_NORMAL : RVM_POL_UNCACHED
              ));
        env.start_prog(s, w, p);
      end
    end
    env.wait_cycles(600);
    if (first.done) env.fail("the first load was answered while reads were held");
    hold_axi(0, 0);
    env.wait_idle();
  endtask

  // every SM reads one line of a cold slice while its read is held, loads only
  task l2_waiters_all_sms();
    int slice = env.num_slices - 1;
    int per_sm = (24 + env.num_sms - 1) / env.num_sms;
    longint unsigned line = line_in_slice(40'h00_0128_0000, slice, 0);
    rvm_tb_op first;
    rvm_tb_op loads[$];
    env.set_backpressure(0, 100, 100);
    hold_axi(1, 0);
    first = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
    env.start_prog(0, 0, one_item(first));
    loads.push_back(first);
    env.wait_cycles(60);

    // one L1 miss per SM, and DEV loads that each reach the slice on their own
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_op ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
      env.start_prog(s, 1, one_item(ld));
      loads.push_back(ld);
      for (int k = 0; k < per_sm; k++) begin
        rvm_tb_op dev = one_lane(RVM_OP_LOAD, line + 8 * ((s * per_sm + k) % 16), 3, RVM_SCOPE_DEV);
        env.start_prog(s, 2 + k, one_item(dev));
        loads.push_back(dev);
      end
    end
    env.wait_cycles(400);
    foreach (loads[k])
      if (loads[k].done)
        env.fail($sformatf("%s answered while reads were held", loads[k].describe()));
    hold_axi(0, 0);
    env.wait_idle();

    // nothing writes the line, so every lane returns the memory image
    foreach (loads[k]) begin
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned addr;
        int n;
        if (!loads[k].req.lane_mask[i]) continue;
        addr = longint'(loads[k].req.lane[i].addr);
        n = size_bytes(loads[k].req.size);
        env.expect_lane(loads[k], i, RVM_ERR_NONE, memory_word(addr, n), 1, $sformatf(
                        "load %0d of line %h", k, line));
      end
    end
    if (env.axis[slice/2].reads_accepted == 0) env.fail("no read reached the slice's port");
  endtask

  // enough full-line misses of both SMs to exceed the read sectors one port may have in flight
  task port_sector_limit();
    int peak = 0;
    env.set_backpressure(0, 100, 100);
    foreach (env.axis[i]) begin
      env.axis[i].latency = 1500;
      env.axis[i].latency_random = 0;
    end
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < 32; w++) begin
        rvm_tb_prog p = new();
        p.add(line_op(RVM_OP_LOAD, 40'h00_0180_0000 + 40'h1000 * (s * 32 + w), RVM_SCOPE_WG));
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    foreach (env.axis[i]) begin
      if (env.axis[i].outstanding_sectors_max > peak) peak = env.axis[i].outstanding_sectors_max;
      env.axis[i].latency = AXI_LATENCY;
      env.axis[i].latency_random = AXI_LATENCY_RANDOM;
    end
    env.note($sformatf("most read sectors in flight on one port: %0d of %0d", peak, env.rd_sectors
             ));
    if (peak < int'(env.rd_sectors))
      env.fail($sformatf("no port reached %0d read sectors in flight", env.rd_sectors));
  endtask

  // records from every SM and the port at once, with the queue left full
  task err_storm(bit with_ecc);
    int unsigned expected;
    int unsigned malformed = 0;
    int unsigned axi_records = 0;
    int unsigned read = 0;
    int unsigned other = 0;
    int unsigned ecc = 0;
    rvm_err_rec_t recs[$];
    logic [31:0] dropped;
    if (with_ecc) require_flips(288);
    foreach (env.axis[i]) begin
      env.axis[i].slverr_ppm = 3000;
      env.axis[i].decerr_ppm = 2000;
      env.axis[i].poison_ppm = 2000;
    end
    env.defer_data = 1;
    env.set_backpressure(5, 90, 90);
    for (int s = 0; s < env.num_sms; s++) env.ref_model.records[s].delete();
    for (int s = 0; s < env.num_sms; s++) begin
      for (int w = 0; w < env.num_warps; w++) begin
        rvm_tb_prog_random p = new(env.seed * 100000 + s * 100 + w, 40, s * TB_WARPS + w);
        p.bad_per_10k = 600;

        // unwritten shared words may raise SHM_PARITY, which the test cannot count
        p.shared_pct = 0;
        p.shared_window = longint'(TB_L1_WAYS - env.ref_model.carve[s]) * 32768;
        env.start_prog(s, w, p);
      end
    end
    env.wait_idle();
    env.wait_cycles(500);

    // every record made so far is in the queue or counted as dropped
    csr_drain_all(recs);
    env.csr_read(CSR_ERR_OVERFLOW, dropped);
    foreach (env.ref_model.records[s]) malformed += env.ref_model.records[s].size();
    foreach (env.axis[i]) axi_records += env.axis[i].read_error_beats + env.axis[i].poison_beats;
    foreach (recs[i]) begin
      env.seen_records.push_back(recs[i]);
      case (recs[i].event_type)
        RVM_EV_MALFORMED, RVM_EV_AXI_READ, RVM_EV_POISON_READ: read++;
        RVM_EV_ECC_SINGLE, RVM_EV_ECC_DOUBLE: ecc++;
        default: other++;
      endcase
    end
    expected = malformed + axi_records;
    malformed_in_order(recs);
    env.note($sformatf(
             "caused %0d MALFORMED and %0d AXI_READ or POISON_READ records, read %0d of them, %0d ECC and %0d other, %0d dropped",
             malformed,
             axi_records,
             read,
             ecc,
             other,
             dropped[15:0]
             ));
    if (expected < 2 * 16)
      env.fail($sformatf("only %0d records caused, the queue never filled", expected));
    if (dropped[15:0] == 0) env.fail("no record dropped, the storm did not overflow the queue");
    if (other != 0) env.fail($sformatf("%0d records of events the test did not cause", other));
    if (!with_ecc && ecc != 0) env.fail($sformatf("%0d ECC records without flips", ecc));
    if (!with_ecc && read + dropped[15:0] != expected)
      env.fail($sformatf(
               "%0d records read and %0d dropped, %0d caused", read, dropped[15:0], expected));

    // the flips are made inside the RAM models, so ECC records are counted only as the surplus
    if (with_ecc) begin
      int surplus = int'(read + ecc + dropped[15:0]) - int'(expected);
      env.note($sformatf(
               "%0d records beyond those caused, %0d of them ECC records read", surplus, ecc));
      if (read > expected || surplus < int'(ecc))
        env.fail(
            $sformatf(
            "%0d records read, %0d ECC, %0d dropped, %0d caused", read, ecc, dropped[15:0], expected
            ));
      if (surplus <= 0) env.fail("no ECC record made");
    end
    env.check_slice_records();
    env.csr_write(CSR_ERR_OVERFLOW, 0);
  endtask

  // the MALFORMED records read are the caused ones of their SM, in order, with gaps for drops
  function void malformed_in_order(rvm_err_rec_t recs[$]);
    int next[] = new[env.num_sms];
    foreach (recs[i]) begin
      rvm_err_rec_t r = recs[i];
      int s = int'(r.index);
      bit found = 0;
      if (r.event_type != RVM_EV_MALFORMED) continue;
      if (r.unit != RVM_UNIT_L1 || s >= env.num_sms) begin
        env.fail($sformatf("MALFORMED record of unit %0d index %0d", r.unit, r.index));
        continue;
      end
      while (!found && next[s] < env.ref_model.records[s].size()) begin
        rvm_err_rec_t want = env.ref_model.records[s][next[s]];
        next[s]++;
        found = want.warp == r.warp && want.warp_valid == r.warp_valid && want.addr == r.addr &&
            want.syndrome == r.syndrome;
      end
      if (!found)
        env.fail($sformatf(
                 "sm%0d MALFORMED record warp %0d addr %h code %0d out of order or not caused",
                 s,
                 r.warp,
                 r.addr,
                 r.syndrome
                 ));
    end
  endfunction

  task csr_drain_all(output rvm_err_rec_t recs[$]);
    rvm_err_rec_t rec;
    bit valid;
    recs.delete();
    forever begin
      env.read_record(rec, valid);
      if (!valid) break;
      recs.push_back(rec);
      if (recs.size() > 256) begin
        env.fail("error queue never empties");
        break;
      end
    end
  endtask

  // a system acquire while another warp of the SM refills the L1 from a stale system-shared L2 line
  task sys_acquire_stale();
    int other = env.num_sms - 1;
    env.set_backpressure(0, 100, 100);
    for (int round = 0; round < 6; round++) begin
      longint unsigned a = 40'h00_01C0_0000 + 40'h1000 * round;
      rvm_tb_op warm = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
      rvm_tb_op acq = make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_SYS);
      rvm_tb_op after = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_WG);
      rvm_tb_prog spin = new();
      rvm_tb_prog p = new();
      logic [63:0] host_value = 64'h0;
      warm.req.sys_shared  = 1;
      after.req.sys_shared = 1;
      env.run_op(other, 3, warm);

      // the L1 copy goes, the stale L2 copy stays
      env.run_op(0, 4, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      for (int b = 0; b < 8; b++) begin
        logic [7:0] v = 8'h30 + 8'(16 * round + b);
        env.mem.write(a + b, v);
        env.ref_model.host_write(a + b, v, env.cycle);
        host_value[8*b+:8] = v;
      end

      for (int k = 0; k < 40; k++) begin
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_WG);
        ld.req.sys_shared = 1;
        spin.add(ld);
        spin.add(make_item(ITEM_DRAIN, 0));
      end
      p.add(make_item(ITEM_DELAY, 3 * round));
      p.add(acq);
      env.start_prog(0, 2, spin);
      env.start_prog(0, 1, p);
      env.wait_idle();
      env.run_op(0, 1, after);
      env.expect_lane(after, 0, RVM_ERR_NONE, host_value, 1,
                      "WG load after a SYS acquire raced by another warp's refill");
    end
  endtask

  // A load of a line whose poisoned dirty sector waits in the write-back buffer. Flips are made
  // per read, so a double flip poisons a sector only when its correction's second read is
  // flipped as well. The line is read until a load answers DATA without a new ECC_DOUBLE record,
  // which shows the poison, and a load that answers data shows a clean sector.
  task wbuf_poison_forward();
    longint unsigned line = 40'h00_0200_0000;
    longint unsigned sector;
    longint unsigned mark;
    bit settled[4];
    bit poisoned[4];
    int doubles[4];
    int k = -1;
    int loads = 0;
    int rounds = 0;
    int forwarded = 0;
    rvm_tb_op ld;
    require_flips(288);
    env.defer_data = 1;
    env.ref_model.sticky_possible = 1;
    env.log_writes = 1;
    env.set_backpressure(0, 100, 100);
    env.start_collector();

    // dirty a line and read it until a sector is seen poisoned
    while (k < 0 && rounds < 60) begin
      line = line + 40'h1000;
      env.run_op(0, 41, line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, 64'h3300 * (rounds + 1)));
      foreach (settled[s]) begin
        settled[s]  = 0;
        poisoned[s] = 0;
        doubles[s]  = 0;
      end
      for (int n = 0; n < 200 && k < 0; n++) begin
        bit [3:0] bad;
        ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        env.run_op(0, 41, ld);
        loads++;
        bad = data_sectors(ld);
        if (bad != 0) env.settle_records();
        for (int s = 0; s < 4; s++) begin
          longint unsigned a = line + 32 * s;
          int fresh = env.count_records(RVM_EV_ECC_DOUBLE, a, 0) - doubles[s];
          doubles[s] += fresh;
          if (!bad[s]) begin
            if (settled[s] && poisoned[s])
              env.fail($sformatf("load of poisoned sector %h answered without DATA", a));
            if (fresh != 0)
              env.fail($sformatf("load of sector %h answered data beside %0d new ECC_DOUBLE records",
                                 a, fresh));
            settled[s]  = 1;
            poisoned[s] = 0;
          end else if (fresh == 0) begin
            if (settled[s] && !poisoned[s])
              env.fail($sformatf(
                       "load of sector %h answered DATA without a new ECC_DOUBLE record after a clean load",
                       a));
            settled[s]  = 1;
            poisoned[s] = 1;
            if (k < 0) k = s;
          end else begin
            if (settled[s] && poisoned[s])
              env.fail($sformatf("load of poisoned sector %h made a new ECC_DOUBLE record", a));
            settled[s] = 0;
          end
        end
      end
      rounds++;
    end
    if (k < 0) begin
      env.fail($sformatf("no dirty sector seen poisoned in %0d line loads", loads));
      env.stop_collector();
      return;
    end
    sector = line + 32 * k;
    env.note($sformatf("sector %h seen poisoned after %0d line loads", sector, loads));

    // writes held, so the victim stays in the write-back buffer while it is read again
    hold_axi(0, 1);
    begin
      rvm_tb_prog p = new();
      for (int j = 1; j <= 40; j++) p.add(one_lane(RVM_OP_LOAD, set_line(line, j), 2));
      env.start_prog(0, 40, p);
      env.wait_idle();
    end
    mark = env.cycle;
    for (int n = 0; n < 3; n++) begin
      ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
      env.run_op(0, 41, ld);
      if (!data_sectors(ld) [k])
        env.fail($sformatf(
                 "read %0d of poisoned sector %h from the write-back buffer without DATA",
                 n,
                 sector
                 ));
      else if (n == 0 && last_write(sector, 0) < 0) forwarded++;
    end
    hold_axi(0, 0);
    env.wait_idle();
    env.settle_records();

    // the buffered victim leaves with the state each sector was seen in
    for (int s = 0; s < 4; s++) begin
      longint unsigned a = line + 32 * s;
      int fresh = env.count_records(RVM_EV_ECC_DOUBLE, a, 0) - doubles[s];
      int i = last_write(a, mark);
      bit user;
      if (i < 0) begin
        env.fail($sformatf("dirty sector %h not written back after the reads", a));
        if (s == k) forwarded = 0;
        continue;
      end
      user = env.written_user[i];
      if (settled[s] && poisoned[s] && fresh != 0)
        env.fail($sformatf("poisoned sector %h made %0d new ECC_DOUBLE records", a, fresh));
      if (settled[s] && poisoned[s] && !user)
        env.fail($sformatf("write of poisoned sector %h at cycle %0d without WUSER", a,
                           env.written_cycle[i]));
      else if (settled[s] && !poisoned[s] && user && fresh == 0)
        env.fail($sformatf("write of clean sector %h at cycle %0d with WUSER and no ECC_DOUBLE record",
                           a, env.written_cycle[i]));
      else if (!user && fresh != 0)
        env.fail($sformatf("write of sector %h without WUSER after %0d new ECC_DOUBLE records", a,
                           fresh));
      if (env.mem.poisoned(a) != user)
        env.fail($sformatf("memory poison of sector %h is %0d after a write with WUSER %0d", a,
                           env.mem.poisoned(a), user));
    end
    begin
      bit user = 0;
      bit any = 0;
      foreach (env.written_sector[i])
      if (env.written_sector[i] >> 7 == line >> 7 && env.written_cycle[i] > mark &&
          env.written_user[i])
        user = 1;
      foreach (env.seen_records[i])
      if (env.seen_records[i].event_type == RVM_EV_POISON_WRITE &&
          longint'(env.seen_records[i].addr) >> 7 == line >> 7)
        any = 1;
      if (any != user)
        env.fail($sformatf("%0s POISON_WRITE record for line %h after writes with WUSER %0d",
                           any ? "a" : "no", line, user));
    end
    if (forwarded == 0)
      env.fail($sformatf("no read of poisoned sector %h was answered from the write-back buffer",
                         sector));

    env.stop_collector();
    env.show_records();
    env.check_data_lanes();
  endtask
endclass
