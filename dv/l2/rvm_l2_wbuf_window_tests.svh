  // loads of an evicted line in the two cycles before the eviction's line write reaches its entry
  int unsigned window_command_hits;
  int unsigned window_write_hits;

  always @(posedge clk) begin
    if (rst_n && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ
        && dut.t_flit.kind == RVM_REQ_READ) begin
      if (dut.d_valid && dut.d_stage.op == rvm_l2_pkg::DOP_EVICT && dut.d_stage.line == dut.t_line) begin
        window_command_hits++;
      end
      if (dut.r_valid && dut.r_stage.op == rvm_l2_pkg::DOP_EVICT && dut.r_stage.line == dut.t_line) begin
        window_write_hits++;
      end
    end
  end

  // A miss evicts a dirty line whose only dirty sector holds a double-bit error, and a load of that
  // line follows right behind it or one pass later. The load and a later hit must report the
  // sector as bad, and a full-sector store then replaces it. The write latency is raised so that
  // the entry still holds the line when a load that replays comes back.
  task automatic wbuf_window_phase();
    rvm_line_t                   resident[CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    rvm_line_t                   victim_line;
    rvm_line_t                   bystander;
    rvm_sector_mask_t            bad;
    int unsigned                 saved_latency;
    int unsigned                 command_start;
    int unsigned                 write_start;
    int                          victim;
    int unsigned                 sector;

    saved_latency = write_latency;
    command_start = window_command_hits;
    write_start   = window_write_hits;
    bystander     = line_in_set(59, 1);
    issue_read(bystander, 4'hf, RVM_POL_NORMAL);
    drain();
    write_latency = 400;

    for (int round = 0; round < 6; round++) begin
      fill_dirty(53 + round, 1, resident, tree);
      victim      = model_victim(tree);
      victim_line = resident[victim];
      sector      = victim % 4;
      bad         = rvm_sector_mask_t'(1) << sector;
      flip_data(victim_line, sector, 10 + round);
      flip_data(victim_line, sector, 40 + round);
      expect_record(RVM_EV_ECC_DOUBLE, sector_addr(victim_line, sector), 1'b0);
      expect_record(RVM_EV_POISON_WRITE, sector_addr(victim_line, sector), 1'b0);

      // eviction, then the load right behind it or behind a hit on another set
      issue_read(line_in_set(53 + round, 40), 4'hf, RVM_POL_NORMAL);
      if (round % 2 == 1) issue_read(bystander, 4'b0001, RVM_POL_NORMAL);
      issue_read(victim_line, 4'hf, RVM_POL_NORMAL, bad);
      drain();
      check_records();

      // the installed sector keeps the poison until a full-sector store
      issue_read(victim_line, 4'hf, RVM_POL_NORMAL, bad);
      drain();
      issue_write(victim_line, 2'(sector), '1, random_data(), RVM_POL_NORMAL);
      drain();
      issue_read(victim_line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      check_records();
    end

    while (dut.u_drain.wb_busy != '0) @(posedge clk);
    write_latency = saved_latency;
    expect_hazard("load of an evicted line behind its eviction", command_start,
                  window_command_hits);
    expect_hazard("load of an evicted line in the cycle of its line write", write_start,
                  window_write_hits);
    $display("write-back buffer window: %0d loads behind the eviction, %0d at its line write",
             window_command_hits - command_start, window_write_hits - write_start);
  endtask
