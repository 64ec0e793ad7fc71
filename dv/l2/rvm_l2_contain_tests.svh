  // containment of atomics whose read meets a double-bit error in a clean sector
  bit          contain_watch;
  rvm_line_t   contain_watch_line;
  int unsigned contain_merged;
  int unsigned contain_dropped;
  int unsigned contain_line_reads;

  always @(posedge clk) begin
    if (rst_n && contain_watch) begin
      if (dut.wb_cmd_valid && !dut.wb_cmd_alloc && dut.wb_cmd_atomic) contain_merged++;
      if (dut.amo_op_valid && dut.correct_clean && dut.lock_correct_dropped) contain_dropped++;
      if (rd_req_valid && rd_req_ready && rd_req.line == contain_watch_line) contain_line_reads++;
    end
  end

  // memory holds the good copy of a clean sector, so no beat of the line may carry poison
  always @(negedge clk) begin
    if (rst_n && contain_watch && wr_data_valid && wr_data_ready && wr_data.poison
        && write_burst.size() != 0 && write_burst[0].line == contain_watch_line) begin
      $display("error: containment: sector %0d of line %h written to memory with poison",
               write_beat, contain_watch_line);
      errors++;
    end
  end

  task automatic contain_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: containment: no case of %s", what);
      errors++;
    end
  endtask

  // The line is read back with every sector in the window from before the atomic, and the
  // sector must come from memory again.
  task automatic contain_probe(input rvm_line_t line, input bit sys_line,
                               input int unsigned start_version);
    contain_line_reads = 0;
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, sys_line, RVM_SCOPE_DEV);
    for (int i = 0; i < 32; i++) begin
      if (reads[i] != null && reads[i].line == line && reads[i].kind == RVM_REQ_READ) begin
        reads[i].first_version = start_version;
      end
    end
    drain();
    repeat (40) @(posedge clk);
    checks++;
    if (contain_line_reads == 0) begin
      $display("error: containment: clean sector of line %h not read again from memory", line);
      errors++;
    end
  endtask

  // A system-shared atomic to a clean sector with a double-bit error is answered with a data
  // error, and memory keeps its copy of the sector. With merge set the atomic joins the open
  // write of a full-sector store to another sector, whose bytes must still reach memory.
  task automatic contain_through(input rvm_line_t line, input logic [1:0] sector, input bit merge);
    int unsigned      start_version;
    logic [1:0]       store_sector;
    rvm_sector_data_t store_data;
    line_image_t      expected;
    line_image_t      written;

    store_sector = sector + 2'd1;
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_DEV);
    drain();
    flip_data(line, sector, 64 * 2 + 5);
    flip_data(line, sector, 64 * 2 + 44);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);

    contain_watch_line = line;
    contain_watch      = 1'b1;
    store_data         = random_data();
    if (merge) begin
      issue_write(line, store_sector, '1, store_data, RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    end
    start_version = reference.version(line);
    issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'd0}, 256'd5, 1'b1,
                 RVM_ERR_DATA);
    drain();
    repeat (60) @(posedge clk);
    check_records();

    // the store's bytes are in memory, as the reference holds them after the store
    if (merge) begin
      expected = reference.history[line][start_version];
      written  = memory_line(line);
      checks++;
      if (written[256*store_sector+:256] != expected[256*store_sector+:256]) begin
        $display("error: containment: store merged with a failed atomic missing from memory, line %h",
                 line);
        errors++;
      end
    end
    contain_probe(line, 1'b1, start_version);
    contain_watch = 1'b0;
    check_records();

    // a full-sector store clears the sector for the later phases
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    drain();
    check_records();
  endtask

  // An atomic to a clean sector with a double-bit error meets a lock table that seven refill
  // locks and a load's correction fill, so its correction finds no free lock. The sector must
  // still be invalidated: pushing the line out writes none of it back, and the next load reads it
  // from memory without an error.
  task automatic contain_full_table();
    rvm_line_t   held[4];
    rvm_line_t   load_line;
    rvm_line_t   line;
    logic [1:0]  sector;
    int unsigned start_version;

    foreach (held[i]) held[i] = line_in_set(116 + i / 2, 1 + i % 2);
    load_line = line_in_set(118, 1);
    line      = line_in_set(118, 2);
    sector    = 2'd1;
    issue_read(load_line, 4'hf, RVM_POL_NORMAL);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(load_line, 0, 70);
    flip_data(line, sector, 64 * 2 + 7);
    flip_data(line, sector, 64 * 2 + 50);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(load_line, 0), 1'b0);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);
    hold_store_locks(held);
    wait_locks(7);

    contain_watch_line = line;
    contain_watch      = 1'b1;
    start_version      = reference.version(line);
    issue_read(load_line, 4'b0001, RVM_POL_NORMAL);
    issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'd0}, 256'd7, 1'b0,
                 RVM_ERR_DATA);
    drain();
    read_latency = 40;
    repeat (60) @(posedge clk);
    check_records();
    contain_expect("an atomic's correction meeting a full lock table", contain_dropped);

    // loads of other lines of the set push the line out
    for (int w = 0; w < CFG.l2_ways; w++) begin
      issue_read(line_in_set(118, 300 + w), 4'hf, RVM_POL_NORMAL);
    end
    drain();
    repeat (300) @(posedge clk);
    checks++;
    if (way_of(line) >= 0) begin
      $display("error: containment: line %h still present after loads of one line per way", line);
      errors++;
    end
    contain_probe(line, 1'b0, start_version);
    contain_watch = 1'b0;
    foreach (held[i]) issue_read(held[i], 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    // a full-sector store gives the word the reference's value for the later phases
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
    drain();
    check_records();
  endtask

  task automatic contain_phase();
    contain_merged  = 0;
    contain_dropped = 0;
    contain_through(line_in_set(120, 1), 2'd1, 1'b0);
    contain_through(line_in_set(120, 2), 2'd2, 1'b1);
    contain_expect("a system-shared atomic merged into a store's write", contain_merged);
    contain_full_table();
    $display("containment: %0d atomics merged into a store's write, %0d corrections that met a full lock table",
             contain_merged, contain_dropped);
  endtask
