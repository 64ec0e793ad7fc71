  // write bursts as memory sees them, and the AW to B window of every line
  typedef struct {
    rvm_line_t    line;
    int unsigned  aw_cycle;
    logic [127:0] strobe;
    line_image_t  data;
    logic [3:0]   poison;
  } seen_burst_t;

  seen_burst_t     seen_bursts   [$];
  rvm_mem_wr_req_t seen_aw       [$];
  int unsigned     seen_aw_cycle [$];
  logic      [1:0] seen_beat;
  seen_burst_t     seen_current;
  rvm_line_t       entry_line    [16];
  bit              line_in_flight[rvm_line_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_aw.delete();
      seen_aw_cycle.delete();
      line_in_flight.delete();
      seen_beat = 2'd0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        if (line_in_flight.exists(wr_req.line) && line_in_flight[wr_req.line]) begin
          $display("error: AW of line %h before the B of its previous write", wr_req.line);
          errors++;
        end
        line_in_flight[wr_req.line] = 1'b1;
        entry_line[wr_req.entry]    = wr_req.line;
        seen_aw.push_back(wr_req);
        seen_aw_cycle.push_back(cycle);
      end
      if (wr_data_valid && wr_data_ready && seen_aw.size() != 0) begin
        logic [1:0] sector;
        if (seen_beat == 2'd0) begin
          seen_current          = '{default: '0};
          seen_current.line     = seen_aw[0].line;
          seen_current.aw_cycle = seen_aw_cycle[0];
        end
        sector                             = seen_aw[0].first + seen_beat;
        seen_current.data[256*sector+:256] = wr_data.data;
        seen_current.strobe[32*sector+:32] = wr_data.strb;
        seen_current.poison[sector]        = wr_data.poison;
        seen_beat                          = seen_beat + 2'd1;
        if (wr_data.last) begin
          seen_bursts.push_back(seen_current);
          seen_beat = 2'd0;
          void'(seen_aw.pop_front());
          void'(seen_aw_cycle.pop_front());
        end
      end
      if (wr_rsp_valid) line_in_flight[entry_line[wr_rsp.entry]] = 1'b0;
    end
  end

  // the AW of a watched line is held until the race point chosen by the test
  bit          aw_hold;
  logic        aw_release;
  bit          aw_race_armed;
  bit          race_update_armed;
  int          aw_race_offset;
  rvm_line_t   aw_race_line;
  logic        race_in_update;
  logic        race_in_update_last;
  logic        race_in_issue;
  int unsigned race_update_cycle;
  int unsigned race_accept_cycle;

  assign race_in_update = race_update_armed && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ
      && !dut.t_replay && dut.t_flit.kind == RVM_REQ_WRITE && dut.t_flit.line == aw_race_line;
  assign race_in_issue = aw_race_armed && dut.u_issue.a_new
      && dut.u_issue.in_flit.kind == RVM_REQ_WRITE && dut.u_issue.in_flit.line == aw_race_line;

  always_comb begin
    aw_release = 1'b0;
    if (aw_race_armed) begin
      if (aw_race_offset > 0) aw_release = race_in_issue;
      else if (aw_race_offset == 0) aw_release = race_in_update;
      else aw_release = race_in_update_last;
    end
  end

  always @(posedge clk) begin
    race_in_update_last <= rst_n && race_in_update;
    if (rst_n && race_in_update) begin
      race_update_cycle = cycle;
      race_update_armed = 1'b0;
    end
    if (rst_n && aw_race_armed && wr_req_valid && wr_req_ready && wr_req.line == aw_race_line) begin
      race_accept_cycle = cycle;
      aw_race_armed     = 1'b0;
      aw_hold           = 1'b0;
    end
  end

  // pass of a write in the update stage, by warp
  int unsigned write_update_cycle[48];

  always @(posedge clk) begin
    if (rst_n && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && !dut.t_replay
        && dut.t_flit.kind == RVM_REQ_WRITE) begin
      write_update_cycle[dut.t_flit.warp] = cycle;
    end
  end

  function automatic line_image_t sector_image(input logic [1:0] sector, input rvm_sector_data_t data);
    return line_image_t'(data) << (256 * sector);
  endfunction

  function automatic logic [127:0] sector_strobe(input logic [1:0] sector, input rvm_sector_be_t mask);
    return 128'(mask) << (32 * sector);
  endfunction

  // a burst must carry exactly the expected strobes and, under them, the expected bytes
  function automatic int bursts_of(input rvm_line_t line);
    int count;
    count = 0;
    foreach (seen_bursts[b]) if (seen_bursts[b].line == line) count++;
    return count;
  endfunction

  task automatic expect_burst(input int index, input rvm_line_t line, input logic [127:0] strobe,
                              input line_image_t data, input string what);
    int found;
    int count;
    found = -1;
    count = 0;
    foreach (seen_bursts[b]) begin
      if (seen_bursts[b].line == line) begin
        if (count == index) found = b;
        count++;
      end
    end
    if (found < 0) begin
      $display("error: %s: burst %0d of line %h not seen", what, index, line);
      errors++;
      return;
    end
    checks++;
    if (seen_bursts[found].strobe != strobe) begin
      $display("error: %s: burst %0d of line %h has strobes %h, expected %h", what, index, line,
               seen_bursts[found].strobe, strobe);
      errors++;
    end
    for (int b = 0; b < 128; b++) begin
      if (strobe[b] && seen_bursts[found].data[8*b+:8] != data[8*b+:8]) begin
        $display("error: %s: burst %0d byte %0d is %h, expected %h", what, index, b,
                 seen_bursts[found].data[8*b+:8], data[8*b+:8]);
        errors++;
        break;
      end
    end
  endtask

  function automatic line_image_t overlay(input line_image_t base, input logic [127:0] strobe,
                                          input line_image_t data);
    line_image_t result;
    result = base;
    for (int b = 0; b < 128; b++) if (strobe[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  // two system-shared stores to one sector whose second reaches the update stage a chosen number
  // of cycles after the first. Up to the end of the entry's open window the second merges and
  // one burst carries both, later it waits for the first burst's B and goes in a second burst
  localparam int unsigned OpenWindow = 16;

  int unsigned merge_close_hits[2];

  task automatic merge_close_race(input rvm_line_t line, input int unsigned distance);
    rvm_sector_be_t   first_mask;
    rvm_sector_be_t   second_mask;
    rvm_sector_data_t first_data;
    rvm_sector_data_t second_data;
    logic [127:0]     first_strobe;
    logic [127:0]     second_strobe;
    line_image_t      merged;
    int unsigned      sent;
    int unsigned      latency;
    int unsigned      first_update;
    int unsigned      seen;
    int               slot;
    first_mask  = 32'h00ff_ff0f;
    second_mask = 32'h0ff0_00ff;
    first_data  = random_data();
    second_data = random_data();
    seen_bursts.delete();
    sent = cycle;
    slot = free_write_slot();
    issue_write(line, 2'd1, first_mask, first_data, RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    while (write_update_cycle[slot] < sent) @(posedge clk);
    first_update = write_update_cycle[slot];
    latency = first_update - sent;
    while (cycle + latency < first_update + distance) @(posedge clk);
    slot = free_write_slot();
    sent = cycle;
    issue_write(line, 2'd1, second_mask, second_data, RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    drain();
    seen = write_update_cycle[slot] - first_update;
    if (seen != distance) begin
      $display("error: close race at %0d cycles reached %0d cycles", distance, seen);
      errors++;
    end
    first_strobe  = sector_strobe(2'd1, first_mask);
    second_strobe = sector_strobe(2'd1, second_mask);
    if (seen <= OpenWindow) begin
      merged = overlay(sector_image(2'd1, first_data), second_strobe, sector_image(2'd1, second_data));
      expect_burst(0, line, first_strobe | second_strobe, merged, "merge before the close");
      if (bursts_of(line) != 1) begin
        $display("error: merge before the close: %0d bursts", bursts_of(line));
        errors++;
      end
      merge_close_hits[0]++;
    end else begin
      expect_burst(0, line, first_strobe, sector_image(2'd1, first_data), "write after the close");
      expect_burst(1, line, second_strobe, sector_image(2'd1, second_data), "write after the close");
      merge_close_hits[1]++;
    end
    if (memory_line(line) != reference.get(line)) begin
      $display("error: close race at %0d cycles: memory differs from the reference", distance);
      errors++;
    end
  endtask

  // the second store reaches the update stage the cycle before, the cycle of, or the cycle after
  // the AW handshake of the first. The entry is closed by then, so the store waits for the B
  task automatic merge_aw_race(input rvm_line_t line, input int offset);
    rvm_sector_be_t   first_mask;
    rvm_sector_be_t   second_mask;
    rvm_sector_data_t first_data;
    rvm_sector_data_t second_data;
    first_mask  = rvm_sector_be_t'({$urandom}) | 32'h1;
    second_mask = rvm_sector_be_t'({$urandom}) | 32'h1;
    first_data  = random_data();
    second_data = random_data();
    seen_bursts.delete();
    aw_race_line   = line;
    aw_race_offset = offset;
    aw_hold        = 1'b1;
    issue_write(line, 2'd2, first_mask, first_data, RVM_POL_UNCACHED, RVM_ERR_NONE, 1'b1);
    while (!(wr_req_valid && wr_req.line == line)) @(posedge clk);
    aw_race_armed     = 1'b1;
    race_update_armed = 1'b1;
    issue_write(line, 2'd2, second_mask, second_data, RVM_POL_UNCACHED, RVM_ERR_NONE, 1'b1);
    drain();
    if (aw_hold || int'(race_update_cycle) - int'(race_accept_cycle) != offset) begin
      $display("error: AW race at offset %0d reached %0d", offset,
               int'(race_update_cycle) - int'(race_accept_cycle));
      errors++;
      aw_hold           = 1'b0;
      aw_race_armed     = 1'b0;
      race_update_armed = 1'b0;
    end
    expect_burst(0, line, sector_strobe(2'd2, first_mask), sector_image(2'd2, first_data),
                 "store at the AW handshake, first burst");
    expect_burst(1, line, sector_strobe(2'd2, second_mask), sector_image(2'd2, second_data),
                 "store at the AW handshake, second burst");
    if (bursts_of(line) != 2) begin
      $display("error: AW race at offset %0d: %0d bursts", offset, bursts_of(line));
      errors++;
    end
    if (memory_line(line) != reference.get(line)) begin
      $display("error: AW race at offset %0d: memory differs from the reference", offset);
      errors++;
    end
  endtask

  // back-to-back system-shared stores to three lines: fewer bursts than stores, and every line's
  // bursts together carry exactly the bytes that were stored
  int unsigned merge_count_bursts;
  int unsigned merge_count_stores;

  task automatic merge_count(input int unsigned first_tag);
    rvm_line_t    lines  [3];
    logic [127:0] stored [3];
    logic [127:0] carried[3];
    int unsigned  stores;
    int unsigned  bursts;
    seen_bursts.delete();
    foreach (lines[i]) begin
      lines[i]   = line_in_set(70 + i, first_tag);
      stored[i]  = '0;
      carried[i] = '0;
    end
    stores = 0;
    for (int n = 0; n < 30; n++) begin
      int unsigned    pick;
      logic     [1:0] sector;
      rvm_sector_be_t mask;
      pick   = n % 3;
      sector = 2'($urandom_range(0, 3));
      mask   = random_mask();
      stored[pick] |= sector_strobe(sector, mask);
      issue_write(lines[pick], sector, mask, random_data(), n % 2 == 0 ? RVM_POL_NORMAL
                                                                     : RVM_POL_UNCACHED,
                  RVM_ERR_NONE, 1'b1);
      stores++;
    end
    drain();
    bursts = 0;
    foreach (seen_bursts[b]) begin
      foreach (lines[i]) begin
        if (seen_bursts[b].line == lines[i]) begin
          carried[i] |= seen_bursts[b].strobe;
          bursts++;
        end
      end
    end
    checks++;
    if (bursts >= stores) begin
      $display("error: %0d system-shared stores went out in %0d bursts", stores, bursts);
      errors++;
    end
    foreach (lines[i]) begin
      if (carried[i] != stored[i] || memory_line(lines[i]) != reference.get(lines[i])) begin
        $display("error: line %h: strobes %h carried, %h stored, or memory differs", lines[i],
                 carried[i], stored[i]);
        errors++;
      end
    end
    merge_count_bursts = bursts;
    merge_count_stores = stores;
  endtask

  // a system-shared atomic right behind a full-sector store of its line joins the store's write,
  // once in another sector and once in the store's own sector
  task automatic merge_atomic(input rvm_line_t line, input logic [1:0] atomic_sector);
    logic [1:0][2:0]  word;
    rvm_sector_data_t operand;
    logic [127:0]     strobe;
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
    drain();
    seen_bursts.delete();
    word    = '{3'd0, 3'd2};
    operand = random_data();
    issue_write(line, 2'd0, '1, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    issue_atomic(line, atomic_sector, RVM_AMO_ADD, 1'b1, 2'b01, word, operand, 1'b1);
    drain();
    strobe = sector_strobe(2'd0, '1) | sector_strobe(atomic_sector, 32'h0000_ff00);
    expect_burst(0, line, strobe, reference.get(line), "atomic behind a store");
    if (bursts_of(line) != 1) begin
      $display("error: atomic behind a store of line %h: %0d bursts", line, bursts_of(line));
      errors++;
    end
    if (memory_line(line) != reference.get(line)) begin
      $display("error: atomic behind a store: memory differs from the reference");
      errors++;
    end
  endtask

  task automatic wbuf_merge_phase();
    for (int unsigned distance = OpenWindow - 2; distance <= OpenWindow + 2; distance++) begin
      merge_close_race(line_in_set(80, 1 + distance), distance);
    end
    if (merge_close_hits[0] == 0 || merge_close_hits[1] == 0) begin
      $display("error: close race met only one side of the window");
      errors++;
    end
    for (int offset = -1; offset <= 1; offset++) begin
      merge_aw_race(line_in_set(81, 2 + offset), offset);
    end
    merge_count(3);
    merge_atomic(line_in_set(82, 1), 2'd2);
    merge_atomic(line_in_set(82, 3), 2'd0);
    $display("write-back buffer merge: %0d system-shared stores in %0d bursts",
             merge_count_stores, merge_count_bursts);
  endtask

  // patrol scrubber under a saturated pipeline: every read is issued within UrgentWait cycles of
  // falling due plus the four-cycle spacing and at most five atomic bubbles
  localparam int unsigned UrgentWait = 64;
  localparam int unsigned ReadBound = 4 + UrgentWait + 5;

  int unsigned scrub_watch;
  int unsigned scrub_issues;
  int unsigned scrub_last_issue;
  int unsigned scrub_longest;
  int unsigned scrub_passes_busy;
  int unsigned scrub_preempted;
  int unsigned pipeline_busy;

  always @(posedge clk) begin
    if (rst_n && scrub_watch != 0) begin
      if (dut.t_valid) pipeline_busy++;
      if (dut.a_scrub) begin
        if (scrub_issues != 0 && cycle - scrub_last_issue > scrub_longest) begin
          scrub_longest = cycle - scrub_last_issue;
        end
        scrub_issues++;
        scrub_last_issue = cycle;
        if (dut.u_issue.in_valid) scrub_preempted++;
      end
    end
  end

  task automatic scrub_progress_phase();
    rvm_line_t   lines[8];
    int unsigned start;
    int unsigned window;
    foreach (lines[i]) begin
      lines[i] = line_in_set(90 + i % 4, 1 + i / 4);
      issue_read(lines[i], 4'hf, RVM_POL_NORMAL);
    end
    drain();
    window           = 20000;
    scrub_issues     = 0;
    scrub_longest    = 0;
    scrub_preempted  = 0;
    pipeline_busy    = 0;
    scrub_interval   = 16'd1;
    repeat (4) @(posedge clk);
    start       = cycle;
    scrub_watch = 1;
    for (int n = 0; cycle - start < window; n++) begin
      issue_read(lines[n % 8], rvm_sector_mask_t'(1) << (n % 4), RVM_POL_NORMAL);
    end
    scrub_watch    = 0;
    scrub_interval = '0;
    drain();
    checks++;
    if (pipeline_busy * 100 < window * 95 || scrub_preempted == 0) begin
      $display("error: scrub progress: pipeline busy %0d of %0d cycles, %0d reads preempted",
               pipeline_busy, window, scrub_preempted);
      errors++;
    end
    if (scrub_longest > ReadBound || scrub_issues < window / ReadBound) begin
      $display("error: scrub progress: %0d reads in %0d cycles, longest gap %0d, bound %0d",
               scrub_issues, window, scrub_longest, ReadBound);
      errors++;
    end
    $display("scrub under saturation: %0d reads in %0d cycles, longest gap %0d, %0d of %0d passes",
             scrub_issues, window, scrub_longest, scrub_issues, pipeline_busy);
  endtask
