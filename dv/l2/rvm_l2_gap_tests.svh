  // forwards into a present line and merges in the pick cycle of their entry
  int unsigned present_forward_hits;
  int unsigned pick_merge_hits;
  int unsigned pick_merge_adds;
  int unsigned pick_give_backs;

  always @(posedge clk) begin
    if (rst_n) begin
      // a read miss into a present line finds buffered bytes in a sector valid in its way
      if (dut.mshr_cmd_valid && dut.mshr_cmd_alloc && dut.mshr_cmd_forward && dut.mshr_cmd_install
          && dut.u_decide.hit) begin
        bit stale;
        stale = 1'b0;
        for (int s = 0; s < RVM_SECTORS; s++) begin
          if (dut.u_decide.hit_valid[s]
              && dut.wb_match_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] != '0) begin
            stale = 1'b1;
          end
        end
        if (stale) present_forward_hits++;
      end

      // a merge accepted in the cycle its entry is picked
      if (dut.mshr_cmd_valid && !dut.mshr_cmd_alloc && dut.u_mshr.pick_new
          && dut.mshr_cmd_index == dut.u_mshr.pick_next) begin
        pick_merge_hits++;
        if ((dut.mshr_cmd_need & ~dut.u_mshr.u_table.arrived[dut.mshr_cmd_index]) != '0) begin
          pick_merge_adds++;
        end
      end
      if (dut.u_mshr.pick_drop) pick_give_backs++;
    end
  end

  task automatic reach_expect(input string what, input int unsigned hits, input int unsigned least);
    checks++;
    if (hits < least) begin
      $display("error: %s: %0d rounds reached the case, at least %0d expected", what, hits, least);
      errors++;
    end
  endtask

  // A line is installed from a full buffered sector, a store then makes that sector newer in the
  // array, and a read of another sector misses while the buffer entry still waits for its write
  // response. The write latency is raised to keep the entry.
  task automatic present_forward_case(input int unsigned rounds);
    int unsigned saved_latency;
    int unsigned start_hits;
    int unsigned reached;

    saved_latency = write_latency;
    write_latency = 1000;
    reached       = 0;
    for (int round = 0; round < rounds; round++) begin
      rvm_line_t line;
      logic [1:0] valid_sector;
      logic [1:0] read_sector;

      line         = line_in_set(100 + round % 8, 300 + round);
      valid_sector = 2'(round);
      read_sector  = 2'(round + 1 + round / 4);

      // buffered sector, then installed from the buffer
      issue_write(line, valid_sector, '1, random_data(), RVM_POL_UNCACHED);
      drain();
      issue_read(line, RVM_SECTORS'(1) << valid_sector, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG,
                 1'b1);
      drain();

      // newer bytes in the array, full or partial
      if (round % 2 == 0) issue_write(line, valid_sector, '1, random_data(), RVM_POL_NORMAL);
      else issue_write(line, valid_sector, 32'h00ff_ff00, random_data(), RVM_POL_NORMAL);
      drain();

      start_hits = present_forward_hits;
      issue_read(line, RVM_SECTORS'(1) << read_sector, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG,
                 1'b1);
      drain();
      if (present_forward_hits != start_hits) reached++;

      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
    end
    write_latency = saved_latency;
    reach_expect("fill into a present line", reached, rounds);
    $display("fill into a present line: %0d of %0d rounds forwarded over a valid sector", reached,
             rounds);
  endtask

  // The first read misses on one sector and a read of another sector follows it. The second read
  // meets the pick when it is sent one cycle before the memory model's due cycle of the fill beat.
  // The send cycle sweeps a few offsets on both sides, so that a change of the request path
  // latency still leaves one offset of every pass in the pick cycle.
  task automatic pick_merge_case(input int unsigned rounds, input int unsigned window);
    int unsigned start_hits;
    int unsigned reached;

    reached = 0;
    for (int round = 0; round < rounds; round++) begin
      rvm_line_t line;
      logic [1:0] first_sector;
      logic [1:0] second_sector;
      int unsigned due;
      bit found;

      line          = line_in_set(108 + round % 8, 300 + round);
      first_sector  = 2'(round / window);
      second_sector = 2'(int'(first_sector) + 1 + round % 3);
      start_hits    = pick_merge_adds;

      issue_read(line, RVM_SECTORS'(1) << first_sector, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG,
                 1'b1);
      found = 1'b0;
      due   = cycle;
      for (int wait_cycles = 0; !found && wait_cycles < Watchdog; wait_cycles++) begin
        @(posedge clk);
        foreach (beats[i]) begin
          if (beats[i].line == line) begin
            found = 1'b1;
            due   = beats[i].due;
          end
        end
      end

      if (!found) begin
        $display("error: merge in the pick cycle: no memory read of line %h", line);
        errors++;
      end

      // offsets from 4 cycles ahead of the due cycle
      while (cycle + 4 < due + round % window) @(posedge clk);
      issue_read(line, RVM_SECTORS'(1) << second_sector, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG,
                 1'b1);
      drain();
      if (pick_merge_adds != start_hits) reached++;

      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
    end
    reach_expect("merge in the pick cycle", reached, rounds / window);
    $display(
        "merge in the pick cycle: %0d of %0d rounds, %0d merges in the pick cycle, %0d entries given back",
        reached, rounds, pick_merge_hits, pick_give_backs);
  endtask

  task automatic fill_pick_phase();
    int unsigned start_cycle;
    start_cycle          = cycle;
    present_forward_hits = 0;
    pick_merge_hits      = 0;
    pick_merge_adds      = 0;
    pick_give_backs      = 0;
    present_forward_case(8);
    pick_merge_case(48, 6);
    $display("present fill and pick merge: %0d cycles", cycle - start_cycle);
  endtask
