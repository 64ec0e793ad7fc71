  // uncorrectable tag error on the pass of a sector lock held back by atomic bubbles
  rvm_line_t   drop_line;
  rvm_line_t   drop_atomic_line;
  bit          drop_armed;
  bit          drop_watch;
  int unsigned drop_flips;
  int unsigned drop_forwarded;
  int unsigned drop_held;
  int unsigned drop_voided;
  int unsigned drop_rebuilds;
  int unsigned drop_rebuild_locks;
  int unsigned drop_memory_sectors;

  function automatic int unsigned locks_of_line(input rvm_line_t line);
    int unsigned count;
    count = 0;
    for (int i = 0; i < 8; i++) begin
      count += int'(dut.u_lock.state[i] != rvm_l2_pkg::LOCK_FREE && dut.u_lock.line[i] == line);
    end
    return count;
  endfunction

  // The flip goes into the stored row before the first lock pass of the line reads it, and only
  // when that read takes no forwarded or repaired entries. The voided pass writes the corrected row
  // back before any unforwarded read of the set follows, so no other pass sees the error.
  always @(negedge clk) begin
    if (rst_n && drop_armed && dut.u_issue.lock_valid && dut.u_issue.lock_line == drop_line
        && dut.u_issue.amo_bubble) begin
      drop_held++;
    end
    if (rst_n && drop_armed && dut.u_issue.a_lock && dut.u_issue.lock_line == drop_line) begin
      int unsigned set;
      int          way;
      drop_armed = 1'b0;
      set = int'(dut.u_issue.tag_read_set);
      way = way_of(drop_line);
      if ((dut.u_tag.write_valid && int'(dut.u_tag.write_set) == set)
          || (dut.u_tag.forward_valid && int'(dut.u_tag.forward_set) == set)
          || (dut.u_tag.repair_valid && int'(dut.u_tag.repair_set) == set) || way < 0) begin
        drop_forwarded++;
      end else begin
        flip_tag(drop_line, way, 20);
        flip_tag(drop_line, way, 30);
        expect_record(RVM_EV_TAG_DOUBLE, rvm_addr_t'(set * CFG.l2_ways + way), 1'b1);
        drop_flips++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && drop_watch && dut.u_decide.t_valid && dut.u_decide.t_kind == rvm_l2_pkg::PASS_LOCK
        && dut.u_decide.t_line == drop_line) begin
      if (dut.u_decide.tag_error) drop_voided++;
      if (dut.u_decide.lock_rebuild) begin
        drop_rebuilds++;
        drop_rebuild_locks = locks_of_line(drop_line);
      end
    end
    if (rst_n && drop_watch && rd_req_valid && rd_req_ready && rd_req.line == drop_line) begin
      drop_memory_sectors += int'(rd_req.beats) + 1;
    end
  end

  // Partial stores to one or two sectors of a resident clean line are sent between atomics to a
  // word of another set. The atomics ahead of the stores place bubbles on the cycles in which the
  // locks are offered, and the atomics behind them follow in the bubbles, so the first lock pass
  // reads its set with no pass of the set in the two update stages before it. Its read finds a
  // double-bit error in the line's way, and the line must come back with exactly the stored
  // sectors, valid and dirty, over memory's copy of the others.
  task automatic lock_drop_round(input int unsigned round, input int unsigned locks);
    localparam int unsigned Set = 100;
    rvm_line_t        line;
    logic       [1:0] sectors   [2];
    rvm_sector_mask_t stored;
    int unsigned      flips;
    int unsigned      forwarded;
    int unsigned      held;
    int unsigned      voided;
    int unsigned      rebuilds;
    int unsigned      memory_sectors;

    line             = line_in_set(Set, 600 + round);
    drop_atomic_line = line_in_set(Set + 1, 600);
    sectors[0]       = 2'($urandom_range(0, 3));
    sectors[1]       = sectors[0] + 2'($urandom_range(1, 3));
    stored           = '0;
    for (int n = 0; n < locks; n++) stored[sectors[n]] = 1'b1;

    // resident and clean line, resident atomic word
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    issue_atomic(drop_atomic_line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
    drain();
    repeat (20) @(posedge clk);

    flips              = drop_flips;
    forwarded          = drop_forwarded;
    held               = drop_held;
    voided             = drop_voided;
    rebuilds           = drop_rebuilds;
    drop_rebuild_locks = 0;
    drop_memory_sectors = 0;
    drop_line          = line;
    drop_watch         = 1'b1;
    drop_armed         = 1'b1;

    for (int n = 0; n < 2 + round % 2; n++) begin
      issue_atomic(drop_atomic_line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
    end
    for (int n = 0; n < locks; n++) begin
      issue_write(line, sectors[n], partial_mask(), random_data(), RVM_POL_NORMAL);
    end
    for (int n = 0; n < 24; n++) begin
      issue_atomic(drop_atomic_line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
    end
    drain();
    check_records();
    drop_armed = 1'b0;

    // held lock pass, flipped read and one rebuild beside the other lock
    checks++;
    if (drop_held == held || drop_flips != flips + 1 || drop_voided != voided + 1
        || drop_rebuilds != rebuilds + 1 || drop_rebuild_locks != locks) begin
      $display("error: lock drop round %0d: held %0d, flipped %0d, forwarded %0d, voided %0d, %0d rebuilds with %0d of %0d locks on the line",
               round, drop_held - held, drop_flips - flips, drop_forwarded - forwarded,
               drop_voided - voided, drop_rebuilds - rebuilds, drop_rebuild_locks, locks);
      errors++;
    end

    // stored sectors held, the others read from memory
    memory_sectors = drop_memory_sectors;
    issue_read(line, stored, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    check_records();
    checks++;
    if (memory_sectors != 0 || drop_memory_sectors != 4 - locks) begin
      $display("error: lock drop round %0d: %0d sectors read from memory during the stores and %0d by the loads, 0 and %0d expected",
               round, memory_sectors, drop_memory_sectors - memory_sectors, 4 - locks);
      errors++;
    end
    drop_watch = 1'b0;
  endtask

  task automatic lock_drop_phase();
    localparam int unsigned Rounds = 8;
    int unsigned reached;
    reached = drop_rebuilds;
    for (int round = 0; round < Rounds; round++) lock_drop_round(round, 2);
    for (int round = Rounds; round < 2 * Rounds; round++) lock_drop_round(round, 1);
    checks++;
    if (drop_rebuilds - reached != 2 * Rounds) begin
      $display("error: lock drop: the line was rebuilt under its locks in %0d of %0d rounds",
               drop_rebuilds - reached, 2 * Rounds);
      errors++;
    end
    $display("lock drop: %0d rounds, %0d cycles of a lock pass held by a bubble, %0d rebuilds, %0d passes forwarded",
             2 * Rounds, drop_held, drop_rebuilds - reached, drop_forwarded);
  endtask
