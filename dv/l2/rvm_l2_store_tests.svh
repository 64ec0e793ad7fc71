  // partial stores to one line, back to back
  int unsigned store_merges;
  int unsigned store_merges_taken;
  int unsigned store_merge_bypasses;
  int unsigned store_early_picks;
  int unsigned store_side_locks;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.t_valid && dut.lock_merge) begin
        store_merges++;
        if (dut.u_lock.taken && dut.u_lock.taken_index == dut.lock_merge_index) begin
          store_merges_taken++;
        end
      end
      if (dut.u_lock.merged && dut.u_lock.pass_valid
          && dut.u_lock.pass_index == dut.u_lock.merged_index) begin
        store_merge_bypasses++;
      end
      if (dut.a_lock && dut.u_lock.state[dut.lock_pick] == rvm_l2_pkg::LOCK_READING) begin
        store_early_picks++;
      end
      if (dut.t_valid && dut.lock_alloc && dut.lock_line_hit) store_side_locks++;
    end
  end

  function automatic rvm_sector_be_t partial_mask();
    rvm_sector_be_t mask;
    mask = random_mask();
    if (mask == '1) mask[$urandom_range(0, 31)] = 1'b0;
    return mask;
  endfunction

  // Stores are sent one per cycle and timed from the first send to the last acknowledgment. The
  // allowance covers the pipeline from the input to the response of the last store. A negative
  // sector sends the stores to the four sectors in turn.
  task automatic store_burst(input string what, input rvm_line_t line, input int unsigned count,
                             input int sector, input int unsigned cycles_per_store,
                             input rvm_err_e status = RVM_ERR_NONE);
    localparam int unsigned Allowance = 16;
    int unsigned start;
    int unsigned elapsed;
    start = cycle;
    for (int n = 0; n < count; n++) begin
      issue_write(line, 2'(sector < 0 ? n % 4 : sector), partial_mask(), random_data(),
                  RVM_POL_NORMAL, status);
    end
    drain();
    elapsed = cycle - start;
    $display("same line %s: %0d partial stores in %0d cycles", what, count, elapsed);
    checks++;
    if (elapsed > cycles_per_store * count + Allowance) begin
      $display("error: same line %s: %0d partial stores took %0d cycles, allowed %0d", what,
               count, elapsed, cycles_per_store * count + Allowance);
      errors++;
    end
  endtask

  task automatic store_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: same-line stores: %s never seen", what);
      errors++;
    end
  endtask

  task automatic store_rate_phase();
    localparam int unsigned Count = 64;
    rvm_line_t line;
    rvm_line_t poisoned;

    store_merges         = 0;
    store_merges_taken   = 0;
    store_merge_bypasses = 0;
    store_early_picks    = 0;
    store_side_locks     = 0;

    line = line_in_set(120, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();

    // one sector takes a merge into every lock, the four sectors take a lock each
    store_burst("one sector", line, Count, 1, 2);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    store_burst("four sectors in turn", line, Count, -1, 2);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();

    // a read between stores of its sector sees the stores ahead of it and none behind
    for (int round = 0; round < 8; round++) begin
      for (int n = 0; n < 6; n++) begin
        issue_write(line, 2'd1, partial_mask(), random_data(), RVM_POL_NORMAL);
        if (n == round % 6) issue_read(line, 4'b0010, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      end
      drain();
    end

    // a read and a full-sector store wait in the replay queue for the locks of stores to one to
    // four sectors
    for (int round = 0; round < 16; round++) begin
      for (int n = 0; n <= round % 4; n++) begin
        issue_write(line, 2'(n), partial_mask(), random_data(), RVM_POL_NORMAL);
      end
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      issue_write(line, 2'(round % 4), '1, random_data(), RVM_POL_NORMAL);
      issue_write(line, 2'(round % 4), partial_mask(), random_data(), RVM_POL_NORMAL);
      drain();
    end

    // a double error found by the first read-modify-write poisons the sector, and every store
    // merged behind it is answered with a write error
    poisoned = line_in_set(121, 1);
    issue_write(poisoned, 2'd2, '1, random_data(), RVM_POL_NORMAL);
    drain();
    flip_data(poisoned, 2, 5);
    flip_data(poisoned, 2, 6);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(poisoned, 2), 1'b0);
    store_burst("one poisoned sector", poisoned, 16, 2, 2, RVM_ERR_WRITE);
    check_records();
    issue_read(poisoned, 4'hf, RVM_POL_NORMAL, 4'b0100);
    drain();
    issue_write(poisoned, 2'd2, '1, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(poisoned, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    check_records();

    store_expect("merge into a lock", store_merges);
    store_expect("merge into a lock taken the cycle before", store_merges_taken);
    store_expect("merge met by its lock pass through the bypass", store_merge_bypasses);
    store_expect("lock picked in its result cycle", store_early_picks);
    store_expect("lock beside a lock of another sector", store_side_locks);
    $display(
        "same-line stores: %0d merges, %0d into a new lock, %0d bypassed, %0d early picks, %0d side locks",
        store_merges, store_merges_taken, store_merge_bypasses, store_early_picks,
        store_side_locks);
  endtask
