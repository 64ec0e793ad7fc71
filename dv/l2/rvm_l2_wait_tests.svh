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

  // An entry whose sectors have all arrived is not finished in a cycle after a command to it, so
  // stores that merge in every cycle would keep it from the picker. Requests are held once it has
  // been kept 16 cycles, the stores in flight still merge for up to three cycles, and the picker,
  // its drain and an install of the stager without a merge read then take at most KeptInstall.
  localparam int unsigned KeptStores = 1500;
  localparam int unsigned KeptRelease = 64;
  localparam int unsigned KeptInstall = 16;
  localparam int unsigned KeptBound = 16 + 3 + KeptInstall;

  bit          kept_watch;
  bit          kept_complete  [CFG.l2_mshrs];
  int unsigned kept_start     [CFG.l2_mshrs];
  int unsigned kept_max;
  int unsigned kept_installs;

  // cycles from the first cycle in which an entry misses no sector to the cycle it is installed
  always @(posedge clk) begin
    if (!rst_n || !kept_watch) begin
      foreach (kept_complete[m]) kept_complete[m] = 1'b0;
    end else begin
      for (int m = 0; m < CFG.l2_mshrs; m++) begin
        bit open;
        open = dut.u_mshr.u_table.valid[m] && !dut.u_mshr.u_table.installed[m];
        if (open && dut.u_mshr.u_table.missing[m]) begin
          kept_complete[m] = 1'b0;
        end else if (open && !kept_complete[m]) begin
          kept_complete[m] = 1'b1;
          kept_start[m]    = cycle;
        end else if (!open && kept_complete[m]) begin
          kept_complete[m] = 1'b0;
          kept_installs++;
          if (cycle - kept_start[m] > kept_max) kept_max = cycle - kept_start[m];
        end
      end
    end
  end

  // A load of one sector misses while the read port is stopped, and full-sector stores to the
  // other three sectors of its line follow back to back. The port is opened after KeptRelease
  // stores, so the fill arrives while the stores still merge into the entry in every cycle.
  task automatic kept_stream_phase();
    rvm_line_t   hot;
    int unsigned start;

    hot           = line_in_set(9, StreamFirstTag + 500);
    kept_max      = 0;
    kept_installs = 0;
    read_interval = 1 << 30;
    kept_watch    = 1'b1;
    start         = cycle;
    issue_read(hot, 4'b0001, RVM_POL_NORMAL);
    fork
      for (int n = 0; n < KeptStores; n++) begin
        issue_write(hot, 2'(1 + n % 3), '1, random_data(), RVM_POL_NORMAL);
      end
      begin
        repeat (KeptRelease) @(posedge clk);
        read_interval = 0;
      end
    join
    drain();
    kept_watch = 1'b0;
    issue_read(hot, 4'hf, RVM_POL_NORMAL);
    drain();

    $display("kept stream: %0d stores in %0d cycles, %0d installs, longest wait from complete to installed %0d cycles, bound %0d",
             KeptStores, cycle - start, kept_installs, kept_max, KeptBound);
    checks++;
    if (kept_installs == 0 || kept_max > KeptBound) begin
      $display("error: kept stream: an entry waited %0d cycles from complete to installed, bound %0d",
               kept_max, KeptBound);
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

  // Uncached stores whose write responses are held take every write-back entry until one waits
  // in the replay queue. Each round then sends one more store and releases the oldest response as
  // that store reaches the request port, so the store is in the update stage in the cycle after
  // the release. The replay head takes the first entry released after a pass of its
  // own has found none free, so its wait spans at most two releases.
  localparam int unsigned WaitRounds = 120;
  localparam int unsigned WaitRoundCycles = 24;
  localparam int unsigned WaitReleaseBound = 2;

  bit          wait_attack;
  bit          wait_watch;
  int unsigned head_wait_run;
  int unsigned head_wait_releases;
  int unsigned head_wait_max;
  int unsigned head_release_max;
  int unsigned wait_rounds;

  assign bresp_release = wait_attack && req_valid && req.kind == RVM_REQ_WRITE
                       && req.policy == RVM_POL_UNCACHED;

  always @(posedge clk) begin
    if (!rst_n || !wait_watch || dut.replay_pop || dut.u_replay.fill_now == '0) begin
      head_wait_run      = 0;
      head_wait_releases = 0;
    end else begin
      head_wait_run++;
      if (dut.wb_released) head_wait_releases++;
      if (head_wait_run > head_wait_max) head_wait_max = head_wait_run;
      if (head_wait_releases > head_release_max) head_release_max = head_wait_releases;
    end
  end

  task automatic wbuf_wait_phase();
    int unsigned start;
    int unsigned next;

    start            = cycle;
    next             = 0;
    wait_rounds      = 0;
    head_wait_max    = 0;
    head_release_max = 0;
    bresp_hold       = 1'b1;
    wait_watch       = 1'b1;

    // uncached stores to new lines until one finds every entry taken and waits
    for (int n = 0; n < 4 * CFG.l2_wb_entries && dut.u_replay.fill_now == '0; n++, next++) begin
      issue_write(line_in_set(next % Sets, StreamFirstTag + 300 + next / Sets), 2'd0, '1,
                  random_data(), RVM_POL_UNCACHED);
      repeat (8) @(posedge clk);
    end
    if (dut.u_replay.fill_now == '0) begin
      $display("error: write-back entry wait: no store waited for an entry");
      errors++;
    end
    wait_attack = 1'b1;
    for (int round = 0; round < WaitRounds && cycle - start < Watchdog; round++, next++) begin
      repeat (WaitRoundCycles) @(posedge clk);
      // a head woken by its timer in the release cycle would issue ahead of the store
      while (dut.u_replay.fill_now != '0 && cycle - start < Watchdog
             && (dut.u_issue.replay_wake || dut.u_issue.wake_timer > 48)) begin
        @(posedge clk);
      end
      issue_write(line_in_set(next % Sets, StreamFirstTag + 300 + next / Sets), 2'd0, '1,
                  random_data(), RVM_POL_UNCACHED);
      wait_rounds++;
    end
    wait_attack = 1'b0;
    bresp_hold  = 1'b0;
    drain();
    wait_watch = 1'b0;

    $display("write-back entry wait: %0d rounds, longest replay head wait %0d cycles over %0d releases, bound %0d releases",
             wait_rounds, head_wait_max, head_release_max, WaitReleaseBound);
    checks++;
    if (wait_rounds != WaitRounds) begin
      $display("error: write-back entry wait: %0d of %0d rounds sent", wait_rounds, WaitRounds);
      errors++;
    end
    if (head_release_max > WaitReleaseBound) begin
      $display("error: write-back entry wait: the replay head waited over %0d releases, bound %0d",
               head_release_max, WaitReleaseBound);
      errors++;
    end
  endtask

  // The scrubber walks at the shortest interval while single-lane atomics to one word follow one
  // another back to back, so the way of their line is held in every cycle. A retried urgent read
  // holds requests until it moves on, so the scrubber leaves every sector within one urgent read
  // and a retry once the atomics in flight have left, taken here as two scrub read bounds.
  localparam int unsigned ScrubAtomics = 8000;
  localparam int unsigned ScrubSet = 2;
  localparam int unsigned ScrubStepBound = 2 * ReadBound;

  bit          scrub_stream_watch;
  int unsigned scrub_step_run;
  int unsigned scrub_step_max;

  always @(posedge clk) begin
    if (!rst_n || !scrub_stream_watch || dut.u_scrub.step || !dut.u_scrub.walking) begin
      scrub_step_run = 0;
    end else begin
      scrub_step_run++;
      if (scrub_step_run > scrub_step_max) scrub_step_max = scrub_step_run;
    end
  end

  task automatic atomic_scrub_phase();
    rvm_line_t   hot;
    int unsigned start;

    hot = line_in_set(ScrubSet, StreamFirstTag + 400);
    issue_read(hot, 4'hf, RVM_POL_NORMAL);
    drain();
    scrub_step_max = 0;
    scrub_interval = 16'd1;
    start = cycle;
    while (dut.u_scrub.issue_set != ScrubSet && cycle - start < Watchdog) @(posedge clk);
    scrub_stream_watch = 1'b1;
    start              = cycle;
    for (int n = 0; n < ScrubAtomics; n++) begin
      issue_atomic(hot, 2'd1, RVM_AMO_ADD, 1'b0, 2'b01, {3'd0, 3'd2}, 256'(n + 1));
    end
    drain();
    scrub_stream_watch = 1'b0;
    scrub_interval     = '0;

    $display("atomic scrub: %0d atomics in %0d cycles, longest scrubber stop %0d cycles, bound %0d",
             ScrubAtomics, cycle - start, scrub_step_max, ScrubStepBound);
    checks++;
    if (scrub_step_max > ScrubStepBound) begin
      $display("error: atomic scrub: the scrubber stayed %0d cycles at one sector, bound %0d",
               scrub_step_max, ScrubStepBound);
      errors++;
    end
  endtask
