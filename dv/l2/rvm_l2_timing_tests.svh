  // registered tree writes and buffer commands met by the pass right behind, and a stuck tag bit
  int unsigned lru_behind_hits;
  int unsigned wb_lookup_hits;
  int unsigned wb_last_entry_hits;
  int unsigned tag_void_passes;
  int unsigned tag_void_kinds [rvm_l2_pkg::rvm_l2_pass_e];
  int unsigned tag_repair_reads;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.t_valid && dut.u_tag.lru_forward_hit && dut.u_tag.lru_pending_valid) begin
        lru_behind_hits++;
      end
      if (dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.u_wbuf.q_valid
          && dut.u_wbuf.q_alloc && dut.u_wbuf.q_line == dut.t_line) begin
        wb_lookup_hits++;
      end
      // the pass behind an allocation of the last free entry needs one for its own victim
      if (dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.u_wbuf.q_valid
          && dut.u_wbuf.q_alloc && dut.u_wbuf.state[dut.u_wbuf.q_index] == 0
          && !dut.wb_free && dut.u_decide.victim_dirty != '0
          && !dut.u_decide.hit) begin
        wb_last_entry_hits++;
      end
      if (dut.t_valid && dut.tag_error) begin
        tag_void_passes++;
        if (tag_void_kinds.exists(dut.t_kind)) tag_void_kinds[dut.t_kind]++;
        else tag_void_kinds[dut.t_kind] = 1;
      end
      if (dut.t_valid && dut.u_tag.repair_hit) tag_repair_reads++;
    end
  end

  // every way of a set holds a dirty line, filled from the lowest way up
  task automatic fill_dirty(input int unsigned set, input int unsigned first_tag,
                            output rvm_line_t resident[CFG.l2_ways],
                            output logic [CFG.l2_ways-2:0] tree);
    tree = '0;
    for (int w = 0; w < CFG.l2_ways; w++) begin
      resident[w] = line_in_set(set, first_tag + w);
      issue_write(resident[w], 2'(w % 4), '1, random_data(), RVM_POL_NORMAL);
      drain();
      tree = model_touch(tree, w, 1'b0);
    end
  endtask

  // two misses to a full set in consecutive cycles: the second chooses its victim from the tree
  // that the first has written, which is still waiting in the tag unit
  task automatic lru_behind_phase();
    localparam int unsigned Set = 24;
    rvm_line_t                   resident[CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    int unsigned                 hits_start;
    int                          first;
    int                          second;

    writeback_set = Set;
    fill_dirty(Set, 1, resident, tree);
    writebacks.delete();
    hits_start = lru_behind_hits;
    for (int round = 0; round < 4; round++) begin
      rvm_line_t expected[$];
      first  = model_victim(tree);
      tree   = model_touch(tree, first, 1'b0);
      second = model_victim(tree);
      tree   = model_touch(tree, second, 1'b0);
      issue_read(line_in_set(Set, 40 + 2 * round), 4'hf, RVM_POL_NORMAL);
      issue_read(line_in_set(Set, 41 + 2 * round), 4'hf, RVM_POL_NORMAL);
      drain();
      expected = '{resident[first], resident[second]};
      expect_writebacks(expected, "victims of two misses in a row");
      resident[first]  = line_in_set(Set, 40 + 2 * round);
      resident[second] = line_in_set(Set, 41 + 2 * round);
    end
    expect_hazard("tree written by the pass ahead", hits_start, lru_behind_hits);
    writeback_set = -1;
  endtask

  // a dirty line is evicted and read or written by the next request, whose lookup finds the
  // buffer entry that the eviction allocated one cycle before. Each round takes an empty set, so
  // the victim follows from the fill order
  task automatic evict_read_phase();
    rvm_line_t                   resident[CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    int unsigned                 hits_start;
    int                          victim;

    hits_start = wb_lookup_hits;
    for (int round = 0; round < 6; round++) begin
      fill_dirty(33 + round, 1, resident, tree);
      victim = model_victim(tree);
      issue_read(line_in_set(33 + round, 40), 4'hf, RVM_POL_NORMAL);
      if (round % 2 == 0) begin
        issue_read(resident[victim], 4'hf, RVM_POL_NORMAL);
      end else begin
        issue_write(resident[victim], 2'(round % 4), random_mask(), random_data(), RVM_POL_NORMAL);
      end
      drain();
      issue_read(resident[victim], 4'hf, RVM_POL_NORMAL);
      drain();
    end
    expect_hazard("eviction of the pass ahead in the buffer lookup", hits_start, wb_lookup_hits);
  endtask

  // two dirty evictions in consecutive cycles with one free buffer entry: the second finds none
  // and replays until a write response frees one
  task automatic evict_pair_phase();
    rvm_line_t                   resident[CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    int unsigned                 hits_start;
    int                          first;
    int                          second;

    hits_start = wb_last_entry_hits;
    for (int round = 0; round < 4 && wb_last_entry_hits == hits_start; round++) begin
      while (dut.u_drain.wb_busy != '0) @(posedge clk);
      fill_dirty(25 + round, 1, resident, tree);
      first  = model_victim(tree);
      tree   = model_touch(tree, first, 1'b0);
      second = model_victim(tree);
      // uncached stores hold every entry but one until their slow write responses
      write_latency = 600;
      for (int n = 0; n < CFG.l2_wb_entries - 1; n++) begin
        issue_write(line_in_set(29, 1 + n + 20 * round), 2'(n % 4), random_mask(), random_data(),
                    RVM_POL_UNCACHED);
      end
      repeat (30) @(posedge clk);
      checks++;
      if ($countones(dut.u_drain.wb_busy) != CFG.l2_wb_entries - 1) begin
        $display("error: evict pair: %0d buffer entries busy before the evictions",
                 $countones(dut.u_drain.wb_busy));
        errors++;
      end
      issue_read(line_in_set(25 + round, 30), 4'hf, RVM_POL_NORMAL);
      issue_read(line_in_set(25 + round, 31), 4'hf, RVM_POL_NORMAL);
      drain();
      write_latency = 20;
      issue_read(resident[first], 4'hf, RVM_POL_NORMAL);
      issue_read(resident[second], 4'hf, RVM_POL_NORMAL);
      drain();
      foreach (resident[w]) issue_read(resident[w], 4'hf, RVM_POL_NORMAL);
      drain();
    end
    expect_hazard("second eviction behind the last free entry", hits_start, wb_last_entry_hits);
  endtask

  // records of the stuck bit are accepted in any number
  bit          tolerate_tag_on;
  rvm_addr_t   tolerate_tag_addr;
  int unsigned tolerated_tag_records;

  // a tag bit stuck at one in a way of a set under traffic to that set, with a system
  // invalidation, a maintenance sweep and scrub reads over it. Every pass that reads the bit
  // from the ram is voided and comes back, and the slice must answer every request
  int unsigned stuck_set;
  int unsigned stuck_way;
  int unsigned stuck_bit;
  bit          stuck_on;

  always @(negedge clk) begin
    if (stuck_on) dut.u_tag.u_ram.memory[stuck_set][TagCodeW*stuck_way+stuck_bit] = 1'b1;
  end

  // a single-bit error read in another set moves the repair copy there
  int unsigned repair_moves;

  task automatic move_repair(input int unsigned set);
    flip_tag(line_in_set(set, 1), repair_moves % CFG.l2_ways, 5 + repair_moves % 8);
    expect_record(RVM_EV_TAG_SINGLE,
                  rvm_addr_t'(set * CFG.l2_ways + repair_moves % CFG.l2_ways), 1'b0);
    repair_moves++;
    issue_read(line_in_set(set, 1), 4'hf, RVM_POL_NORMAL);
    drain();
  endtask

  task automatic stuck_tag_phase();
    localparam int unsigned Set = 45;
    int unsigned voids_start;
    int unsigned repairs_start;

    stuck_set     = Set;
    stuck_way     = 2;
    stuck_bit     = EntryW - 4;
    voids_start   = tag_void_passes;
    repairs_start = tag_repair_reads;
    tag_void_kinds.delete();
    for (int t = 1; t <= 8; t++) issue_read(line_in_set(Set, t), 4'hf, RVM_POL_NORMAL);
    drain();
    tolerate_tag_addr  = rvm_addr_t'(Set * CFG.l2_ways + stuck_way);
    tolerate_tag_on    = 1'b1;
    tolerated_tag_records = 0;
    stuck_on           = 1'b1;

    // loads, stores and atomics over 24 lines of the set, then lines of other sets that evict the
    // repair copy, so the set is read from the ram again
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 300; n++) begin
        rvm_line_t   line;
        int unsigned pick;
        line = line_in_set(Set, 1 + $urandom_range(0, 23));
        pick = $urandom_range(0, 9);
        while (!line_ready(line, pick < 4)) @(posedge clk);
        if (pick < 4) begin
          issue_read(line, rvm_sector_mask_t'($urandom_range(1, 15)), RVM_POL_NORMAL);
        end else if (pick < 8) begin
          issue_write(line, 2'($urandom_range(0, 3)), random_mask(), random_data(),
                      pick < 7 ? RVM_POL_NORMAL : RVM_POL_UNCACHED);
        end else begin
          random_atomic(line);
        end
      end
      drain();
      move_repair(Set + 1);
    end

    // a system-shared line in the set, swept by a system invalidation
    issue_read(line_in_set(Set, 61), 4'hf, RVM_POL_NORMAL, '0, 1'b1);
    drain();
    move_repair(Set + 1);
    send_sysinv(3);
    drain();
    // every dirty line written back by the maintenance sweep, then scrub reads of the set
    move_repair(Set + 1);
    run_sweep(1'b0, 1'b0, '0, '0);
    move_repair(Set + 1);
    // the walk reaches the set within one pass over the array
    begin
      int unsigned start;
      start = cycle;
      scrub_interval = 16'd1;
      while (!tag_void_kinds.exists(rvm_l2_pkg::PASS_SCRUB) && cycle - start < 100000) begin
        @(posedge clk);
      end
      scrub_interval = '0;
    end
    for (int t = 1; t <= 24; t++) issue_read(line_in_set(Set, t), 4'hf, RVM_POL_NORMAL);
    drain();

    // the bit is released, and the next read of the set writes it back corrected
    stuck_on = 1'b0;
    move_repair(Set + 1);
    for (int t = 1; t <= 24; t++) issue_read(line_in_set(Set, t), 4'hf, RVM_POL_NORMAL);
    drain();
    repeat (100) @(posedge clk);
    tolerate_tag_on = 1'b0;
    check_records();

    expect_hazard("pass voided by the stuck bit", voids_start, tag_void_passes);
    expect_hazard("read served by the repair copy", repairs_start, tag_repair_reads);
    foreach (tag_void_kinds[kind]) begin
      $display("stuck tag bit: %0d voided %s passes", tag_void_kinds[kind], kind.name());
    end
    for (int k = 0; k < 6; k++) begin
      rvm_l2_pkg::rvm_l2_pass_e kind;
      kind = rvm_l2_pkg::rvm_l2_pass_e'(k);
      if (kind == rvm_l2_pkg::PASS_LOCK || kind == rvm_l2_pkg::PASS_INSTALL) continue;
      checks++;
      if (!tag_void_kinds.exists(kind)) begin
        $display("error: stuck tag bit: no %s pass was voided", kind.name());
        errors++;
      end
    end
    $display("stuck tag bit: %0d voided passes, %0d repaired reads, %0d records",
             tag_void_passes - voids_start, tag_repair_reads - repairs_start,
             tolerated_tag_records);
  endtask
