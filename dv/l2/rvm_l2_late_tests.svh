  // commands applied one cycle after the update stage, each met by the pass right behind it
  int unsigned late_replay_hits;
  int unsigned late_lock_hits;
  int unsigned late_lock_pairs;
  int unsigned late_waiter_hits;
  int unsigned late_full_hits;
  int unsigned late_drop_hits;
  int unsigned late_flag_hits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.pushed_before && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && !dut.t_replay
          && dut.t_flit.kind != RVM_REQ_SYSINV && dut.pushed_line == dut.t_flit.line) begin
        late_replay_hits++;
      end
      if (dut.u_lock.taken && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ
          && dut.u_lock.taken_line == dut.t_flit.line) begin
        late_lock_hits++;
      end
      if (dut.u_lock.taken && dut.t_valid && dut.lock_alloc) late_lock_pairs++;
      if (dut.u_mshr.u_table.late_match && dut.t_valid && dut.mshr_cmd && !dut.mshr_cmd_alloc
          && dut.mshr_cmd_waiter) begin
        late_waiter_hits++;
      end
      if (dut.u_mshr.u_table.late_match && dut.u_mshr.u_table.late_waiter && dut.t_valid && dut.mshr_match_full) begin
        late_full_hits++;
      end
      if (dut.u_amo.dropped_late && dut.amo_issue) late_drop_hits++;
      if (dut.u_sweep.set_write_late && dut.u_sweep.set_sys_late && dut.u_sweep.set_has_sys == '0
          && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.t_flit.kind == RVM_REQ_SYSINV) begin
        late_flag_hits++;
      end
    end
  end

  task automatic late_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: late commands: the pass behind never met a late %s", what);
      errors++;
    end
  endtask

  task automatic late_command_phase();
    rvm_line_t line;
    rvm_line_t present[4];

    late_replay_hits = 0;
    late_lock_hits   = 0;
    late_lock_pairs  = 0;
    late_waiter_hits = 0;
    late_full_hits   = 0;
    late_drop_hits   = 0;
    late_flag_hits   = 0;

    // waiters join a miss entry the cycle after it is allocated, past the full list, and the
    // reads that replay hold back the ones behind them
    for (int round = 0; round < 2; round++) begin
      line = line_in_set(110, 1 + round);
      for (int n = 0; n < CFG.l2_waiters + 4; n++) begin
        issue_read(line, rvm_sector_mask_t'(1) << (n % 4), RVM_POL_NORMAL);
      end
      drain();
    end

    // read-modify-writes of two lines in consecutive cycles, and a read right behind each
    foreach (present[i]) begin
      present[i] = line_in_set(111, 1 + i);
      issue_read(present[i], 4'hf, RVM_POL_NORMAL);
    end
    drain();
    for (int round = 0; round < 4; round++) begin
      issue_write(present[0], 2'(round), 32'h0000_00f0, random_data(), RVM_POL_NORMAL);
      issue_write(present[1], 2'(round), 32'h0f00_0000, random_data(), RVM_POL_NORMAL);
      issue_read(present[1], 4'hf, RVM_POL_NORMAL);
      issue_write(present[2], 2'(round), 32'h0000_0001, random_data(), RVM_POL_NORMAL);
      issue_read(present[2], 4'hf, RVM_POL_NORMAL);
      drain();
    end

    // atomics that park on missing lines, each followed at once by the next
    for (int n = 0; n < 24; n++) random_atomic(line_in_set(112 + n % 2, 1 + n / 2));
    drain();

    // a system-shared line installed just ahead of a system invalidation, sent at a range of
    // distances from the last beat of its fill until the two meet
    for (int round = 0; round < 48 && late_flag_hits == 0; round++) begin
      int unsigned fill_beats;
      line       = line_in_set(114 + round % 4, 1 + round / 4);
      fill_beats = 0;
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
      while (fill_beats < RVM_SECTORS) begin
        @(posedge clk);
        if (rd_rsp_valid) fill_beats++;
      end
      repeat (round % 12) @(posedge clk);
      send_sysinv(round % 16);
      drain();
    end

    late_expect("miss entry waiter", late_waiter_hits);
    late_expect("miss entry count at the full list", late_full_hits);
    late_expect("replay entry", late_replay_hits);
    late_expect("lock of its line", late_lock_hits);
    late_expect("lock while taking another", late_lock_pairs);
    late_expect("atomic drop", late_drop_hits);
    late_expect("system-shared flag", late_flag_hits);
    $display(
        "late commands: %0d waiters, %0d full, %0d replays, %0d locks, %0d lock pairs, %0d drops, %0d flags",
        late_waiter_hits, late_full_hits, late_replay_hits, late_lock_hits, late_lock_pairs,
        late_drop_hits, late_flag_hits);
  endtask
