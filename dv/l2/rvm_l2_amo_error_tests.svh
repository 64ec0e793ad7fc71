  // atomics whose sector read meets a double-bit error or poison
  bit            amo_error_on;
  int unsigned   amo_error_followers;
  int unsigned   amo_error_unsent;
  int unsigned   amo_error_refetched;
  int unsigned   amo_error_older;
  int unsigned   amo_error_evicted;
  int unsigned   amo_error_performed;
  int unsigned   amo_error_line_reads;
  int unsigned   amo_error_joined;
  bit            amo_error_behind;
  rvm_l2_pending amo_error_probe;
  logic [1:0]    amo_error_probe_sector;
  bit            amo_error_watch;
  rvm_line_t     amo_error_watch_line;
  logic [1:0]    amo_error_watch_sector;

  // atomics answered from a sector whose older result was never written
  typedef struct {
    rvm_line_t       line;
    logic [1:0]      sector;
    bit              wide;
    logic [1:0]      lanes;
    logic [1:0][2:0] word;
    int unsigned     first_version;
  } amo_error_op_t;
  amo_error_op_t amo_error_ops[int];

  always @(posedge clk) begin
    if (rst_n && amo_error_on) begin
      if (dut.amo_op_valid && !dut.r_stage.access) amo_error_followers++;
      if (dut.through_drop) amo_error_unsent++;
      if (amo_error_watch && rd_req_valid && rd_req_ready && rd_req.line == amo_error_watch_line)
        amo_error_line_reads++;
    end
  end

  // A clean sector must come back from memory without an error, because memory keeps its good
  // copy, also of a system-shared line whose atomic result was not written through.
  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp.kind == RVM_RSP_FILL && amo_error_probe != null
        && reads[rsp.id] == amo_error_probe && rsp.sector == amo_error_probe_sector) begin
      checks++;
      if (rsp.status == RVM_ERR_DATA) begin
        $display("error: atomic errors: clean sector %0d of line %h answered with a data error",
                 rsp.sector, amo_error_probe.line);
        errors++;
      end else begin
        amo_error_refetched++;
      end
    end
  end

  // a clean sector whose atomic met a double-bit error is never written to memory as poison.
  // sampled on the falling edge, where the burst and beat of the next handshake are settled
  always @(negedge clk) begin
    if (rst_n && amo_error_watch && wr_data_valid && wr_data_ready && wr_data.poison
        && write_burst.size() != 0 && write_burst[0].line == amo_error_watch_line
        && write_beat == amo_error_watch_sector) begin
      $display("error: atomic errors: clean sector %0d of line %h written back with poison",
               amo_error_watch_sector, amo_error_watch_line);
      errors++;
    end
  end

  // An atomic behind one whose result was not written may read the word unchanged or take it
  // from the unit updated, so each old value may be the word in any state of the round.
  function automatic bit amo_error_old_ok(input amo_error_op_t op, input logic [127:0] old);
    for (int k = 0; k < 2; k++) begin
      bit found;
      found = !op.lanes[k] && old[64*k+:64] == '0;
      for (int v = op.first_version; op.lanes[k] && v < reference.history[op.line].size(); v++) begin
        line_image_t state;
        logic [63:0] value;
        state = reference.history[op.line][v];
        value = op.wide ? state[256*op.sector+32*op.word[k]+:64]
                        : {32'h0, state[256*op.sector+32*op.word[k]+:32]};
        if (value == old[64*k+:64]) found = 1'b1;
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp.kind == RVM_RSP_ATOMIC && amo_error_ops.exists(int'(rsp.id))
        && reads[rsp.id] != null && rsp.status == RVM_ERR_DATA
        && rsp.data[127:0] != reads[rsp.id].expect_old
        && amo_error_old_ok(amo_error_ops[int'(rsp.id)], rsp.data[127:0])) begin
      reads[rsp.id].expect_old = rsp.data[127:0];
      amo_error_older++;
    end
  end

  // A follower that reaches a clean sector after it was dropped refetches it and is performed on
  // memory's copy. It is answered without an error, and its old value is again the word in some
  // state of the round, because every atomic of a round has the same operands.
  always @(negedge clk) begin
    if (rst_n && amo_error_watch && rsp_valid && rsp.kind == RVM_RSP_ATOMIC
        && amo_error_ops.exists(int'(rsp.id)) && reads[rsp.id] != null
        && rsp.status == RVM_ERR_NONE
        && amo_error_old_ok(amo_error_ops[int'(rsp.id)], rsp.data[127:0])) begin
      reads[rsp.id].expect_status = RVM_ERR_NONE;
      reads[rsp.id].expect_old    = rsp.data[127:0];
      amo_error_performed++;
    end
  end

  // an atomic right behind the load that is answered with a data error read the sector itself
  always @(negedge clk) begin
    if (rst_n && amo_error_behind && rsp_valid && rsp.kind == RVM_RSP_ATOMIC
        && amo_error_ops.exists(int'(rsp.id)) && rsp.status == RVM_ERR_DATA) begin
      amo_error_joined++;
    end
  end

  task automatic amo_error_expect(input string what, input int unsigned hits);
    checks++;
    if (hits == 0) begin
      $display("error: atomic errors: no case of %s", what);
      errors++;
    end
  endtask

  // a record that only some orders of the traffic make
  task automatic amo_error_forget(input rvm_event_e event_type, input rvm_addr_t addr);
    foreach (expected_records[i]) begin
      if (expected_records[i].event_type == event_type && expected_records[i].addr == addr) begin
        expected_records.delete(i);
        return;
      end
    end
  endtask

  // first 32-bit word of the low half of a sector whose value and sum with 1.0 are normal
  function automatic int amo_error_fp_word(input rvm_line_t line, input logic [1:0] sector);
    line_image_t image;
    image = reference.get(line);
    for (int w = 0; w < 4; w++) begin
      logic [7:0] exponent;
      exponent = image[256*sector+32*w+23+:8];
      if (exponent >= 8'h10 && exponent <= 8'hf0) return w;
    end
    return -1;
  endfunction

  // Every round brings a line in clean, dirties the sector or not, flips two bits of one 64-bit
  // word the atomics leave alone and sends an atomic, in some rounds with two more right behind
  // it. Every atomic is answered with a data error, except a follower that finds a clean sector
  // already dropped and read again from memory. A dirty sector must then read as poisoned.
  // A clean sector must be read again from memory without an error, and the line is then pushed
  // out of its set to show that the sector is not written back with poison, nor written through
  // with poison on a system-shared line. No flipped byte may be returned as good data.
  task automatic amo_error_round(input int unsigned round, input int unsigned kind,
                                 input int unsigned variant, input int unsigned followers);
    rvm_line_t        line;
    logic [1:0]       sector;
    int unsigned      flipped;
    int unsigned      start_version;
    bit               sys_line;
    bit               dirty;
    rvm_amo_e         op;
    bit               wide;
    logic [1:0]       lanes;
    logic [1:0][2:0]  word;
    rvm_sector_data_t data;
    int               fp_word;

    sys_line = kind == 2;
    dirty    = kind == 1;
    sector   = 2'(round % 4);
    flipped  = 2 + round % 2;
    line     = line_in_set(124 + round % 2, 1 + round / 2);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, sys_line, RVM_SCOPE_DEV);
    drain();
    if (dirty) begin
      issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
      drain();
    end

    data = random_data();
    unique case (variant)
      0: begin
        op    = RVM_AMO_ADD;
        wide  = 1'b1;
        lanes = 2'b01;
        word  = '{3'd0, 3'd0};
      end
      1: begin
        op    = RVM_AMO_XOR;
        wide  = 1'b0;
        lanes = 2'b11;
        word  = '{3'd1, 3'd2};
      end
      2: begin
        fp_word = amo_error_fp_word(line, sector);
        if (fp_word < 0) begin
          // a clean word that is no normal number takes a 32-bit add instead
          op   = RVM_AMO_ADD;
          fp_word = 3;
        end else begin
          op = RVM_AMO_FADD;
        end
        wide  = 1'b0;
        lanes = 2'b01;
        word  = '{3'd0, 3'(fp_word)};
        data  = 256'h3f80_0000;
      end
      default: begin
        line_image_t image;
        image = reference.get(line);
        op    = RVM_AMO_CAS;
        wide  = 1'b1;
        lanes = 2'b11;
        word  = '{3'd2, 3'd0};
        data[64+:64] = image[256*sector+:64];
      end
    endcase

    flip_data(line, sector, 64 * flipped + 3 + round);
    flip_data(line, sector, 64 * flipped + 40 + round);
    for (int n = 0; n <= followers; n++) begin
      expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);
    end

    amo_error_watch_line   = line;
    amo_error_watch_sector = sector;
    amo_error_watch        = !dirty;
    amo_error_line_reads   = 0;

    start_version = reference.version(line);
    issue_atomic(line, sector, op, wide, lanes, word, data, sys_line, RVM_ERR_DATA);
    for (int n = 0; n < followers; n++) begin
      amo_error_op_t watch;
      watch.line          = line;
      watch.sector        = sector;
      watch.wide          = wide;
      watch.lanes         = lanes;
      watch.word          = word;
      watch.first_version = start_version;
      amo_error_ops[free_atomic_slot()] = watch;
      issue_atomic(line, sector, op, wide, lanes, word, data, sys_line, RVM_ERR_DATA);
    end
    drain();
    amo_error_ops.delete();
    repeat (40) @(posedge clk);

    // the followers that take the sector from the unit make no record
    begin
      int unsigned left;
      left = 0;
      foreach (expected_records[i]) begin
        if (expected_records[i].event_type == RVM_EV_ECC_DOUBLE) left++;
      end
      checks++;
      if (left > followers) begin
        $display("error: atomic errors: no double-bit record for line %h sector %0d", line,
                 sector);
        errors++;
      end
      for (int n = 0; n < followers; n++) begin
        amo_error_forget(RVM_EV_ECC_DOUBLE, sector_addr(line, sector));
      end
    end

    // probe every sector, the flipped one against any state from before the atomics on
    issue_read(line, 4'hf, RVM_POL_NORMAL, dirty ? rvm_sector_mask_t'(1) << sector : '0);
    for (int i = 0; i < 32; i++) begin
      if (reads[i] != null && reads[i].line == line && reads[i].kind == RVM_REQ_READ) begin
        reads[i].first_version = start_version;
        if (!dirty) begin
          amo_error_probe_sector = sector;
          amo_error_probe        = reads[i];
        end
      end
    end
    drain();
    amo_error_probe = null;
    repeat (40) @(posedge clk);
    if (amo_error_watch) begin
      checks++;
      if (amo_error_line_reads == 0) begin
        $display("error: atomic errors: clean sector %0d of line %h not read again from memory",
                 sector, line);
        errors++;
      end
    end

    // loads of other lines of the set push the line out
    if (amo_error_watch) begin
      for (int w = 0; w < CFG.l2_ways; w++) begin
        issue_read(line_in_set(124 + round % 2, 200 + CFG.l2_ways * round + w), 4'hf,
                   RVM_POL_NORMAL);
      end
      drain();
      repeat (300) @(posedge clk);
      checks++;
      if (way_of(line) < 0) begin
        amo_error_evicted++;
      end else begin
        $display("error: atomic errors: line %h still present after loads of one line per way",
                 line);
        errors++;
      end
    end
    amo_error_watch = 1'b0;
    check_records();

    // a full-sector store clears the sector for the later phases
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, sys_line);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, sys_line, RVM_SCOPE_DEV, 1'b1);
    drain();
    check_records();
  endtask

  // An atomic to a sector that a load has already found poisoned is answered with a data error
  // and leaves the sector poisoned.
  task automatic amo_error_poisoned(input int unsigned round);
    rvm_line_t  line;
    logic [1:0] sector;
    sector = 2'(round % 4);
    line   = line_in_set(124 + round % 2, 1 + round / 2);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
    drain();
    flip_data(line, sector, 130 + round);
    flip_data(line, sector, 150 + round);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);
    issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL,
               rvm_sector_mask_t'(1) << sector);
    drain();
    repeat (40) @(posedge clk);
    check_records();
    issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, '{3'd0, 3'd0}, 256'd5, 1'b0,
                 RVM_ERR_DATA);
    issue_atomic(line, sector, RVM_AMO_OR, 1'b0, 2'b11, '{3'd1, 3'd3}, random_data(), 1'b0,
                 RVM_ERR_DATA);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, rvm_sector_mask_t'(1) << sector);
    drain();
    check_records();
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    check_records();
  endtask

  // A load finds the double-bit error of a clean sector one pass before an atomic reads it, so
  // the load's correction holds the lock when the atomic's read asks for one. The sector must
  // still end invalid and be read again from memory without an error. An atomic that is held
  // back behind the correction is performed on that copy instead.
  task automatic amo_error_behind_load(input int unsigned round);
    rvm_line_t       line;
    logic [1:0]      sector;
    logic [1:0][2:0] word;
    amo_error_op_t   watch;
    int unsigned     start_version;

    sector = 2'(round % 4);
    line   = line_in_set(124 + round % 2, 1 + round / 2);
    word   = '{3'd0, 3'd0};
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(line, sector, 197 + round % 4);
    flip_data(line, sector, 232 + round % 4);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, sector), 1'b0);

    amo_error_watch_line   = line;
    amo_error_watch_sector = sector;
    amo_error_watch        = 1'b1;
    amo_error_behind       = 1'b1;
    amo_error_line_reads   = 0;
    start_version          = reference.version(line);
    issue_read(line, rvm_sector_mask_t'(1) << sector, RVM_POL_NORMAL,
               rvm_sector_mask_t'(1) << sector);
    watch.line          = line;
    watch.sector        = sector;
    watch.wide          = 1'b1;
    watch.lanes         = 2'b01;
    watch.word          = word;
    watch.first_version = start_version;
    amo_error_ops[free_atomic_slot()] = watch;
    issue_atomic(line, sector, RVM_AMO_ADD, 1'b1, 2'b01, word, 256'd3, 1'b0, RVM_ERR_DATA);
    drain();
    amo_error_ops.delete();
    amo_error_behind = 1'b0;
    repeat (40) @(posedge clk);

    // the atomic logs no record when it was held back
    amo_error_forget(RVM_EV_ECC_DOUBLE, sector_addr(line, sector));
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    for (int i = 0; i < 32; i++) begin
      if (reads[i] != null && reads[i].line == line && reads[i].kind == RVM_REQ_READ) begin
        reads[i].first_version = start_version;
        amo_error_probe_sector = sector;
        amo_error_probe        = reads[i];
      end
    end
    drain();
    amo_error_probe = null;
    repeat (40) @(posedge clk);
    checks++;
    if (amo_error_line_reads == 0) begin
      $display("error: atomic errors: clean sector %0d of line %h not read again from memory",
               sector, line);
      errors++;
    end
    amo_error_watch = 1'b0;
    check_records();

    // a full-sector store clears the sector for the later phases
    issue_write(line, sector, '1, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    check_records();
  endtask

  task automatic amo_error_phase();
    amo_error_followers = 0;
    amo_error_unsent    = 0;
    amo_error_refetched = 0;
    amo_error_older     = 0;
    amo_error_evicted   = 0;
    amo_error_performed = 0;
    amo_error_joined    = 0;
    amo_error_on        = 1'b1;
    for (int round = 0; round < 24; round++) begin
      automatic int unsigned kind = round % 3;
      automatic int unsigned variant = (round / 3) % 4;
      automatic int unsigned followers = kind != 2 && round >= 12 ? 2 : 0;
      amo_error_round(round, kind, variant, followers);
    end
    for (int round = 28; round < 32; round++) amo_error_behind_load(round);
    amo_error_on = 1'b0;
    for (int round = 24; round < 28; round++) amo_error_poisoned(round);
    amo_error_expect("an atomic that took its sector from the unit", amo_error_followers);
    amo_error_expect("a system-shared atomic result left out of its write", amo_error_unsent);
    amo_error_expect("a clean sector read again from memory", amo_error_refetched);
    amo_error_expect("a line pushed out after a clean sector's atomic error", amo_error_evicted);
    amo_error_expect("an atomic that read the sector right behind a load's error",
                     amo_error_joined);
    $display("atomic errors: %0d followers, %0d old values of an unwritten word, %0d system-shared results left out of their writes, %0d clean sectors read again, %0d lines pushed out, %0d followers performed on a refetched sector, %0d atomics that read the sector right behind a load's error",
             amo_error_followers, amo_error_older, amo_error_unsent, amo_error_refetched,
             amo_error_evicted, amo_error_performed, amo_error_joined);
  endtask
