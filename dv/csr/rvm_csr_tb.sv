module rvm_csr_tb
  import rvm_pkg::*;
#(
    parameter bit Small = 1'b0
);

  localparam rvm_cfg_t CFG = Small ? RVM_CFG_SMALL : RVM_CFG_DEFAULT;
  localparam int unsigned Sms = CFG.num_sms;
  localparam int unsigned Slices = CFG.num_slices;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned Sources = Sms + Slices;
  localparam int unsigned LostW = $clog2(Sources * 3 + 1);
  localparam int unsigned Counters = 15;
  localparam int unsigned History = 200000;
  localparam int unsigned Watchdog = History - 100;

  // register offsets and fields as the specification gives them
  localparam logic [11:0] RegApertureBase = 12'h010;
  localparam logic [11:0] RegApertureLimit = 12'h014;
  localparam logic [11:0] RegHash = 12'h018;
  localparam logic [11:0] RegModePending = 12'h01C;
  localparam logic [11:0] RegCarve = 12'h040;
  localparam logic [11:0] RegErrStatus = 12'h080;
  localparam logic [11:0] RegErrOverflow = 12'h084;
  localparam logic [11:0] RegErrAddrHi = 12'h090;
  localparam logic [11:0] RegIrqStatus = 12'h0A0;
  localparam logic [11:0] RegIrqEnable = 12'h0A4;
  localparam logic [11:0] RegMaintCmd = 12'h100;
  localparam logic [11:0] RegMaintStatus = 12'h104;
  localparam logic [11:0] RegRangeBase = 12'h108;
  localparam logic [11:0] RegRangeLimit = 12'h10C;
  localparam logic [11:0] RegScrub = 12'h110;
  localparam logic [11:0] RegRangeHi = 12'h114;
  localparam logic [11:0] RegCounterCtrl = 12'h1F0;
  localparam logic [11:0] RegCounter = 12'h200;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqMaint = 3;
  localparam int unsigned IrqUncorrectable = 4;

  logic                                clk;
  logic                                rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic           [              11:0] paddr;
  logic           [              31:0] pwdata;
  logic           [               3:0] pstrb;
  logic                                pready;
  logic           [              31:0] prdata;
  logic                                pslverr;
  logic           [           Sms-1:0] mode_request;
  logic           [           Sms-1:0] mode_applied;
  logic           [      Sms-1:0][2:0] carve_ways_shadow;
  rvm_addr_t                           aperture_base_shadow;
  rvm_addr_t                           aperture_limit_shadow;
  logic                                maint_start;
  rvm_maint_op_e                       maint_op;
  rvm_line_t                           maint_range_base;
  rvm_line_t                           maint_range_limit;
  logic                                maint_done;
  logic           [              15:0] maint_errors;
  logic                                hash_request;
  logic                                hash_select;
  logic           [              15:0] scrub_interval;
  rvm_l1_events_t                      l1_events         [Sms];
  rvm_l2_events_t                      l2_events         [Slices];
  logic           [         Ports-1:0] axi_read_beat;
  logic           [         Ports-1:0] axi_write_beat;
  logic                                xbar_stall;
  logic                                err_valid;
  logic                                err_ready;
  rvm_err_rec_t                        err;
  logic           [         LostW-1:0] err_lost;
  logic                                irq;
  logic                                maint_hold;
  rvm_err_drop_t                       source_dropped    [Sources];
  logic           [       Sources-1:0] source_ready;
  rvm_err_rec_t                        source_rec        [Sources];
  logic                                funnel_valid;
  rvm_err_rec_t                        funnel_rec;
  logic           [           Sms-1:0] l1_drained;
  logic                                sweep_start;
  rvm_sweep_cmd_t                      sweep_cmd;
  logic           [        Slices-1:0] sweep_busy;
  logic           [        Slices-1:0] sweep_error;

  rvm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (3'b000),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .mode_request         (mode_request),
      .mode_applied         (mode_applied),
      .carve_ways_shadow    (carve_ways_shadow),
      .aperture_base_shadow (aperture_base_shadow),
      .aperture_limit_shadow(aperture_limit_shadow),
      .maint_start          (maint_start),
      .maint_op             (maint_op),
      .maint_range_base     (maint_range_base),
      .maint_range_limit    (maint_range_limit),
      .maint_done           (maint_done),
      .maint_errors         (maint_errors),
      .hash_request         (hash_request),
      .hash_active          (hash_select),
      .scrub_interval       (scrub_interval),
      .l1_events            (l1_events),
      .l2_events            (l2_events),
      .axi_read_beat        (axi_read_beat),
      .axi_write_beat       (axi_write_beat),
      .xbar_stall           (xbar_stall),
      .err_valid            (err_valid),
      .err_ready            (err_ready),
      .err                  (err),
      .err_lost             (err_lost),
      .irq                  (irq)
  );

  // funnel with drops only, its records are not used here
  rvm_err_log #(
      .SOURCES(Sources)
  ) u_err_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  ('0),
      .in_ready  (source_ready),
      .in_rec    (source_rec),
      .in_dropped(source_dropped),
      .out_valid (funnel_valid),
      .out_ready (1'b1),
      .out_rec   (funnel_rec),
      .lost      (err_lost)
  );

  rvm_maint #(
      .CFG(CFG)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (maint_start),
      .op          (maint_op),
      .range_base  (maint_range_base),
      .range_limit (maint_range_limit),
      .hash_request(hash_request),
      .done        (maint_done),
      .errors      (maint_errors),
      .maint_hold  (maint_hold),
      .l1_drained  (l1_drained),
      .hash_select (hash_select),
      .sweep_start (sweep_start),
      .sweep_cmd   (sweep_cmd),
      .sweep_busy  (sweep_busy),
      .sweep_error (sweep_error)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned cycle;
  int unsigned checks;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("csr: cycle %0d: %s", cycle, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // apb master, driven on the falling edge. The select stays up after the access phase, so a
  // next transfer can set up in the following cycle.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    if (!pready) fail("pready low in an access phase");
  endtask

  task automatic apb_release();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    apb_access(write, address, data, read_data, error);
    apb_release();
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data, input bit expect_error);
    logic [31:0] unused;
    logic        error;
    apb(1'b1, address, data, unused, error);
    check(error == expect_error, $sformatf("write 0x%03h: pslverr %0b, expected %0b", address, error,
                                           expect_error));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb(1'b0, address, '0, data, error);
    check(!error, $sformatf("read 0x%03h answered with pslverr", address));
  endtask

  int unsigned access_cycle;

  // l1 model: each drains some cycles after the hold rises
  int unsigned drain_delay[Sms];
  int unsigned hold_cycles;
  bit          hold_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_cycles = 0;
    end else if (maint_hold) begin
      hold_cycles++;
    end else begin
      hold_cycles = 0;
    end
  end

  always_comb begin
    for (int sm = 0; sm < Sms; sm++) l1_drained[sm] = maint_hold && hold_cycles >= drain_delay[sm];
  end

  // slice model: busy from the cycle after sweep_start for some cycles, with write-back errors
  int unsigned sweep_left[Slices];
  int unsigned sweep_length[Slices];
  int unsigned error_percent;
  int unsigned errors_sent;
  int unsigned sweeps_started;
  rvm_sweep_cmd_t cmd_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slices; s++) sweep_left[s] = 0;
    end else begin
      for (int s = 0; s < Slices; s++) begin
        if (sweep_start) sweep_left[s] = sweep_length[s];
        else if (sweep_left[s] != 0) sweep_left[s]--;
      end
      if (sweep_start) begin
        sweeps_started++;
        cmd_seen = sweep_cmd;
        for (int sm = 0; sm < Sms; sm++) begin
          check(hold_cycles > drain_delay[sm], $sformatf("sweep started before sm %0d drained", sm));
        end
      end
      if (sweep_error != '0) errors_sent += $countones(sweep_error);
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < Slices; s++) begin
      sweep_busy[s]  = sweep_left[s] != 0;
      sweep_error[s] = sweep_busy[s] && ($urandom % 100) < error_percent;
    end
  end

  // the hash changes only under the hold with no slice sweeping
  logic hash_before;
  always @(posedge clk) begin
    if (rst_n && hash_select !== hash_before) begin
      check(maint_hold && sweep_busy == '0, "hash switched outside the hold or during a sweep");
    end
    hash_before <= hash_select;
  end

  // one operation, checked against the model above
  task automatic run_operation(input int unsigned op, input logic [31:0] base_low, input logic [31:0] limit_low,
                               input logic [31:0] high, input bit hash_target, input int unsigned percent);
    logic [31:0] value;
    int unsigned started;
    int unsigned wait_cycles;
    int unsigned hold_wait;
    bit          hash_old;
    bit          change;
    rvm_sweep_cmd_t expected;

    for (int sm = 0; sm < Sms; sm++) drain_delay[sm] = $urandom % 24;
    for (int s = 0; s < Slices; s++) sweep_length[s] = 1 + $urandom % 60;
    error_percent = percent;
    errors_sent   = 0;
    hash_old      = hash_select;

    write_reg(RegRangeBase, base_low, 1'b0);
    write_reg(RegRangeLimit, limit_low, 1'b0);
    write_reg(RegRangeHi, high, 1'b0);
    write_reg(RegHash, 32'(hash_target), 1'b0);
    read_reg(RegHash, value);
    check(value == {23'd0, hash_old, 7'd0, hash_target}, $sformatf("HASH reads 0x%08h", value));

    change              = op != 2 && hash_target != hash_old;
    expected.invalidate = op != 0 || change;
    expected.ranged     = op == 2;
    expected.base       = {high[7:0], base_low[31:7]};
    expected.limit      = {high[15:8], limit_low[31:7]};

    started = sweeps_started;
    write_reg(RegMaintCmd, 32'(op), 1'b0);
    hold_wait = 0;
    while (!maint_hold && hold_wait < 3) begin
      @(negedge clk);
      hold_wait++;
    end
    check(maint_hold, "hold not raised within three cycles of the command");
    read_reg(RegMaintStatus, value);
    check(value[0] == 1'b1 && value[1] == 1'b0, $sformatf("MAINT_STATUS 0x%08h right after the start", value));
    write_reg(RegMaintCmd, 32'(op), 1'b1);

    // poll until done
    wait_cycles = 0;
    do begin
      read_reg(RegMaintStatus, value);
      if (value[0]) check(value[1] == 1'b0, "DONE set while BUSY");
      wait_cycles++;
    end while (value[0] && wait_cycles < 500);
    check(!value[0], "operation never completed");
    check(value[1], "DONE not set after the operation");
    check(!maint_hold, "hold still up after DONE");
    check(sweeps_started == started + 1, $sformatf("%0d sweeps started", sweeps_started - started));
    check(cmd_seen == expected, $sformatf("sweep command %p, expected %p", cmd_seen, expected));
    check(value[31:16] == 16'(errors_sent), $sformatf("ERRORS %0d, %0d write-back errors sent", value[31:16],
                                                      errors_sent));
    check(hash_select == (change ? hash_target : hash_old), "wrong hash after the operation");
    read_reg(RegHash, value);
    check(value[8] == hash_select, "HASH.ACTIVE differs from the hash in use");
    read_reg(RegIrqStatus, value);
    check(value[IrqMaint], "MAINT interrupt status not set");
    write_reg(RegIrqStatus, 32'(1 << IrqMaint), 1'b0);
    read_reg(RegIrqStatus, value);
    check(!value[IrqMaint], "MAINT interrupt status not cleared");
  endtask

  // event stimulus and counter model
  int unsigned event_percent;
  int unsigned lost_percent;
  int unsigned history_count[History][Counters];
  bit          frozen_at[History];
  bit          freeze_model;
  int unsigned clear_cycle;
  int unsigned lost_total;
  bit          uncorrectable_seen;

  always @(negedge clk) begin
    for (int sm = 0; sm < Sms; sm++) begin
      l1_events[sm].hit    = ($urandom % 100) < event_percent;
      l1_events[sm].miss   = ($urandom % 100) < event_percent;
      l1_events[sm].parity = ($urandom % 100) < event_percent / 4;
    end
    for (int s = 0; s < Slices; s++) begin
      l2_events[s].hit                 = ($urandom % 100) < event_percent;
      l2_events[s].miss                = ($urandom % 100) < event_percent;
      l2_events[s].ecc_corrected       = ($urandom % 100) < event_percent / 4;
      l2_events[s].ecc_uncorrectable   = ($urandom % 1000) < event_percent / 4;
      l2_events[s].replay              = ($urandom % 100) < event_percent;
      l2_events[s].scrub_pass          = ($urandom % 100) < event_percent / 2;
      l2_events[s].scrub_corrected     = ($urandom % 100) < event_percent / 4;
      l2_events[s].scrub_uncorrectable = 1'b0;
      l2_events[s].maint_error         = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      axi_read_beat[p]  = ($urandom % 100) < event_percent;
      axi_write_beat[p] = ($urandom % 100) < event_percent;
    end
    xbar_stall = ($urandom % 100) < event_percent;
    for (int i = 0; i < Sources; i++) begin
      source_rec[i]     = '0;
      source_dropped[i] = (($urandom % 100) < lost_percent) ? RVM_ERR_DROP_W'(1 + $urandom % 3) : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned sums[Counters];
      for (int n = 0; n < Counters; n++) sums[n] = 0;
      for (int sm = 0; sm < Sms; sm++) begin
        sums[0] += l1_events[sm].hit;
        sums[1] += l1_events[sm].miss;
        sums[8] += l1_events[sm].parity;
      end
      for (int s = 0; s < Slices; s++) begin
        sums[2] += l2_events[s].hit;
        sums[3] += l2_events[s].miss;
        sums[6] += l2_events[s].ecc_corrected;
        sums[7] += l2_events[s].ecc_uncorrectable;
        sums[9] += l2_events[s].replay;
        sums[12] += l2_events[s].scrub_pass;
        sums[13] += l2_events[s].scrub_corrected;
        sums[14] += l2_events[s].scrub_uncorrectable;
        if (l2_events[s].ecc_uncorrectable) uncorrectable_seen = 1'b1;
      end
      for (int p = 0; p < Ports; p++) begin
        sums[4] += axi_read_beat[p];
        sums[5] += axi_write_beat[p];
      end
      sums[10] = xbar_stall;
      sums[11] = maint_done;
      for (int n = 0; n < Counters; n++) history_count[cycle][n] = sums[n];

      // FREEZE as the specification has it, from the transfers this bench makes
      frozen_at[cycle] = freeze_model;
      if (psel && penable) begin
        access_cycle = cycle;
        if (pwrite && paddr == RegCounterCtrl) begin
          freeze_model = pwdata[0];
          if (pwdata[1]) clear_cycle = cycle;
        end
      end

      for (int i = 0; i < Sources; i++) lost_total += source_dropped[i];
      cycle++;
      if (cycle > Watchdog) begin
        $display("csr: watchdog expired");
        $display("csr: 0 passed, 1 failed (watchdog)");
        $finish;
      end
    end
  end

  // events of cycle e count when FREEZE is clear in cycle e + 2 and e is not before the last clear minus one
  function automatic longint unsigned expected_count(int unsigned n, int unsigned read_cycle);
    longint unsigned total;
    total = 0;
    for (int unsigned e = (clear_cycle == 0 ? 0 : clear_cycle - 1); e + 3 <= read_cycle; e++) begin
      if (!frozen_at[e+2]) total += history_count[e][n];
    end
    return total;
  endfunction

  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    for (int n = 0; n < Counters; n++) begin
      longint unsigned expected;
      read_reg(RegCounter + 12'(8 * n), low);
      expected = expected_count(n, access_cycle);
      read_reg(RegCounter + 12'(8 * n + 4), high);
      check({high[15:0], low} == expected[47:0], $sformatf("counter %0d reads %0d, expected %0d", n,
                                                          {high[15:0], low}, expected));
      check(high[31:16] == '0, "COUNTER_HI upper bits set");
    end
  endtask

  task automatic write_counter_ctrl(input bit freeze, input bit clear);
    write_reg(RegCounterCtrl, {30'd0, clear, freeze}, 1'b0);
  endtask

  // register model of the mode shadows, and an l1 model per sm for the apply handshake
  localparam int unsigned PageW = 28;
  localparam logic [PageW-1:0] LimitReset = 28'h0FF_FFFF;
  localparam logic [2:0] CarveMax = 3'(CFG.l1_ways);

  logic        [PageW-1:0] base_model;
  logic        [PageW-1:0] limit_model;
  logic        [      2:0] carve_model   [Sms];
  bit                      unapplied     [Sms];
  logic        [PageW-1:0] l1_base       [Sms];
  logic        [PageW-1:0] l1_limit      [Sms];
  logic        [      2:0] l1_carve      [Sms];
  bit                      l1_draining   [Sms];
  int unsigned             l1_left       [Sms];
  int unsigned             latch_age     [Sms];
  int unsigned             apply_delay   [Sms];
  bit                      random_delay;
  logic        [  Sms-1:0] applied_next;
  int unsigned             offset_hits   [Sms][4];

  // An sm that sees the request outside its applied cycle latches the shadows at the end of the
  // cycle apply_delay cycles later and raises mode_applied in the next cycle, as the l1 does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_model  = '0;
      limit_model = LimitReset;
      for (int sm = 0; sm < Sms; sm++) begin
        carve_model[sm] = CarveMax;
        unapplied[sm]   = 1'b0;
        l1_base[sm]     = '0;
        l1_limit[sm]    = LimitReset;
        l1_carve[sm]    = CarveMax;
        l1_draining[sm] = 1'b0;
        latch_age[sm]   = 100;
      end
      mode_applied <= '0;
    end else begin
      bit          transfer_write;
      bit          aperture_write;
      bit          carve_write;
      int unsigned carve_sm;

      transfer_write = psel && penable && pwrite && pstrb == 4'hF;
      aperture_write = transfer_write && (paddr == RegApertureBase || paddr == RegApertureLimit);
      carve_sm = (int'(paddr) - int'(RegCarve)) / 4;
      carve_write = transfer_write && paddr >= RegCarve && paddr < RegCarve + 12'(4 * Sms) &&
          paddr[1:0] == 2'b00 && pwdata[2:0] <= CarveMax;

      for (int sm = 0; sm < Sms; sm++) begin
        // a low request means every write has reached the l1
        checks++;
        if (!mode_request[sm] && unapplied[sm]) begin
          fail($sformatf("sm %0d: apply request low with a write the l1 has not taken", sm));
        end
        if (!mode_request[sm] && (l1_carve[sm] != carve_model[sm] || l1_base[sm] != base_model ||
                                  l1_limit[sm] != limit_model)) begin
          fail($sformatf("sm %0d: no apply pending, l1 has ways %0d aperture 0x%07h-0x%07h, expected %0d 0x%07h-0x%07h",
                         sm, l1_carve[sm], l1_base[sm], l1_limit[sm], carve_model[sm], base_model,
                         limit_model));
        end

        // where a write of this sm meets its apply: one cycle before, in the apply cycle, in the
        // applied cycle, one cycle after
        if (latch_age[sm] < 100) latch_age[sm]++;
        if (aperture_write || (carve_write && carve_sm == sm)) begin
          if (l1_draining[sm] && l1_left[sm] == 1) offset_hits[sm][0]++;
          if (l1_draining[sm] && l1_left[sm] == 0) offset_hits[sm][1]++;
          if (latch_age[sm] == 1) offset_hits[sm][2]++;
          if (latch_age[sm] == 2) offset_hits[sm][3]++;
        end

        // apply
        applied_next[sm] = 1'b0;
        if (!l1_draining[sm] && mode_request[sm] && !mode_applied[sm]) begin
          l1_draining[sm] = 1'b1;
          l1_left[sm]     = random_delay ? $urandom % 6 : apply_delay[sm];
        end
        if (l1_draining[sm]) begin
          if (l1_left[sm] == 0) begin
            checks++;
            if (aperture_base_shadow[11:0] != 12'h000 || aperture_limit_shadow[11:0] != 12'hFFF) begin
              fail("aperture shadow low bits");
            end
            l1_carve[sm]     = carve_ways_shadow[sm];
            l1_base[sm]      = aperture_base_shadow[RVM_ADDR_W-1:12];
            l1_limit[sm]     = aperture_limit_shadow[RVM_ADDR_W-1:12];
            unapplied[sm]    = 1'b0;
            l1_draining[sm]  = 1'b0;
            latch_age[sm]    = 0;
            applied_next[sm] = 1'b1;
          end else begin
            l1_left[sm]--;
          end
        end
      end
      mode_applied <= applied_next;

      // register writes take effect at the end of their access phase
      if (aperture_write) begin
        if (paddr == RegApertureBase) base_model = pwdata[PageW-1:0];
        else limit_model = pwdata[PageW-1:0];
        for (int sm = 0; sm < Sms; sm++) unapplied[sm] = 1'b1;
      end
      if (carve_write) begin
        carve_model[carve_sm] = pwdata[2:0];
        unapplied[carve_sm]   = 1'b1;
      end
    end
  end

  // one write with idle cycles before its setup phase, the select left up
  task automatic mode_write(input logic [11:0] address, input logic [31:0] data, input bit expect_error,
                            input int unsigned idle);
    logic [31:0] unused;
    logic        error;
    for (int unsigned i = 0; i < idle; i++) apb_release();
    apb_access(1'b1, address, data, unused, error);
    check(error == expect_error, $sformatf("write 0x%03h: pslverr %0b, expected %0b", address, error,
                                           expect_error));
  endtask

  // MODE_PENDING must fall, and then every l1 holds the register values
  task automatic wait_applied();
    logic [31:0] value;
    int unsigned reads;
    reads = 0;
    do begin
      read_reg(RegModePending, value);
      reads++;
    end while (value != 0 && reads < 50);
    check(value == 0, $sformatf("MODE_PENDING 0x%08h after %0d reads", value, reads));
    for (int sm = 0; sm < Sms; sm++) begin
      check(l1_carve[sm] == carve_model[sm] && l1_base[sm] == base_model && l1_limit[sm] == limit_model,
            $sformatf("sm %0d: MODE_PENDING 0 with ways %0d aperture 0x%07h-0x%07h, expected %0d 0x%07h-0x%07h",
                      sm, l1_carve[sm], l1_base[sm], l1_limit[sm], carve_model[sm], base_model, limit_model));
    end
  endtask

  function automatic logic [2:0] other_ways(input logic [2:0] ways);
    return 3'((int'(ways) + 1 + $urandom % int'(CarveMax)) % (int'(CarveMax) + 1));
  endfunction

  // A first write raises the request and each sm applies it at its own delay, so the second write
  // meets the sms in different cycles around their apply.
  task automatic mode_pair(input int unsigned kind, input int unsigned gap, input int unsigned sm);
    logic [11:0] carve_address;
    carve_address = RegCarve + 12'(4 * sm);
    unique case (kind)
      0: begin
        mode_write(RegApertureBase, 32'(base_model), 1'b0, 0);
        mode_write(RegApertureLimit, 32'(limit_model ^ 28'(1 + $urandom % 255)), 1'b0, gap - 2);
      end
      1: begin
        mode_write(RegApertureLimit, 32'(limit_model), 1'b0, 0);
        mode_write(RegApertureBase, 32'(base_model ^ 28'(1 + $urandom % 255)), 1'b0, gap - 2);
      end
      2: begin
        mode_write(RegApertureBase, 32'(base_model), 1'b0, 0);
        mode_write(carve_address, 32'(other_ways(carve_model[sm])), 1'b0, gap - 2);
      end
      3: begin
        mode_write(carve_address, 32'(carve_model[sm]), 1'b0, 0);
        mode_write(carve_address, 32'(other_ways(carve_model[sm])), 1'b0, gap - 2);
      end
      default: begin
        mode_write(carve_address, 32'(other_ways(carve_model[sm])), 1'b0, 0);
        mode_write(RegApertureLimit, 32'(limit_model ^ 28'(1 + $urandom % 255)), 1'b0, gap - 2);
      end
    endcase
    apb_release();
    wait_applied();
  endtask

  initial begin
    logic [31:0] value;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    sweeps_started = 0;
    event_percent = 0;
    lost_percent = 0;
    clear_cycle = 0;
    freeze_model = 1'b0;
    lost_total = 0;
    uncorrectable_seen = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    err_valid = 1'b0;
    err = '0;
    for (int sm = 0; sm < Sms; sm++) drain_delay[sm] = 0;
    for (int s = 0; s < Slices; s++) sweep_length[s] = 1;
    error_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(!pready && !pslverr && !irq, "apb outputs or irq high in reset");

    // a read whose access phase is the first cycle after reset completes in that cycle
    @(negedge clk);
    psel  = 1'b1;
    paddr = 12'h000;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h5256_4D53, "ID read in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // reset values and access rules of the new registers
    read_reg(RegMaintCmd, value);
    check(value == 0, "MAINT_CMD reset");
    read_reg(RegMaintStatus, value);
    check(value == 0, "MAINT_STATUS reset");
    read_reg(RegScrub, value);
    check(value == 0, "SCRUB_INTERVAL reset");
    read_reg(RegCounterCtrl, value);
    check(value == 0, "COUNTER_CTRL reset");
    write_reg(RegMaintStatus, 32'h1, 1'b1);
    write_reg(RegCounter, 32'h1, 1'b1);
    write_reg(RegCounter + 12'(8 * Counters), 32'h0, 1'b1);
    write_reg(RegMaintCmd, 32'h3, 1'b1);
    check(!maint_hold, "reserved operation started");
    write_reg(RegScrub, 32'hABCD_1234, 1'b0);
    read_reg(RegScrub, value);
    check(value == 32'h0000_1234 && scrub_interval == 16'h1234, "SCRUB_INTERVAL write");
    write_reg(RegRangeBase, 32'hFFFF_FFFF, 1'b0);
    read_reg(RegRangeBase, value);
    check(value == 32'hFFFF_FF80, "MAINT_RANGE_BASE keeps bits 6:0");
    write_reg(RegRangeHi, 32'hFFFF_FFFF, 1'b0);
    read_reg(RegRangeHi, value);
    check(value == 32'h0000_FFFF, "MAINT_RANGE_HI field bits");
    write_reg(RegIrqEnable, 32'h1F, 1'b0);

    // maintenance operations, with and without a hash change, with write-back errors
    run_operation(0, 32'h0000_1000, 32'h0000_2000, 32'h0000_0000, 1'b0, 0);
    run_operation(1, 32'h0000_1000, 32'h0000_2000, 32'h0000_0000, 1'b0, 2);
    run_operation(2, 32'h8000_0080, 32'h8000_3F80, 32'h0000_1203, 1'b1, 3);
    check(hash_select == 1'b0, "invalidate range changed the hash");
    run_operation(0, 32'h0, 32'h0, 32'h0, 1'b1, 1);
    check(hash_select == 1'b1, "write back all did not change the hash");
    run_operation(1, 32'h0, 32'h0, 32'h0, 1'b0, 0);
    check(hash_select == 1'b0, "invalidate all did not change the hash back");
    for (int i = 0; i < 6; i++) begin
      run_operation($urandom % 3, $urandom, $urandom, $urandom, 1'($urandom), $urandom % 4);
    end

    // counters under traffic, with freeze and clear
    write_counter_ctrl(1'b0, 1'b1);
    event_percent = 30;
    repeat (200) @(negedge clk);
    check_counters();
    write_counter_ctrl(1'b1, 1'b0);
    repeat (100) @(negedge clk);
    check_counters();
    write_counter_ctrl(1'b0, 1'b0);
    repeat (300) @(negedge clk);
    check_counters();
    write_counter_ctrl(1'b0, 1'b1);
    repeat (50) @(negedge clk);
    event_percent = 0;
    repeat (5) @(negedge clk);
    check_counters();
    run_operation(0, 0, 0, 0, hash_select, 0);
    repeat (5) @(negedge clk);
    check_counters();

    // uncorrectable interrupt from the slice events
    read_reg(RegIrqStatus, value);
    check(value[IrqUncorrectable] == uncorrectable_seen, "UNCORRECTABLE status differs from the events");

    // overflow count from source drops
    write_reg(RegErrOverflow, 0, 1'b0);
    @(negedge clk);
    lost_total   = 0;
    lost_percent = 5;
    repeat (300) @(negedge clk);
    lost_percent = 0;
    repeat (4) @(negedge clk);
    read_reg(RegErrOverflow, value);
    check(value == lost_total, $sformatf("ERR_OVERFLOW %0d, %0d records lost at the sources", value, lost_total));
    read_reg(RegIrqStatus, value);
    check(value[IrqOverflow] == (lost_total != 0), "OVERFLOW interrupt");

    // mode writes in every cycle around an apply, then at random
    random_delay = 1'b0;
    for (int unsigned delay = 0; delay < 5; delay++) begin
      for (int unsigned gap = 2; gap <= 6; gap++) begin
        for (int unsigned kind = 0; kind < 5; kind++) begin
          for (int sm = 0; sm < Sms; sm++) apply_delay[sm] = (delay + sm) % 5;
          mode_pair(kind, gap, (delay + gap + kind) % Sms);
        end
      end
    end
    for (int sm = 0; sm < Sms; sm++) begin
      check(offset_hits[sm][0] != 0 && offset_hits[sm][1] != 0 && offset_hits[sm][2] != 0 &&
            offset_hits[sm][3] != 0, $sformatf("sm %0d: writes around the apply %0d %0d %0d %0d", sm,
                                               offset_hits[sm][0], offset_hits[sm][1], offset_hits[sm][2],
                                               offset_hits[sm][3]));
    end
    mode_write(RegHash, 32'(hash_request), 1'b0, 0);
    apb_release();
    read_reg(RegModePending, value);
    check(value == 0, "HASH write raised an apply request");

    random_delay = 1'b1;
    for (int i = 0; i < 600; i++) begin
      int unsigned pick;
      int unsigned sm;
      int unsigned ways;
      pick = $urandom % 8;
      sm   = $urandom % Sms;
      ways = $urandom % 8;
      if (pick < 2) begin
        mode_write(RegApertureBase, $urandom, 1'b0, $urandom % 5);
      end else if (pick < 4) begin
        mode_write(RegApertureLimit, $urandom, 1'b0, $urandom % 5);
      end else if (pick < 7) begin
        mode_write(RegCarve + 12'(4 * sm), 32'(ways), ways > int'(CarveMax), $urandom % 5);
      end else begin
        mode_write(RegHash, 32'(hash_request), 1'b0, $urandom % 5);
      end
    end
    apb_release();
    wait_applied();

    $display("csr: %0d checks", checks);
    if (errors == 0) $display("csr: 1 passed, 0 failed");
    else $display("csr: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
