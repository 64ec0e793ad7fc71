  // corrections and sector locks against stores, atomics, evictions and a full lock table
  int unsigned scrub_race_data;
  int unsigned scrub_race_update;
  int unsigned amo_met_correction;
  int unsigned correction_skipped;
  int unsigned correction_met_full;
  int unsigned atomic_met_lock;
  int unsigned scrub_met_stores;
  int unsigned merge_behind_load;

  function automatic int unsigned locks_busy();
    int unsigned busy;
    busy = 0;
    for (int i = 0; i < 8; i++) busy += int'(dut.u_lock.state[i] != rvm_l2_pkg::LOCK_FREE);
    return busy;
  endfunction

  // a pending correction is a lock of a sector that no store has taken
  function automatic bit correction_pending(input logic [6:0] set, input logic [3:0] way,
                                            input logic [1:0] sector);
    for (int i = 0; i < 8; i++) begin
      if (dut.u_lock.state[i] != rvm_l2_pkg::LOCK_FREE && !dut.u_lock.dirty[i]
          && !dut.u_lock.allocate[i] && dut.u_lock.set[i] == set && dut.u_lock.way[i] == way
          && dut.u_lock.sector[i] == sector) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.r_valid && dut.r_stage.op == rvm_l2_pkg::DOP_SCRUB && dut.u_lock.correct_valid) begin
        if (dut.array_valid && dut.array_write && dut.array_set == dut.r_stage.set
            && dut.array_way == dut.r_stage.way && dut.array_sectors[dut.error_sector]) begin
          scrub_race_data++;
        end
        if (dut.t_valid && dut.t_next_valid && dut.t_next.write && dut.t_set == dut.r_stage.set
            && dut.t_next.way == dut.r_stage.way && dut.t_next.sectors[dut.error_sector]) begin
          scrub_race_update++;
        end
        if (locks_busy() >= 7) scrub_met_stores++;
      end
      if (dut.amo_result_valid && correction_pending(
              dut.amo_result_set, dut.amo_result_way, dut.amo_result_sector
          )) begin
        amo_met_correction++;
      end
      if (dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_LOCK && dut.lock_pass_reading
          && dut.lock_done) begin
        correction_skipped++;
      end
      if (dut.u_lock.correct_valid && locks_busy() == 8) correction_met_full++;
      if (dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.t_flit.kind == RVM_REQ_WRITE
          && !dut.t_replay && dut.lock_merge_hit && dut.replay_hit) begin
        merge_behind_load++;
      end
      if (dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.t_flit.kind == RVM_REQ_ATOMIC
          && dut.lock_line_hit) begin
        atomic_met_lock++;
      end
    end
  end

  task automatic lock_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: locks: no case of %s", what);
      errors++;
    end
  endtask

  // A record that a read may or may not make, depending on whether it passed ahead of the
  // correction, is taken off the expected list once the traffic has drained.
  task automatic forget_record(input rvm_event_e event_type, input rvm_addr_t addr);
    foreach (expected_records[i]) begin
      if (expected_records[i].event_type == event_type && expected_records[i].addr == addr) begin
        expected_records.delete(i);
        return;
      end
    end
  endtask

  task automatic wait_scrub_read(input rvm_line_t line, input logic [1:0] sector);
    int unsigned start;
    int          way;
    start = cycle;
    way   = way_of(line);
    while (!(dut.a_scrub && dut.scrub_set == line[SliceBits+:$clog2(Sets)]
             && dut.scrub_way == 4'(way) && dut.scrub_sector == sector)) begin
      if (cycle - start > 20000) begin
        $display("error: locks: no scrub read of line %h sector %0d", line, sector);
        errors++;
        return;
      end
      @(posedge clk);
    end
  endtask

  // A scrub read finds an error in a dirty sector and a full-sector store to it is sent a few
  // cycles after the read of the sector before. The store is kept, with no error and no poison.
  // A store that reaches the sector before the scrub read leaves it nothing to find.
  task automatic scrub_store_race_phase();
    rvm_line_t   line;
    logic [1:0]  sector;
    rvm_event_e  found;
    scrub_race_data   = 0;
    scrub_race_update = 0;
    line = line_in_set(0, 40);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 32; round++) begin
      sector = 2'(1 + round % 3);
      found  = round >= 16 ? RVM_EV_ECC_DOUBLE : RVM_EV_ECC_SINGLE;
      issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
      drain();
      flip_data(line, sector, 3 + round);
      if (found == RVM_EV_ECC_DOUBLE) flip_data(line, sector, 4 + round);
      expect_record(found, sector_addr(line, sector), 1'b0);
      scrub_interval = 16'd1;
      wait_scrub_read(line, sector - 1'b1);
      repeat (round % 8) @(posedge clk);
      issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
      repeat (8) @(posedge clk);
      scrub_interval = '0;
      drain();
      repeat (20) @(posedge clk);
      forget_record(found, sector_addr(line, sector));
      check_records();
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
    lock_expect("a scrub correction with a store to its sector in the data stage",
                scrub_race_data);
    lock_expect("a scrub correction with a store to its sector in the update stage",
                scrub_race_update);
    $display("scrub and store races: %0d in the data stage, %0d in the update stage",
             scrub_race_data, scrub_race_update);
  endtask

  // A load finds a single-bit error and atomics to the sector follow it. An atomic that passed
  // ahead of the correction writes its result while the correction waits, and the correction must
  // not write the older sector over it.
  task automatic atomic_correction_phase();
    rvm_line_t   line;
    rvm_line_t   other;
    logic [1:0]  sector;
    int unsigned met_start;
    met_start = amo_met_correction;
    line  = line_in_set(122, 1);
    other = line_in_set(122, 2);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    issue_read(other, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 12; round++) begin
      sector = 2'(round % 4);
      flip_data(line, sector, 20 + round);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector), 1'b0);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector), 1'b0);
      issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL);
      if (round >= 6) issue_read(other, 4'b0001, RVM_POL_NORMAL);
      issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'(2 * (round % 4))},
                   256'(round + 1));
      issue_atomic(line, sector, RVM_AMO_XOR, 1'b0, 2'b11, '{3'd7, 3'(2 * (round % 4) + 1)},
                   random_data());
      drain();
      repeat (20) @(posedge clk);
      forget_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector));
      check_records();
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
    lock_expect("an atomic result written under a pending correction",
                amo_met_correction - met_start);
    $display("atomics under corrections: %0d results met a pending correction",
             amo_met_correction - met_start);
  endtask

  // Two loads find the same single-bit error. The second correction finds the first one's lock,
  // so the sector is corrected once.
  task automatic double_correction_phase();
    rvm_line_t   line;
    int unsigned passes_start;
    line = line_in_set(123, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 4; round++) begin
      passes_start = correct_passes;
      flip_data(line, round, 40 + round);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, round), 1'b0);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, round), 1'b0);
      issue_read(line, rvm_sector_mask_t'(1) << round, RVM_POL_NORMAL);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
      checks++;
      if (correct_passes - passes_start != 1) begin
        $display("error: locks: two corrections of one sector made %0d correction passes",
                 correct_passes - passes_start);
        errors++;
      end
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
  endtask

  // A streaming load of the least recently used line of a full set finds an error, and a miss
  // right behind it takes that way before the correction holds it. The correction's pass finds
  // another line in the way and must leave it alone.
  task automatic evicted_correction_phase();
    rvm_line_t   victim;
    rvm_line_t   newcomer;
    int unsigned skipped_start;
    skipped_start = correction_skipped;
    for (int set = 124; set < 126; set++) begin
      for (int tag = 1; tag <= CFG.l2_ways; tag++) begin
        issue_read(line_in_set(set, tag), 4'hf, RVM_POL_NORMAL);
        drain();
      end
      victim   = line_in_set(set, 1);
      newcomer = line_in_set(set, CFG.l2_ways + 1);
      flip_data(victim, set - 124, 50);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(victim, set - 124), 1'b0);
      issue_read(victim, rvm_sector_mask_t'(1) << (set - 124), RVM_POL_STREAM);
      issue_read(newcomer, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
      checks++;
      if (way_of(victim) >= 0) begin
        $display("error: locks: line %h was not evicted by the miss behind its load", victim);
        errors++;
      end
      issue_read(newcomer, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      issue_read(victim, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
    lock_expect("a correction pass whose line has left its way", correction_skipped - skipped_start);
  endtask

  // Keeps seven store locks waiting: partial stores to clean sectors with fresh double-bit errors
  // wait for the slow misses of another sector of their lines.
  task automatic hold_store_locks(input rvm_line_t held[4]);
    foreach (held[i]) issue_read(held[i], 4'b0011, RVM_POL_NORMAL);
    drain();
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        flip_data(held[i], s, 30 + s);
        flip_data(held[i], s, 40 + s);
        expect_record(RVM_EV_ECC_DOUBLE, sector_addr(held[i], s), 1'b0);
      end
    end
    read_latency = 800;
    foreach (held[i]) issue_read(held[i], 4'b1000, RVM_POL_NORMAL);
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        issue_write(held[i], 2'(s), partial_mask(), random_data(), RVM_POL_NORMAL);
      end
    end
  endtask

  task automatic answered_within(input rvm_line_t line, input int unsigned limit, input string what);
    int          slot;
    int unsigned start;
    slot = -1;
    foreach (reads[i]) if (reads[i] != null && reads[i].line == line) slot = i;
    start = cycle;
    while (slot >= 0 && reads[slot] != null && cycle - start < limit) @(posedge clk);
    checks++;
    if (slot >= 0 && reads[slot] != null) begin
      $display("error: locks: %s not answered within %0d cycles", what, limit);
      errors++;
    end
  endtask

  task automatic wait_locks(input int unsigned count);
    int unsigned start;
    start = cycle;
    while (locks_busy() < count) begin
      if (cycle - start > 300) begin
        $display("error: locks: only %0d of %0d locks taken by the stores", locks_busy(), count);
        errors++;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Seven store locks and a correction fill the table when a second load finds an error. Its
  // correction is dropped without holding the pipeline, so a later hit is answered while the
  // stores still wait, and the next load of the sector corrects it.
  task automatic full_table_phase();
    rvm_line_t   held[4];
    rvm_line_t   first;
    rvm_line_t   second;
    rvm_line_t   bystander;
    int unsigned full_start;
    full_start = correction_met_full;
    foreach (held[i]) held[i] = line_in_set(126 + i / 2, 1 + i % 2);
    first     = line_in_set(109, 1);
    second    = line_in_set(109, 2);
    bystander = line_in_set(109, 3);
    issue_read(first, 4'hf, RVM_POL_NORMAL);
    issue_read(second, 4'hf, RVM_POL_NORMAL);
    issue_read(bystander, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(first, 0, 60);
    flip_data(second, 0, 61);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(first, 0), 1'b0);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(second, 0), 1'b0);
    hold_store_locks(held);
    wait_locks(7);
    issue_read(first, 4'b0001, RVM_POL_NORMAL);
    issue_read(second, 4'b0001, RVM_POL_NORMAL);
    repeat (10) @(posedge clk);
    issue_read(bystander, 4'b0010, RVM_POL_NORMAL);
    answered_within(bystander, 200, "a hit behind a full lock table");
    drain();
    read_latency = 40;
    check_records();
    lock_expect("a correction meeting a full lock table", correction_met_full - full_start);

    // the dropped correction is found again by the next load and then corrected
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(second, 0), 1'b0);
    issue_read(second, 4'hf, RVM_POL_NORMAL);
    drain();
    repeat (20) @(posedge clk);
    forget_record(RVM_EV_ECC_SINGLE, sector_addr(second, 0));
    check_records();
    issue_read(first, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_read(second, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    foreach (held[i]) issue_read(held[i], 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();
  endtask

  // An atomic right behind a partial store or a correction of its sector waits for the lock, so
  // it sees the store's bytes and is not lost under the lock's write.
  task automatic atomic_behind_lock_phase();
    rvm_line_t   line;
    logic [1:0]  sector;
    int unsigned met_start;
    met_start = atomic_met_lock;
    line = line_in_set(83, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 16; round++) begin
      sector = 2'(round % 4);
      if (round % 2 == 0) begin
        issue_write(line, sector, 32'h0f0f_f00f << (round % 3), random_data(), RVM_POL_NORMAL);
      end else begin
        flip_data(line, sector, 70 + round);
        expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector), 1'b0);
        expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector), 1'b0);
        issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL);
      end
      issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'd0}, 256'(round + 3));
      issue_atomic(line, sector, RVM_AMO_OR, 1'b0, 2'b01, '{3'd0, 3'd1}, 256'h8000_0101);
      drain();
      repeat (20) @(posedge clk);
      forget_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector));
      check_records();
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
    lock_expect("an atomic meeting a lock of its line", atomic_met_lock - met_start);
  endtask

  // A load waits behind the lock of a partial store, and a later store to the same bytes from the
  // same warp must not join the lock ahead of it. The load returns exactly the first store's data.
  task automatic load_behind_lock_phase();
    rvm_line_t   line;
    logic [1:0]  sector;
    int unsigned met_start;
    met_start = merge_behind_load;
    line = line_in_set(84, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 16; round++) begin
      sector = 2'(round % 4);
      issue_write(line, sector, 32'h00ff_ff00, random_data(), RVM_POL_NORMAL);
      if (round % 4 >= 2) issue_read(line, 4'b1111, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG,
                 1'b1);
      issue_write(line, sector, 32'h0000_ff00, random_data(), RVM_POL_NORMAL);
      issue_write(line, sector, 32'h000f_0000, random_data(), RVM_POL_NORMAL);
      drain();
    end
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    lock_expect("a store open to a merge while a load of its line waits",
                merge_behind_load - met_start);
  endtask

  // A load finds a single-bit error and a second bit of the word flips before the correction
  // reads the sector again. The correction logs the double-bit error, poisons a dirty sector,
  // invalidates a clean one, and writes no data.
  task automatic second_flip_phase();
    rvm_line_t   line;
    int unsigned start;
    int unsigned reads_before;
    for (int round = 0; round < 8; round++) begin
      bit         dirty;
      logic [1:0] sector;
      dirty  = round % 2 == 1;
      sector = 2'(round / 2);
      line   = line_in_set(dirty ? 86 : 85, 1 + round / 2);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      if (dirty) begin
        issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
        drain();
      end
      flip_data(line, sector, 11);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, sector), 1'b0);
      expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);
      issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL);
      start = cycle;
      while (!(dut.r_valid && dut.r_stage.op == rvm_l2_pkg::DOP_READ && dut.r_stage.line == line)
             && cycle - start < 1000) begin
        @(posedge clk);
      end
      flip_data(line, sector, 12);
      drain();
      repeat (20) @(posedge clk);
      check_records();
      reads_before = memory_reads;
      if (dirty) begin
        issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL,
                   rvm_sector_mask_t'(1) << sector);
        drain();
        issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
        drain();
      end else begin
        issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
        drain();
        checks++;
        if (memory_reads == reads_before) begin
          $display("error: locks: clean sector %0d of line %h with a double-bit error not dropped",
                   sector, line);
          errors++;
        end
      end
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end
  endtask

  // The scrubber finds a single-bit error while partial stores hold every lock they may take.
  // The lock kept for corrections takes its correction, so a load sent while the stores still
  // hold their locks finds no error.
  task automatic scrub_full_table_phase();
    rvm_line_t   held[4];
    rvm_line_t   target;
    int unsigned met_start;
    met_start = scrub_met_stores;
    foreach (held[i]) held[i] = line_in_set(87 + i / 2, 1 + i % 2);
    target = line_in_set(1, 1);
    issue_read(target, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int round = 0; round < 2; round++) begin
      flip_data(target, 2 * round, 80);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(target, 2 * round), 1'b0);
      hold_store_locks(held);
      wait_locks(7);
      scrub_interval = 16'd1;
      wait_scrub_read(target, 2'(2 * round));
      repeat (30) @(posedge clk);
      scrub_interval = '0;
      checks++;
      if (locks_busy() < 7) begin
        $display("error: locks: the stores left their locks before the scrub correction was due");
        errors++;
      end
      issue_read(target, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      answered_within(target, 200, "a load of the scrubbed sector while the stores wait");
      drain();
      read_latency = 40;
      check_records();
      foreach (held[i]) issue_read(held[i], 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
      foreach (held[i]) held[i] = line_in_set(87 + i / 2, 3 + i % 2);
    end
    lock_expect("a scrub correction while stores hold seven locks", scrub_met_stores - met_start);
  endtask
