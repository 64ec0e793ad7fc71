module rvm_csr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned RecordLostW = $clog2(
        (CFG.num_sms + CFG.num_slices) * ((1 << RVM_ERR_DROP_W) - 1) + 1
    ),
    localparam int unsigned MaintErrorW = 16,
    localparam int unsigned ScrubIntervalW = 16
) (
    input logic clk,
    input logic rst_n,

    // apb4 slave
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [RVM_APB_ADDR_W-1:0] paddr,
    input  logic [              31:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [              31:0] prdata,
    output logic                      pslverr,

    // shadow modes, applied by each l1 at its drain
    output logic      [CFG.num_sms-1:0]      mode_request,
    input  logic      [CFG.num_sms-1:0]      mode_applied,
    output logic      [CFG.num_sms-1:0][2:0] carve_ways_shadow,
    output rvm_addr_t                        aperture_base_shadow,
    output rvm_addr_t                        aperture_limit_shadow,

    // maintenance and slice hash
    output logic                               maint_start,
    output rvm_maint_op_e                      maint_op,
    output rvm_line_t                          maint_range_base,
    output rvm_line_t                          maint_range_limit,
    input  logic                               maint_done,
    input  logic          [   MaintErrorW-1:0] maint_errors,
    output logic                               hash_request,
    input  logic                               hash_active,
    output logic          [ScrubIntervalW-1:0] scrub_interval,

    // event increments
    input rvm_l1_events_t                     l1_events     [   CFG.num_sms],
    input rvm_l2_events_t                     l2_events     [CFG.num_slices],
    input logic           [CFG.num_ports-1:0] axi_read_beat,
    input logic           [CFG.num_ports-1:0] axi_write_beat,
    input logic                               xbar_stall,

    // error records from the funnel
    input  logic                           err_valid,
    output logic                           err_ready,
    input  rvm_err_rec_t                   err,
    input  logic         [RecordLostW-1:0] err_lost,

    output logic irq
);

  localparam int unsigned WordW = RVM_APB_ADDR_W - 2;
  localparam int unsigned PageW = RVM_ADDR_W - 12;
  localparam int unsigned QueueCountW = $clog2(CFG.err_queue_depth + 1);
  localparam int unsigned OverflowW = 16;
  localparam int unsigned IrqW = 5;
  localparam int unsigned Counters = 15;
  localparam int unsigned CounterW = 48;
  localparam int unsigned CounterIndexW = $clog2(Counters);
  localparam int unsigned EventW = (CFG.num_sms > CFG.num_slices) ? CFG.num_sms : CFG.num_slices;
  localparam int unsigned RangeLowW = 25;
  localparam int unsigned RangeHighW = RVM_LINE_W - RangeLowW;
  localparam int unsigned SmIndexW = (CFG.num_sms > 1) ? $clog2(CFG.num_sms) : 1;

  // word addresses
  localparam logic [WordW-1:0] AddrId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] AddrVersion = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] AddrConfig = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] AddrApertureBase = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] AddrApertureLimit = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] AddrHash = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] AddrModePending = WordW'('h01C >> 2);
  localparam logic [WordW-1:0] AddrCarve = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] AddrErrStatus = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] AddrErrOverflow = WordW'('h084 >> 2);
  localparam logic [WordW-1:0] AddrErrInfo = WordW'('h088 >> 2);
  localparam logic [WordW-1:0] AddrErrAddrLo = WordW'('h08C >> 2);
  localparam logic [WordW-1:0] AddrErrAddrHi = WordW'('h090 >> 2);
  localparam logic [WordW-1:0] AddrIrqStatus = WordW'('h0A0 >> 2);
  localparam logic [WordW-1:0] AddrIrqEnable = WordW'('h0A4 >> 2);
  localparam logic [WordW-1:0] AddrMaintCmd = WordW'('h100 >> 2);
  localparam logic [WordW-1:0] AddrMaintStatus = WordW'('h104 >> 2);
  localparam logic [WordW-1:0] AddrMaintRangeBase = WordW'('h108 >> 2);
  localparam logic [WordW-1:0] AddrMaintRangeLimit = WordW'('h10C >> 2);
  localparam logic [WordW-1:0] AddrScrubInterval = WordW'('h110 >> 2);
  localparam logic [WordW-1:0] AddrMaintRangeHi = WordW'('h114 >> 2);
  localparam logic [WordW-1:0] AddrCounterCtrl = WordW'('h1F0 >> 2);
  localparam logic [WordW-1:0] AddrCounter = WordW'('h200 >> 2);

  // fixed values
  localparam logic [31:0] IdValue = 32'h5256_4D53;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [31:0] ConfigValue = {
    8'(CFG.err_queue_depth), 8'(CFG.num_ports), 8'(CFG.num_slices), 8'(CFG.num_sms)
  };
  localparam logic [PageW-1:0] ApertureLimitReset = '1;
  localparam logic [2:0] CarveWaysMax = 3'(CFG.l1_ways);

  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqFatal = 2;
  localparam int unsigned IrqMaint = 3;
  localparam int unsigned IrqUncorrectable = 4;

  localparam int unsigned CountL1Hit = 0;
  localparam int unsigned CountL1Miss = 1;
  localparam int unsigned CountL2Hit = 2;
  localparam int unsigned CountL2Miss = 3;
  localparam int unsigned CountAxiRead = 4;
  localparam int unsigned CountAxiWrite = 5;
  localparam int unsigned CountEccCorrected = 6;
  localparam int unsigned CountEccUncorrectable = 7;
  localparam int unsigned CountL1Parity = 8;
  localparam int unsigned CountReplay = 9;
  localparam int unsigned CountXbarStall = 10;
  localparam int unsigned CountMaintDone = 11;
  localparam int unsigned CountScrubPass = 12;
  localparam int unsigned CountScrubCorrected = 13;
  localparam int unsigned CountScrubUncorrectable = 14;

  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WC,
    ACCESS_NONE
  } access_e;

  logic                                            transfer;
  logic                                            write;
  logic                                            read;
  logic          [        WordW-1:0]               word;
  access_e                                         access;
  logic                                            carve_hit;
  logic          [     SmIndexW-1:0]               carve_index;
  logic          [             31:0]               read_value;
  logic                                            error;
  logic                                            write_ok;

  logic          [        PageW-1:0]               aperture_base;
  logic          [        PageW-1:0]               aperture_limit;
  logic                                            hash_shadow;
  logic          [  CFG.num_sms-1:0][         2:0] carve;
  logic          [  CFG.num_sms-1:0]               mode_write;
  logic          [  CFG.num_sms-1:0]               mode_write_last;
  logic          [    OverflowW-1:0]               overflow_count;
  logic          [    OverflowW-1:0]               overflow_add;
  logic          [    OverflowW-1:0]               overflow_base;
  logic          [      OverflowW:0]               overflow_sum;
  logic          [         IrqW-1:0]               irq_status;
  logic          [         IrqW-1:0]               irq_enable;

  logic                                            record_arrive;
  logic                                            record_push;
  logic                                            record_drop;
  logic                                            record_fatal;
  logic                                            queue_push_ready;
  logic                                            queue_valid;
  logic                                            queue_pop;
  rvm_err_rec_t                                    queue_head;
  logic          [  QueueCountW-1:0]               queue_count;
  logic          [         IrqW-1:0]               irq_set;
  logic                                            record_uncorrectable;
  logic                                            slice_uncorrectable;

  logic                                            maint_command;
  rvm_maint_op_e                                   maint_command_op;
  logic                                            maint_busy;
  rvm_maint_op_e                                   maint_last_op;
  logic                                            maint_finished;
  logic          [    RangeLowW-1:0]               range_base_low;
  logic          [    RangeLowW-1:0]               range_limit_low;
  logic          [   RangeHighW-1:0]               range_base_high;
  logic          [   RangeHighW-1:0]               range_limit_high;

  logic                                            counter_hit;
  logic          [CounterIndexW-1:0]               counter_index;
  logic                                            counter_freeze;
  logic                                            counter_clear;
  logic          [     Counters-1:0][  EventW-1:0] counter_events;
  logic          [     Counters-1:0][CounterW-1:0] counter_value;
  logic          [    CounterW-33:0]               counter_high;

  logic                                            unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

  // apb decode, the synchronized reset releases the port in the first cycle after reset
  assign pready        = rst_n;
  assign transfer      = psel && penable && rst_n;
  assign write         = transfer && pwrite;
  assign read          = transfer && !pwrite;
  assign word          = paddr[RVM_APB_ADDR_W-1:2];
  assign carve_hit     = (word >= AddrCarve) && (word < AddrCarve + WordW'(CFG.num_sms));
  assign carve_index   = SmIndexW'(word - AddrCarve);
  assign counter_hit   = (word >= AddrCounter) && (word < AddrCounter + WordW'(2 * Counters));
  assign counter_index = CounterIndexW'((word - AddrCounter) >> 1);

  always_comb begin
    access = ACCESS_NONE;
    unique case (word)
      AddrId, AddrVersion, AddrConfig, AddrModePending: access = ACCESS_RO;
      AddrErrStatus, AddrErrInfo, AddrErrAddrLo, AddrErrAddrHi: access = ACCESS_RO;
      AddrApertureBase, AddrApertureLimit, AddrHash, AddrIrqEnable: access = ACCESS_RW;
      AddrMaintCmd, AddrMaintRangeBase, AddrMaintRangeLimit, AddrMaintRangeHi: access = ACCESS_RW;
      AddrScrubInterval, AddrCounterCtrl: access = ACCESS_RW;
      AddrMaintStatus: access = ACCESS_RO;
      AddrIrqStatus: access = ACCESS_W1C;
      AddrErrOverflow: access = ACCESS_WC;
      default: begin
        if (carve_hit) access = ACCESS_RW;
        if (counter_hit) access = ACCESS_RO;
      end
    endcase
  end

  always_comb begin
    error = 1'b0;
    if (access == ACCESS_NONE) begin
      error = 1'b1;
    end else if (pwrite) begin
      if (access == ACCESS_RO || pstrb != 4'hF) error = 1'b1;
      if (carve_hit && pwdata[2:0] > CarveWaysMax) error = 1'b1;
      if (word == AddrMaintCmd && (maint_busy || pwdata[1:0] == RVM_MAINT_RESERVED)) error = 1'b1;
    end
  end

  assign pslverr  = transfer && error;
  assign write_ok = write && !error;

  always_comb begin
    read_value = '0;
    unique case (word)
      AddrId: read_value = IdValue;
      AddrVersion: read_value = VersionValue;
      AddrConfig: read_value = ConfigValue;
      AddrApertureBase: read_value = 32'(aperture_base);
      AddrApertureLimit: read_value = 32'(aperture_limit);
      AddrHash: read_value = {23'd0, hash_active, 7'd0, hash_shadow};
      AddrModePending: read_value = 32'(mode_request);
      AddrErrStatus: read_value = 32'(queue_count);
      AddrErrOverflow: read_value = 32'(overflow_count);
      AddrErrInfo: begin
        if (queue_valid) begin
          read_value = {
            1'b1,
            7'd0,
            queue_head.uncontained,
            queue_head.warp_valid,
            queue_head.warp,
            4'd0,
            queue_head.index,
            2'd0,
            queue_head.unit,
            queue_head.event_type
          };
        end
      end
      AddrErrAddrLo: if (queue_valid) read_value = queue_head.addr[31:0];
      AddrErrAddrHi: begin
        if (queue_valid) begin
          read_value = {16'd0, queue_head.syndrome, queue_head.addr[RVM_ADDR_W-1:32]};
        end
      end
      AddrIrqStatus: read_value = 32'(irq_status);
      AddrIrqEnable: read_value = 32'(irq_enable);
      AddrMaintCmd: read_value = 32'(maint_last_op);
      AddrMaintStatus: read_value = {maint_errors, 14'd0, maint_finished, maint_busy};
      AddrMaintRangeBase: read_value = {range_base_low, 7'd0};
      AddrMaintRangeLimit: read_value = {range_limit_low, 7'd0};
      AddrMaintRangeHi: read_value = {16'd0, range_limit_high, range_base_high};
      AddrScrubInterval: read_value = 32'(scrub_interval);
      AddrCounterCtrl: read_value = {31'd0, counter_freeze};
      default: begin
        if (carve_hit) read_value = {23'd0, mode_request[carve_index], 5'd0, carve[carve_index]};
        if (counter_hit) begin
          read_value = word[0] ? 32'(counter_high) : counter_value[counter_index][31:0];
        end
      end
    endcase
  end

  assign prdata = (read && !error) ? read_value : '0;

  // mode shadows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aperture_base  <= '0;
      aperture_limit <= ApertureLimitReset;
      hash_shadow    <= 1'b0;
      carve          <= {CFG.num_sms{CarveWaysMax}};
    end else if (write_ok) begin
      if (word == AddrApertureBase) aperture_base <= pwdata[PageW-1:0];
      if (word == AddrApertureLimit) aperture_limit <= pwdata[PageW-1:0];
      if (word == AddrHash) hash_shadow <= pwdata[0];
      if (carve_hit) carve[carve_index] <= pwdata[2:0];
    end
  end

  // apply requests
  always_comb begin
    for (int unsigned sm = 0; sm < CFG.num_sms; sm++) begin
      mode_write[sm] = write_ok && (word == AddrApertureBase || word == AddrApertureLimit
          || (carve_hit && carve_index == SmIndexW'(sm)));
    end
  end

  // The l1 latches the shadows at the end of its apply cycle and raises mode_applied in the next
  // one. A write in the apply cycle is not in what it latched, so mode_applied does not clear the
  // request when a write came in the cycle before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_request    <= '0;
      mode_write_last <= '0;
    end else begin
      mode_write_last <= mode_write;
      for (int unsigned i = 0; i < CFG.num_sms; i++) begin
        if (mode_write[i]) begin
          mode_request[i] <= 1'b1;
        end else if (mode_applied[i] && !mode_write_last[i]) begin
          mode_request[i] <= 1'b0;
        end
      end
    end
  end

  assign carve_ways_shadow = carve;
  assign aperture_base_shadow = {aperture_base, 12'h000};
  assign aperture_limit_shadow = {aperture_limit, 12'hFFF};

  assign hash_request = hash_shadow;

  // maintenance command and status, busy and done change at the same edge
  assign maint_command = write_ok && word == AddrMaintCmd;
  assign maint_command_op = rvm_maint_op_e'(pwdata[1:0]);

  // The start reaches the sequencer a cycle after the transfer, so that no path runs from the
  // apb inputs into it. Busy is set at the transfer itself, and the sequencer samples the range
  // and hash registers before any later apb write can land.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_start <= 1'b0;
      maint_op    <= RVM_MAINT_WB_ALL;
    end else begin
      maint_start <= maint_command;
      if (maint_command) maint_op <= maint_command_op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_last_op    <= RVM_MAINT_WB_ALL;
      maint_busy       <= 1'b0;
      maint_finished   <= 1'b0;
      range_base_low   <= '0;
      range_limit_low  <= '0;
      range_base_high  <= '0;
      range_limit_high <= '0;
      scrub_interval   <= '0;
    end else begin
      if (maint_command) begin
        maint_last_op  <= maint_command_op;
        maint_busy     <= 1'b1;
        maint_finished <= 1'b0;
      end else if (maint_done) begin
        maint_busy     <= 1'b0;
        maint_finished <= 1'b1;
      end
      if (write_ok && word == AddrMaintRangeBase) range_base_low <= pwdata[31:7];
      if (write_ok && word == AddrMaintRangeLimit) range_limit_low <= pwdata[31:7];
      if (write_ok && word == AddrMaintRangeHi) begin
        range_base_high  <= pwdata[7:0];
        range_limit_high <= pwdata[15:8];
      end
      if (write_ok && word == AddrScrubInterval) scrub_interval <= pwdata[ScrubIntervalW-1:0];
    end
  end

  assign maint_range_base  = {range_base_high, range_base_low};
  assign maint_range_limit = {range_limit_high, range_limit_low};

  // event counters
  always_comb begin
    counter_events = '0;
    for (int unsigned sm = 0; sm < CFG.num_sms; sm++) begin
      counter_events[CountL1Hit][sm]    = l1_events[sm].hit;
      counter_events[CountL1Miss][sm]   = l1_events[sm].miss;
      counter_events[CountL1Parity][sm] = l1_events[sm].parity;
    end
    for (int unsigned slice = 0; slice < CFG.num_slices; slice++) begin
      counter_events[CountL2Hit][slice]              = l2_events[slice].hit;
      counter_events[CountL2Miss][slice]             = l2_events[slice].miss;
      counter_events[CountEccCorrected][slice]       = l2_events[slice].ecc_corrected;
      counter_events[CountEccUncorrectable][slice]   = l2_events[slice].ecc_uncorrectable;
      counter_events[CountReplay][slice]             = l2_events[slice].replay;
      counter_events[CountScrubPass][slice]          = l2_events[slice].scrub_pass;
      counter_events[CountScrubCorrected][slice]     = l2_events[slice].scrub_corrected;
      counter_events[CountScrubUncorrectable][slice] = l2_events[slice].scrub_uncorrectable;
    end
    for (int unsigned port = 0; port < CFG.num_ports; port++) begin
      counter_events[CountAxiRead][port]  = axi_read_beat[port];
      counter_events[CountAxiWrite][port] = axi_write_beat[port];
    end
    counter_events[CountXbarStall][0] = xbar_stall;
    counter_events[CountMaintDone][0] = maint_done;
  end

  assign counter_clear = write_ok && word == AddrCounterCtrl && pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_freeze <= 1'b0;
      counter_high   <= '0;
    end else begin
      if (write_ok && word == AddrCounterCtrl) counter_freeze <= pwdata[0];
      if (read && !error && counter_hit && !word[0]) begin
        counter_high <= counter_value[counter_index][CounterW-1:32];
      end
    end
  end

  rvm_csr_counters #(
      .COUNTERS(Counters),
      .SOURCES (EventW),
      .WIDTH   (CounterW)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .events(counter_events),
      .freeze(counter_freeze),
      .clear (counter_clear),
      .value (counter_value)
  );

  // error-record queue
  assign err_ready = rst_n;
  assign record_arrive = err_valid && err_ready;
  assign record_push = record_arrive && queue_push_ready;
  assign record_drop = record_arrive && !queue_push_ready;
  assign record_fatal = record_arrive && (err.uncontained || err.event_type == RVM_EV_LOST_WRITE);
  assign queue_pop = read && !error && word == AddrErrAddrHi && queue_valid;

  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(CFG.err_queue_depth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_push),
      .push_ready(queue_push_ready),
      .push_data (err),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // drops at the queue and at the sources, a drop in the cycle of the clearing write is still counted
  assign overflow_add  = OverflowW'(record_drop) + OverflowW'(err_lost);
  assign overflow_base = (write_ok && word == AddrErrOverflow) ? '0 : overflow_count;
  assign overflow_sum  = {1'b0, overflow_base} + {1'b0, overflow_add};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count <= '0;
    end else begin
      overflow_count <= overflow_sum[OverflowW] ? '1 : overflow_sum[OverflowW-1:0];
    end
  end

  // uncorrectable errors, from records and from the slice events
  assign record_uncorrectable = record_arrive
      && (err.event_type == RVM_EV_ECC_DOUBLE || err.event_type == RVM_EV_TAG_DOUBLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_uncorrectable <= 1'b0;
    end else begin
      slice_uncorrectable <= |counter_events[CountEccUncorrectable]
          || |counter_events[CountScrubUncorrectable];
    end
  end

  // interrupts, a set wins over a clear in the same cycle
  always_comb begin
    irq_set                   = '0;
    irq_set[IrqRecord]        = record_push;
    irq_set[IrqOverflow]      = record_drop || err_lost != '0;
    irq_set[IrqFatal]         = record_fatal;
    irq_set[IrqMaint]         = maint_done;
    irq_set[IrqUncorrectable] = record_uncorrectable || slice_uncorrectable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      if (write_ok && word == AddrIrqStatus) begin
        irq_status <= (irq_status & ~pwdata[IrqW-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write_ok && word == AddrIrqEnable) irq_enable <= pwdata[IrqW-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

`ifndef SYNTHESIS
  logic [RVM_APB_ADDR_W+32:0] apb_request;
  logic                       overflow_clear;
  logic                       queue_full;

  assign apb_request    = {paddr, pwrite, pwdata};
  assign overflow_clear = write_ok && word == AddrErrOverflow;
  assign queue_full     = queue_count == QueueCountW'(CFG.err_queue_depth);

  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("rvm_csr: penable without psel");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("rvm_csr: setup phase not followed by access phase");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(apb_request))
  else $error("rvm_csr: apb request changed in access phase");
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("rvm_csr: pslverr outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) pready)
  else $error("rvm_csr: wait state inserted");
  assert property (@(posedge clk) disable iff (!rst_n) (mode_applied & ~mode_request) == '0)
  else $error("rvm_csr: mode applied without a request");
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid)
  else $error("rvm_csr: pop of an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n) record_drop |-> queue_full)
  else $error("rvm_csr: record dropped with room in the queue");
  assert property (@(posedge clk) disable iff (!rst_n) record_drop || err_lost != '0 |=> overflow_count != '0)
  else $error("rvm_csr: dropped record not counted");
  assert property (@(posedge clk) disable iff (!rst_n) maint_command |-> !maint_busy)
  else $error("rvm_csr: maintenance command accepted while busy");
  assert property (@(posedge clk) disable iff (!rst_n) maint_command |=> maint_start && maint_busy)
  else $error("rvm_csr: maintenance command not passed on in the next cycle");
  assert property (@(posedge clk) disable iff (!rst_n) maint_start |-> $past(maint_command))
  else $error("rvm_csr: maintenance started without a command");
  assert property (@(posedge clk) disable iff (!rst_n) maint_done |-> maint_busy)
  else $error("rvm_csr: maintenance done without an operation");
  assert property (@(posedge clk) disable iff (!rst_n)
    !overflow_clear && overflow_count == '1 |=> overflow_count == '1)
  else $error("rvm_csr: overflow count wrapped");
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> |irq_status)
  else $error("rvm_csr: interrupt event lost");

  for (genvar i = 0; i < CFG.num_sms; i++) begin : gen_carve_check
    assert property (@(posedge clk) disable iff (!rst_n) carve[i] <= CarveWaysMax)
    else $error("rvm_csr: carve-out shadow of sm %0d out of range", i);
  end
`endif

endmodule
