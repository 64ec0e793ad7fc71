  // corrections started by reads, met by newer writes, lock allocations and a full lock table
  int unsigned race_written_data;
  int unsigned race_written_update;
  int unsigned correct_met_alloc;
  int unsigned correct_met_line;
  int unsigned correct_met_full;
  int unsigned correct_passes;
  int unsigned poison_beats;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_lock.correct_valid && dut.u_lock.correct_double) begin
        if (dut.array_valid && dut.array_write && dut.array_set == dut.r_stage.set
            && dut.array_way == dut.r_stage.way && dut.array_sectors[dut.error_sector]) begin
          race_written_data++;
        end
        if (dut.t_valid && dut.t_next_valid && dut.t_next.write && dut.t_set == dut.r_stage.set
            && dut.t_next.way == dut.r_stage.way && dut.t_next.sectors[dut.error_sector]) begin
          race_written_update++;
        end
      end
      if (dut.u_lock.correct_valid && !dut.u_lock.correct_double) begin
        bit line_locked;
        line_locked = 1'b0;
        for (int i = 0; i < 8; i++) begin
          if (dut.u_lock.state[i] != rvm_l2_pkg::LOCK_FREE
              && dut.u_lock.line[i] == dut.r_stage.line) begin
            line_locked = 1'b1;
          end
        end
        if (dut.u_lock.taken && dut.u_lock.taken_line == dut.r_stage.line) line_locked = 1'b1;
        if (dut.u_lock.alloc_valid) correct_met_alloc++;
        if (line_locked) correct_met_line++;
        if (!dut.u_lock.free_valid) correct_met_full++;
      end
      if (dut.r_valid && dut.r_stage.op == rvm_l2_pkg::DOP_FIX_READ
          && dut.array_single[dut.r_stage.sector]) begin
        correct_passes++;
      end
      if (wr_data_valid && wr_data_ready && wr_data.poison) poison_beats++;
      if (trace && dut.job_valid && dut.job_status[0] == RVM_ERR_WRITE) begin
        $display("%0d write error answered: op %0d line %h sector %0d poison %b double %b merge %0d",
                 cycle, dut.r_stage.op, dut.r_stage.line, dut.r_stage.sector, dut.r_stage.poison,
                 dut.array_double, dut.r_stage.lock_merge);
      end
    end
  end

  task automatic correct_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: corrections: no read met %s", what);
      errors++;
    end
  endtask

  // A load of a dirty sector with a fresh double-bit error, and a full-sector store to it one
  // or two passes behind, while the load's result starts a correction.
  task automatic correct_race_phase();
    rvm_line_t line;
    rvm_line_t other;
    int unsigned poison_start;

    race_written_data   = 0;
    race_written_update = 0;
    for (int round = 0; round < 8; round++) begin
      line  = line_in_set(60 + round % 4, 1 + round / 4);
      other = line_in_set(64 + round % 4, 1 + round / 4);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      issue_read(other, 4'hf, RVM_POL_NORMAL);
      drain();
      issue_write(line, 2'd2, '1, random_data(), RVM_POL_NORMAL);
      drain();
      flip_data(line, 2, 11);
      flip_data(line, 2, 12);
      expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, 2), 1'b0);
      issue_read(line, 4'b0100, RVM_POL_NORMAL, 4'b0100);
      if (round % 2 == 1) issue_read(other, 4'b0001, RVM_POL_NORMAL);
      issue_write(line, 2'd2, '1, random_data(), RVM_POL_NORMAL);
      drain();
      check_records();
      // the store replaced the faulty codeword, so the sector holds its data without poison
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
    end
    correct_expect("a full-sector store to its sector in the data stage", race_written_data);
    correct_expect("a full-sector store to its sector in the update stage", race_written_update);

    poison_start = poison_beats;
    run_sweep(1'b0, 1'b0, '0, '0);
    check_records();
    checks++;
    if (poison_beats != poison_start) begin
      $display("error: corrections: %0d write-back beats with poison after stores replaced the sectors",
               poison_beats - poison_start);
      errors++;
    end
    $display("correction races: %0d in the data stage, %0d in the update stage", race_written_data,
             race_written_update);
  endtask

  // Single-bit errors found by loads while a partial store takes a lock in the result cycle, while
  // a partial store to another sector of the line holds a lock, and while the lock table is full.
  // Every correction must be written, so a second read finds nothing.
  task automatic correct_keep_phase();
    rvm_line_t   hot[2];
    rvm_line_t   line;
    rvm_line_t   held[4];
    int unsigned records_start;
    int unsigned passes_start;

    correct_met_alloc = 0;
    correct_met_line  = 0;
    correct_met_full  = 0;
    hot[0] = line_in_set(68, 1);
    hot[1] = line_in_set(69, 1);
    issue_read(hot[0], 4'hf, RVM_POL_NORMAL);
    issue_read(hot[1], 4'hf, RVM_POL_NORMAL);
    drain();
    records_start = ecc_corrected;
    passes_start  = correct_passes;

    for (int round = 0; round < 16; round++) begin
      line = line_in_set(94 + round % 8, 1 + round / 8);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      flip_data(line, 0, 5 + round);
      expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, 0), 1'b0);
      unique case (round % 2)
        0: begin
          // a lock taken in the update stage in the result cycle of the load
          issue_read(line, 4'b0001, RVM_POL_NORMAL);
          issue_read(hot[0], 4'b0010, RVM_POL_NORMAL);
          issue_write(hot[1], 2'(round % 4), partial_mask(), random_data(), RVM_POL_NORMAL);
        end
        default: begin
          // a sector lock of the same line taken one pass behind the load
          issue_read(line, 4'b0001, RVM_POL_NORMAL);
          issue_write(line, 2'd1, partial_mask(), random_data(), RVM_POL_NORMAL);
          issue_write(line, 2'd3, partial_mask(), random_data(), RVM_POL_NORMAL);
        end
      endcase
      drain();
      repeat (20) @(posedge clk);
      check_records();
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
    end

    // A full table: partial stores to sectors 0 and 1 of four lines find fresh double-bit errors
    // in clean sectors, and their locks wait for the misses of sector 3 of their lines.
    foreach (held[i]) begin
      held[i] = line_in_set(102 + i, 1);
      issue_read(held[i], 4'b0011, RVM_POL_NORMAL);
    end
    line = line_in_set(106, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        flip_data(held[i], s, 30 + s);
        flip_data(held[i], s, 40 + s);
        expect_record(RVM_EV_ECC_DOUBLE, sector_addr(held[i], s), 1'b0);
      end
    end
    flip_data(line, 0, 50);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(line, 0), 1'b0);
    foreach (held[i]) issue_read(held[i], 4'b1000, RVM_POL_NORMAL);
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        issue_write(held[i], 2'(s), partial_mask(), random_data(), RVM_POL_NORMAL);
      end
    end
    issue_read(line, 4'b0001, RVM_POL_NORMAL);
    drain();
    repeat (20) @(posedge clk);
    check_records();
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    foreach (held[i]) issue_read(held[i], 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    correct_expect("a lock allocation in its result cycle", correct_met_alloc);
    correct_expect("a lock of its line", correct_met_line);
    correct_expect("a full lock table", correct_met_full);
    checks++;
    if (correct_passes - passes_start != ecc_corrected - records_start) begin
      $display("error: corrections: %0d correction passes for %0d corrected records",
               correct_passes - passes_start, ecc_corrected - records_start);
      errors++;
    end
    $display("corrections kept: %0d allocations, %0d line locks, %0d full tables, %0d passes",
             correct_met_alloc, correct_met_line, correct_met_full, correct_passes - passes_start);
  endtask

  // A partial store whose read finds a fresh double-bit error in a clean sector, joined by two
  // more stores. The sector is refetched under their bytes, so no store gets an error, a later
  // load returns memory's bytes merged with the stores, and nothing poisoned reaches memory.
  task automatic correct_refill_phase();
    rvm_line_t   line;
    int unsigned merges_start;
    int unsigned poison_start;
    int unsigned refill_sets[4] = '{107, 108, 118, 119};

    merges_start = store_merges;
    poison_start = poison_beats;
    for (int round = 0; round < 8; round++) begin
      line = line_in_set(refill_sets[round % 4], 1 + round / 4);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      flip_data(line, 1, 20 + round);
      flip_data(line, 1, 30 + round);
      expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, 1), 1'b0);
      issue_write(line, 2'd1, 32'h0000_00ff, random_data(), RVM_POL_NORMAL);
      issue_write(line, 2'd1, 32'h00ff_0f00, random_data(), RVM_POL_NORMAL);
      issue_write(line, 2'd1, 32'h0000_0101 << round, random_data(), RVM_POL_NORMAL);
      drain();
      check_records();
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
    end
    correct_expect("a store joining the lock of a store that found the error",
                   store_merges - merges_start);

    run_sweep(1'b0, 1'b0, '0, '0);
    check_records();
    checks++;
    if (poison_beats != poison_start) begin
      $display("error: corrections: %0d write-back beats with poison after refilled stores",
               poison_beats - poison_start);
      errors++;
    end
    $display("refilled stores: %0d joined", store_merges - merges_start);
  endtask
