  // A head that has gone back for want of an entry keeps the entries of that kind from new
  // requests until its next pass, and every release wakes it. Only a release ahead of its first
  // such pass can go to a new request, so it takes an entry within two releases of the kind.
  localparam int unsigned KindReleaseBound = 2;
  localparam int unsigned KindFirstTag = 5000;
  localparam int unsigned KindInterval = 8;
  localparam int unsigned MshrStores = 600;
  localparam int unsigned LockStores = 600;
  localparam int unsigned LockLines = 16;

  bit          kind_watch;
  bit          watch_mshr;
  bit          watch_wb;
  bit          watch_lock;
  int unsigned kind_wait_run;
  int unsigned kind_wait_max;
  int unsigned kind_release_run;
  int unsigned kind_release_max;
  int unsigned kind_reserved;

  // releases of the watched kinds while one head waits, and head passes that went back while no
  // entry of a watched kind was free
  always @(posedge clk) begin
    if (!rst_n || !kind_watch || dut.replay_pop || dut.u_replay.fill_now == '0) begin
      kind_wait_run    = 0;
      kind_release_run = 0;
    end else begin
      kind_wait_run++;
      if (watch_mshr && dut.mshr_released) kind_release_run++;
      if (watch_wb && dut.wb_released) kind_release_run++;
      if (watch_lock && dut.lock_released) kind_release_run++;
      if (kind_wait_run > kind_wait_max) kind_wait_max = kind_wait_run;
      if (kind_release_run > kind_release_max) kind_release_max = kind_release_run;
    end
    if (rst_n && kind_watch && dut.u_update.replay_head_issued && !dut.replay_squash
        && dut.do_replay && ((watch_mshr && !dut.mshr_free) || (watch_wb && !dut.wb_free)
        || (watch_lock && !dut.lock_free_valid))) begin
      kind_reserved++;
    end
  end

  task automatic kind_watch_start(input bit mshr, input bit wb, input bit lock);
    watch_mshr       = mshr;
    watch_wb         = wb;
    watch_lock       = lock;
    kind_wait_max    = 0;
    kind_release_max = 0;
    kind_reserved    = 0;
    kind_watch       = 1'b1;
  endtask

  task automatic kind_check(input string what, input int unsigned bound);
    kind_watch = 1'b0;
    $display("%s: %0d passes of a waiting head, longest head wait %0d cycles over %0d releases, bound %0d releases",
             what, kind_reserved, kind_wait_max, kind_release_max, bound);
    checks++;
    if (kind_reserved == 0) begin
      $display("error: %s: no replay head waited for an entry", what);
      errors++;
    end
    if (kind_release_max > bound) begin
      $display("error: %s: the replay head waited over %0d releases, bound %0d", what,
               kind_release_max, bound);
      errors++;
    end
  endtask

  // The read port is stopped with every miss entry taken, and one partial store miss waits for an
  // entry. Each round lets one read through and sends another partial store miss so that it is in
  // the update stage in the cycle after the entry is released. The delay from the read's beat to
  // the release is measured once before the rounds, with the pipeline as idle as in them, and the
  // store is sent MshrLead cycles ahead of the release.
  localparam int unsigned MshrRounds = 60;
  localparam int unsigned MshrLead = 2;

  int unsigned mshr_next;

  task automatic wait_release(input bit wb);
    int unsigned start;
    start = cycle;
    while (!(wb ? dut.wb_released : dut.mshr_released) && cycle - start < 1000) @(posedge clk);
  endtask

  task automatic mshr_filler();
    issue_write(line_in_set(mshr_next % Sets, KindFirstTag + mshr_next / Sets), 2'(mshr_next % 4),
                partial_mask(), random_data(), RVM_POL_NORMAL);
    mshr_next++;
  endtask

  // one read of the held misses, returning the cycle of its beat
  task automatic read_pulse(output int unsigned beat);
    int unsigned start;
    read_interval = cycle + 2;
    repeat (4) @(posedge clk);
    read_interval = 1 << 30;
    start = cycle;
    while (!rd_rsp_valid && cycle - start < 1000) @(posedge clk);
    beat = cycle;
  endtask

  task automatic mshr_kind_phase();
    int unsigned beat;
    int unsigned delay;
    int unsigned rounds;

    mshr_next     = 0;
    read_interval = 1 << 30;
    while (dut.mshr_free) begin
      mshr_filler();
      repeat (8) @(posedge clk);
    end
    read_pulse(beat);
    wait_release(1'b0);
    delay = cycle - beat;
    mshr_filler();
    repeat (20) @(posedge clk);
    if (dut.mshr_free || dut.u_replay.fill_now != '0) begin
      $display("error: miss entry wait: the table is not full with no request waiting");
      errors++;
    end

    kind_watch_start(1'b1, 1'b0, 1'b0);
    mshr_filler();
    repeat (100) @(posedge clk);
    rounds = 0;
    for (int round = 0; round < MshrRounds; round++) begin
      read_pulse(beat);
      while (cycle - beat + MshrLead < delay) @(posedge clk);
      mshr_filler();
      wait_release(1'b0);
      repeat (40) @(posedge clk);
      rounds++;
    end
    read_interval = 0;
    drain();
    $display("miss entry wait: %0d rounds, release %0d cycles after the beat", rounds, delay);
    kind_check("miss entry wait", KindReleaseBound);
  endtask

  // Six refill locks wait for misses that the stopped read port holds, so one lock is left to the
  // update stage beside the kept one. Partial stores to resident lines then take turns at it.
  task automatic lock_kind_phase();
    rvm_line_t held[3];
    rvm_line_t lines[LockLines];

    foreach (held[i]) held[i] = line_in_set(100 + i, KindFirstTag + 10);
    foreach (lines[i]) lines[i] = line_in_set(104 + i, KindFirstTag + 10);
    foreach (held[i]) issue_read(held[i], 4'b0011, RVM_POL_NORMAL);
    foreach (lines[i]) issue_read(lines[i], 4'hf, RVM_POL_NORMAL);
    drain();
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        flip_data(held[i], s, 30 + s);
        flip_data(held[i], s, 40 + s);
        expect_record(RVM_EV_ECC_DOUBLE, sector_addr(held[i], s), 1'b0);
      end
    end
    read_interval = 1 << 30;
    foreach (held[i]) issue_read(held[i], 4'b1000, RVM_POL_NORMAL);
    repeat (20) @(posedge clk);
    foreach (held[i]) begin
      for (int s = 0; s < 2; s++) begin
        issue_write(held[i], 2'(s), partial_mask(), random_data(), RVM_POL_NORMAL);
      end
    end
    wait_locks(6);

    kind_watch_start(1'b0, 1'b0, 1'b1);
    for (int n = 0; n < LockStores; n++) begin
      issue_write(lines[n % LockLines], 2'((n / LockLines) % 4), partial_mask(), random_data(),
                  RVM_POL_NORMAL);
    end
    while (dut.u_replay.fill_now != '0) @(posedge clk);
    kind_check("lock wait", KindReleaseBound);
    read_interval = 0;
    drain();
    check_records();
    foreach (held[i]) issue_read(held[i], 4'hf, RVM_POL_NORMAL);
    drain();
  endtask

  // A load miss whose victim is dirty needs a miss entry and a write-back entry at once. Both are
  // taken, and each round frees one of them and sends a new request for it after the head's pass.
  // The head keeps every kind that it found taken since it became the head, and both kinds are
  // taken at its first pass, so it leaves the queue within KindReleaseBound rounds. Releases are not
  // counted here, because a round's read can free several miss entries while the head waits for
  // the write-back entry.
  localparam int unsigned PairRounds = 12;
  localparam int unsigned PairSet = 40;

  bit          pair_watch;
  int unsigned pair_round;
  int unsigned pair_left_round;

  // the round in which the head, the only entry of the queue when the rounds start, leaves it
  always @(posedge clk) begin
    if (rst_n && pair_watch && dut.replay_pop && pair_left_round == 0) pair_left_round = pair_round;
  end

  function automatic bit set_dirty(input int unsigned set);
    for (int w = 0; w < CFG.l2_ways; w++) begin
      logic [EntryW-1:0] entry;
      entry = dut.u_tag.u_ram.memory[set][TagCodeW*w+:EntryW];
      if ((entry[3:0] & entry[7:4]) == '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic head_pass();
    int unsigned start;
    start = cycle;
    @(posedge clk);
    while (!(dut.u_update.replay_head_issued && !dut.replay_squash) && cycle - start < 500) begin
      @(posedge clk);
    end
  endtask

  task automatic pair_kind_phase();
    rvm_line_t   head;
    rvm_line_t   present;
    int unsigned next;
    int unsigned rounds;

    next = 0;
    for (int n = 0; n < 4 * CFG.l2_ways && !set_dirty(PairSet); n++) begin
      issue_write(line_in_set(PairSet, KindFirstTag + 20 + n), 2'd0, '1, random_data(),
                  RVM_POL_NORMAL);
      drain();
    end
    present = line_in_set(PairSet, KindFirstTag + 20);
    if (!set_dirty(PairSet) || way_of(present) < 0) begin
      $display("error: entry pair wait: set %0d is not full of dirty lines", PairSet);
      errors++;
      return;
    end

    // miss entries, then write-back entries, all taken and held
    read_interval = 1 << 30;
    while (dut.mshr_free) begin
      issue_write(line_in_set(next % 32, KindFirstTag + 40 + next / 32), 2'd1, 32'h0000_00ff,
                  random_data(), RVM_POL_NORMAL);
      next++;
      repeat (8) @(posedge clk);
    end
    bresp_hold = 1'b1;
    while (dut.wb_free) begin
      issue_write(line_in_set(next % 32, KindFirstTag + 40 + next / 32), 2'd0, '1,
                  random_data(), RVM_POL_UNCACHED);
      next++;
      repeat (24) @(posedge clk);
    end
    if (dut.u_replay.fill_now != '0) begin
      $display("error: entry pair wait: a request waits before the load");
      errors++;
    end

    head = line_in_set(PairSet, KindFirstTag + 39);
    kind_watch_start(1'b1, 1'b1, 1'b0);
    issue_read(head, 4'b0001, RVM_POL_NORMAL);
    repeat (100) @(posedge clk);

    rounds          = 0;
    pair_left_round = 0;
    pair_watch      = 1'b1;
    for (int round = 0; round < PairRounds && dut.u_replay.fill_now != '0; round++) begin
      pair_round = round + 1;
      // one read of the held misses, then an uncached load for the entry it frees
      read_interval = cycle + 2;
      repeat (4) @(posedge clk);
      read_interval = 1 << 30;
      wait_release(1'b0);
      head_pass();
      if (dut.u_replay.fill_now == '0) break;
      issue_read(line_in_set(next % 32, KindFirstTag + 40 + next / 32), 4'b0001,
                 RVM_POL_UNCACHED);
      next++;
      repeat (20) @(posedge clk);

      // one held write response, then an uncached store for the entry it frees
      wait_attack = 1'b1;
      issue_write(present, 2'd0, '1, random_data(), RVM_POL_UNCACHED);
      @(posedge clk);
      wait_attack = 1'b0;
      wait_release(1'b1);
      head_pass();
      if (dut.u_replay.fill_now == '0) break;
      issue_write(line_in_set(next % 32, KindFirstTag + 40 + next / 32), 2'd0, '1,
                  random_data(), RVM_POL_UNCACHED);
      next++;
      repeat (20) @(posedge clk);
      rounds++;
    end
    bresp_hold    = 1'b0;
    read_interval = 0;
    drain();
    pair_watch = 1'b0;
    kind_watch = 1'b0;
    $display("entry pair wait: %0d rounds, %0d passes of a waiting head, the head left in round %0d, bound %0d",
             rounds, kind_reserved, pair_left_round, KindReleaseBound);
    checks++;
    if (kind_reserved == 0) begin
      $display("error: entry pair wait: no replay head waited for an entry");
      errors++;
    end
    if (pair_left_round == 0 || pair_left_round > KindReleaseBound) begin
      $display("error: entry pair wait: the replay head left in round %0d, bound %0d",
               pair_left_round, KindReleaseBound);
      errors++;
    end
  endtask

  // A partial store's read finds a fresh double-bit error in a clean sector while the line has a
  // miss, so its refill lock holds the way until the fill. The scrubber becomes urgent at that way
  // and holds requests, and the read port opens for good in the cycle the hold starts. The hold then
  // lasts for the fill under the memory model and the steps that follow it:
  //   the read port takes the only read within ScrubPortWait cycles
  //   the beat is due read_latency + 16 cycles later and answered one cycle after that
  //   the stager reads the line within StageBound cycles, and the install pass takes two
  //   the released miss entry wakes the lock, whose pass takes a miss entry and ends in two
  //   the urgent read follows its spacing, and moves the scrubber on within six more
  localparam int unsigned ScrubHoldSet = 1;
  localparam int unsigned ScrubPortWait = 8;
  localparam int unsigned StageBound = 16 + 3;
  localparam int unsigned ScrubHoldSteps = ScrubPortWait + 16 + 1 + StageBound + 2 + 2 + 3 + 6;

  bit          scrub_hold_watch;
  int unsigned scrub_hold_run;
  int unsigned scrub_hold_max;
  int unsigned scrub_holds;

  always @(posedge clk) begin
    if (!rst_n || !scrub_hold_watch) begin
      scrub_hold_run = 0;
    end else if (dut.scrub_request_hold) begin
      if (scrub_hold_run == 0) scrub_holds++;
      scrub_hold_run++;
      if (scrub_hold_run > scrub_hold_max) scrub_hold_max = scrub_hold_run;
    end else begin
      scrub_hold_run = 0;
    end
  end

  task automatic scrub_hold_phase(input int unsigned latency, input int unsigned tag);
    rvm_line_t   line;
    int unsigned start;
    int unsigned bound;
    int unsigned latency_before;

    latency_before = read_latency;
    read_latency   = latency;
    line = line_in_set(ScrubHoldSet, KindFirstTag + tag);
    issue_read(line, 4'b0011, RVM_POL_NORMAL);
    drain();
    flip_data(line, 1, 30);
    flip_data(line, 1, 40);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(line, 1), 1'b0);
    read_interval = 1 << 30;
    issue_read(line, 4'b1000, RVM_POL_NORMAL);
    repeat (20) @(posedge clk);
    issue_write(line, 2'd1, partial_mask(), random_data(), RVM_POL_NORMAL);
    wait_locks(1);
    repeat (40) @(posedge clk);

    scrub_hold_max   = 0;
    scrub_holds      = 0;
    scrub_hold_watch = 1'b1;
    scrub_interval   = 16'd1;
    start            = cycle;
    while (!dut.scrub_request_hold && cycle - start < Watchdog) @(posedge clk);
    read_interval = 1;
    while (dut.scrub_request_hold && cycle - start < Watchdog) @(posedge clk);
    repeat (100) @(posedge clk);
    scrub_hold_watch = 1'b0;
    scrub_interval   = '0;
    read_interval    = 0;
    drain();
    check_records();
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();

    bound        = read_latency + ScrubHoldSteps;
    read_latency = latency_before;
    $display("urgent scrub hold, read latency %0d to %0d: %0d holds, longest %0d cycles, bound %0d",
             latency, latency + 16, scrub_holds, scrub_hold_max, bound);
    checks++;
    if (scrub_holds == 0) begin
      $display("error: urgent scrub hold: the scrubber never held requests");
      errors++;
    end
    if (scrub_hold_max > bound) begin
      $display("error: urgent scrub hold: requests were held %0d cycles, bound %0d",
               scrub_hold_max, bound);
      errors++;
    end
  endtask

  task automatic replay_wait_phase();
    mshr_kind_phase();
    lock_kind_phase();
    pair_kind_phase();
    // the memory model adds up to 16 cycles, so the two runs cover 144 to 176 cycles
    scrub_hold_phase(144, 60);
    scrub_hold_phase(160, 61);
  endtask
