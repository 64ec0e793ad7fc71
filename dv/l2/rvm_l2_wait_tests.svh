  // read issue order of the miss handler
  localparam int unsigned StreamInterval = 8;
  localparam int unsigned StreamReads = 2500;
  localparam int unsigned StreamFirstTag = 4000;

  // The port takes a read in one cycle of StreamInterval, and the table chooses the next read at
  // each acceptance. Every other entry is chosen at most once ahead of a waiting one, so no entry
  // waits longer than l2_mshrs acceptances.
  localparam int unsigned StreamBound = CFG.l2_mshrs * StreamInterval;

  bit          stream_watch;
  bit          issue_waiting   [CFG.l2_mshrs];
  int unsigned issue_wait_start[CFG.l2_mshrs];
  int unsigned issue_wait_max;
  int unsigned issue_wait_entry;
  int unsigned issue_waits;

  // cycles from the first cycle in which an entry needs a sector it has not requested to the
  // cycle in which the table has requested every sector it needs
  always @(posedge clk) begin
    if (!rst_n || !stream_watch) begin
      foreach (issue_waiting[m]) issue_waiting[m] = 1'b0;
    end else begin
      for (int m = 0; m < CFG.l2_mshrs; m++) begin
        bit pending;
        pending = dut.u_mshr.u_table.valid[m]
                && (dut.u_mshr.u_table.need[m] & ~dut.u_mshr.u_table.requested[m]) != '0;
        if (pending && !issue_waiting[m]) begin
          issue_waiting[m]    = 1'b1;
          issue_wait_start[m] = cycle;
        end else if (!pending && issue_waiting[m]) begin
          issue_waiting[m] = 1'b0;
          issue_waits++;
          if (cycle - issue_wait_start[m] > issue_wait_max) begin
            issue_wait_max   = cycle - issue_wait_start[m];
            issue_wait_entry = m;
          end
        end
      end
    end
  end

  // Full-line streaming loads of fresh lines, as many as the read identifiers allow, so that
  // every entry is taken and the lowest free entries are refilled at once.
  task automatic stream_phase();
    int unsigned start;

    read_interval    = StreamInterval;
    issue_wait_max   = 0;
    issue_wait_entry = 0;
    issue_waits      = 0;
    stream_watch     = 1'b1;
    start            = cycle;
    for (int n = 0; n < StreamReads; n++) begin
      issue_read(line_in_set(n % Sets, StreamFirstTag + n / Sets), 4'hf, RVM_POL_STREAM);
    end
    drain();
    stream_watch  = 1'b0;
    read_interval = 0;

    $display("stream: %0d loads in %0d cycles, %0d reads chosen, longest wait %0d cycles (entry %0d), bound %0d",
             StreamReads, cycle - start, issue_waits, issue_wait_max, issue_wait_entry,
             StreamBound);
    checks++;
    if (issue_waits < StreamReads || issue_wait_max > StreamBound) begin
      $display("error: stream: an entry waited %0d cycles for its read, bound %0d",
               issue_wait_max, StreamBound);
      errors++;
    end
  endtask

  // The stager reads a line only in a cycle without a merge read of the line buffer. Requests are
  // held once it has waited StageWait (16) cycles, so the read is made three cycles later: the
  // held issue cycle, the update stage without a merge and the merge read that does not follow.
  localparam int unsigned MergeStores = 1500;
  localparam int unsigned MergeLines = 4;
  localparam int unsigned MergeBound = 16 + 3;

  bit          merge_watch;
  int unsigned stage_read_run;
  int unsigned stage_read_max;

  always @(posedge clk) begin
    if (!rst_n || !merge_watch) begin
      stage_read_run = 0;
    end else begin
      if (dut.u_mshr.u_fill.stage_reading) stage_read_run++;
      else stage_read_run = 0;
      if (stage_read_run > stage_read_max) stage_read_max = stage_read_run;
    end
  end

  // A load of one line is read from memory while the port then takes no read, so the misses of
  // further lines keep waiting for theirs. Full-sector stores to the other sectors of those lines
  // follow back to back and merge into their entries while the first line's entry is staged.
  task automatic merge_stream_phase();
    rvm_line_t   staged;
    rvm_line_t   lines  [MergeLines];
    int unsigned reads_start;

    staged         = line_in_set(8, StreamFirstTag + 100);
    stage_read_max = 0;
    merge_watch    = 1'b1;
    reads_start    = memory_reads;
    issue_read(staged, 4'hf, RVM_POL_NORMAL);
    while (memory_reads == reads_start) @(posedge clk);
    read_interval = 1 << 30;
    for (int n = 0; n < MergeLines; n++) begin
      lines[n] = line_in_set(n, StreamFirstTag + 100);
      issue_read(lines[n], 4'b0001, RVM_POL_NORMAL);
    end
    for (int n = 0; n < MergeStores; n++) begin
      issue_write(lines[n % MergeLines], 2'(1 + (n / MergeLines) % 3), '1, random_data(),
                  RVM_POL_NORMAL);
    end
    read_interval = 0;
    drain();
    merge_watch = 1'b0;
    foreach (lines[n]) issue_read(lines[n], 4'hf, RVM_POL_NORMAL);
    drain();

    $display("merge stream: %0d stores, longest stager read %0d cycles, bound %0d", MergeStores,
             stage_read_max, MergeBound);
    checks++;
    if (stage_read_max > MergeBound) begin
      $display("error: merge stream: the stager waited %0d cycles for its read, bound %0d",
               stage_read_max, MergeBound);
      errors++;
    end
  endtask

  // A stream of single-lane atomics to one word keeps every issue cycle a bubble. Once an install
  // has waited 32 such cycles, followers are held, and the atomics already issued leave at most
  // five more bubbles before the cycle the install takes.
  localparam int unsigned BubbleAtomics = 1500;
  localparam int unsigned InstallBound = 32 + 5;

  bit          bubble_watch;
  int unsigned install_wait_run;
  int unsigned install_wait_max;
  int unsigned installs_seen;

  always @(posedge clk) begin
    if (!rst_n || !bubble_watch) begin
      install_wait_run = 0;
    end else begin
      if (dut.install_valid && !dut.a_install && !dut.u_issue.install_inflight) install_wait_run++;
      else install_wait_run = 0;
      if (install_wait_run > install_wait_max) install_wait_max = install_wait_run;
      if (dut.a_install) installs_seen++;
    end
  end

  task automatic atomic_stream_phase();
    rvm_line_t hot;
    rvm_line_t cold;
    int unsigned start;

    hot  = line_in_set(60, StreamFirstTag + 200);
    cold = line_in_set(61, StreamFirstTag + 200);
    issue_read(hot, 4'hf, RVM_POL_NORMAL);
    drain();
    install_wait_max = 0;
    installs_seen    = 0;
    bubble_watch     = 1'b1;
    start            = cycle;
    issue_read(cold, 4'hf, RVM_POL_NORMAL);
    for (int n = 0; n < BubbleAtomics; n++) begin
      issue_atomic(hot, 2'd2, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd4}, 256'(n + 1));
    end
    drain();
    bubble_watch = 1'b0;

    $display("atomic stream: %0d atomics in %0d cycles, %0d installs, longest install wait %0d cycles, bound %0d",
             BubbleAtomics, cycle - start, installs_seen, install_wait_max, InstallBound);
    checks++;
    if (installs_seen == 0 || install_wait_max > InstallBound) begin
      $display("error: atomic stream: an install waited %0d cycles behind atomics, bound %0d",
               install_wait_max, InstallBound);
      errors++;
    end
  endtask
