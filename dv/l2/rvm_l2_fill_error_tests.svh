  // fill errors under atomics that wait in the replay queue
  localparam int unsigned FillErrorSet = 60;
  localparam int unsigned FillErrorTag = 2000;
  localparam int unsigned FillErrorBound = 3000;

  logic [3:0][1:0] fill_error_lasting[rvm_line_t];
  rvm_line_t       fill_error_line;
  int unsigned     fill_error_reads;

  // a lasting fault answers every beat of its sector with the same error
  always @(negedge clk) begin
    foreach (fill_error_lasting[line]) begin
      for (int s = 0; s < RVM_SECTORS; s++) begin
        if (fill_error_lasting[line][s] != 2'b00) read_fault[line][s] = fill_error_lasting[line][s];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready && rd_req.line == fill_error_line) begin
      fill_error_reads++;
    end
  end

  // an atomic that must be answered with RVM_ERR_DATA, so the reference does not perform it
  task automatic fill_error_atomic(input rvm_line_t line, input logic [1:0] sector,
                                   input bit sys_shared, input logic [RVM_SM_W-1:0] src);
    rvm_req_flit_t flit;
    rvm_l2_pending p;
    int            slot;
    slot = free_atomic_slot();
    while (slot < 0) begin
      @(posedge clk);
      slot = free_atomic_slot();
    end
    p                 = new();
    p.kind            = RVM_REQ_ATOMIC;
    p.line            = line;
    p.expect_old      = '0;
    p.expect_status   = RVM_ERR_DATA;
    p.bad             = '0;
    p.sent_cycle      = cycle;
    p.sys_shared      = 1'b0;
    p.write_responses = 0;
    reads[slot]       = p;
    if (!line_writes.exists(line)) line_writes[line] = 0;
    line_writes[line]++;
    flit            = '0;
    flit.kind       = RVM_REQ_ATOMIC;
    flit.src        = src;
    flit.id         = 6'(slot);
    flit.line       = line;
    flit.sector     = sector;
    flit.amo        = rvm_amo_e'($urandom_range(0, 9));
    flit.amo_wide   = 1'b1;
    flit.amo_valid  = 2'b11;
    flit.amo_word   = '{3'd2, 3'd6};
    flit.data       = random_data();
    flit.policy     = RVM_POL_NORMAL;
    flit.scope      = RVM_SCOPE_WG;
    flit.sys_shared = sys_shared;
    send(flit);
  endtask

  // waits a bounded time, then lifts every fault so that the phase can drain
  task automatic fill_error_wait(input string what);
    int unsigned start;
    bit          busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (reads[i]) if (reads[i] != null) busy = 1'b1;
      foreach (writes[i]) if (writes[i] != null) busy = 1'b1;
    end while (busy && cycle - start < FillErrorBound);
    checks++;
    if (busy) begin
      $display("error: fill error: %s not answered within %0d cycles", what, FillErrorBound);
      errors++;
      fill_error_lasting.delete();
      read_fault.delete();
      drain();
    end
  endtask

  task automatic fill_error_expect_reads(input string what, input int unsigned expected);
    checks++;
    if (fill_error_reads != expected) begin
      $display("error: fill error: %s read line %h %0d times, expected %0d", what, fill_error_line,
               fill_error_reads, expected);
      errors++;
    end
  endtask

  task automatic fill_error_phase();
    rvm_line_t  line;
    logic [1:0] sector;
    logic [1:0] fault;
    bit         sys_shared;
    rvm_event_e record;

    // Atomics from two SMs wait on one sector whose every beat fails, behind the miss of the first
    // atomic or of a load sent ahead of them. Each is answered with an error after the one read of
    // that miss, which makes one record. The atomics are not performed, and a later atomic to the
    // sector reads memory again.
    for (int round = 0; round < 8; round++) begin
      line       = line_in_set(FillErrorSet + round % 4, FillErrorTag + round);
      sector     = 2'(round);
      fault      = round % 4 < 2 ? 2'b01 : 2'b10;
      sys_shared = round % 2 == 1;
      record     = fault == 2'b01 ? RVM_EV_AXI_READ : RVM_EV_POISON_READ;
      fill_error_line  = line;
      fill_error_reads = 0;
      fill_error_lasting[line]         = '0;
      fill_error_lasting[line][sector] = fault;
      expect_record(record, sector_addr(line, sector), 1'b0);
      if (round >= 4) issue_read(line, 4'b1 << sector, RVM_POL_NORMAL, 4'b1 << sector, sys_shared);
      fill_error_atomic(line, sector, sys_shared, RVM_SM_W'(0));
      fill_error_atomic(line, sector, sys_shared, RVM_SM_W'(1));
      fill_error_wait($sformatf("atomics to a sector with a lasting fault %0d", fault));
      fill_error_expect_reads("atomics to a sector with a lasting fault", 1);
      fill_error_lasting.delete();
      read_fault.delete();
      check_records();

      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, sys_shared, RVM_SCOPE_WG, 1'b1);
      drain();
      random_atomic(line, sys_shared);
      issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'd2}, 256'd7, sys_shared);
      drain();
    end

    // a fault of one beat still ends the atomic that waited for it, and only that one
    for (int round = 0; round < 4; round++) begin
      line       = line_in_set(FillErrorSet + 4 + round, FillErrorTag);
      sector     = 2'(3 - round);
      fault      = round % 2 == 0 ? 2'b01 : 2'b10;
      sys_shared = round >= 2;
      record     = fault == 2'b01 ? RVM_EV_AXI_READ : RVM_EV_POISON_READ;
      fill_error_line  = line;
      fill_error_reads = 0;
      read_fault[line]         = '0;
      read_fault[line][sector] = fault;
      expect_record(record, sector_addr(line, sector), 1'b0);
      fill_error_atomic(line, sector, sys_shared, RVM_SM_W'(round % 2));
      fill_error_wait($sformatf("atomic to a sector with a fault of one beat %0d", fault));
      fill_error_expect_reads("atomic to a sector with a fault of one beat", 1);
      check_records();
      issue_atomic(line, sector, RVM_AMO_XOR, 1'b0, 2'b11, '{3'd1, 3'd4}, random_data(),
                   sys_shared);
      drain();
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, sys_shared, RVM_SCOPE_WG, 1'b1);
      drain();
    end
  endtask
