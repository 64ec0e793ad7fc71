module rvm_csr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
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
    output logic                             hash_select,

    // error records from the funnel
    input  logic         err_valid,
    output logic         err_ready,
    input  rvm_err_rec_t err,

    output logic irq
);

  localparam int unsigned WordW = RVM_APB_ADDR_W - 2;
  localparam int unsigned PageW = RVM_ADDR_W - 12;
  localparam int unsigned QueueCountW = $clog2(CFG.err_queue_depth + 1);
  localparam int unsigned OverflowW = 16;
  localparam int unsigned IrqW = 3;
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

  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WC,
    ACCESS_NONE
  } access_e;

  logic                                active;
  logic                                transfer;
  logic                                write;
  logic                                read;
  logic         [      WordW-1:0]      word;
  access_e                             access;
  logic                                carve_hit;
  logic         [   SmIndexW-1:0]      carve_index;
  logic         [           31:0]      read_value;
  logic                                error;
  logic                                write_ok;

  logic         [      PageW-1:0]      aperture_base;
  logic         [      PageW-1:0]      aperture_limit;
  logic                                hash_shadow;
  logic         [CFG.num_sms-1:0][2:0] carve;
  logic         [  OverflowW-1:0]      overflow_count;
  logic         [       IrqW-1:0]      irq_status;
  logic         [       IrqW-1:0]      irq_enable;

  logic                                record_arrive;
  logic                                record_push;
  logic                                record_drop;
  logic                                record_fatal;
  logic                                queue_push_ready;
  logic                                queue_valid;
  logic                                queue_pop;
  rvm_err_rec_t                        queue_head;
  logic         [QueueCountW-1:0]      queue_count;
  logic         [       IrqW-1:0]      irq_set;

  logic                                unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

  // apb decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  assign pready      = active;
  assign transfer    = psel && penable && active;
  assign write       = transfer && pwrite;
  assign read        = transfer && !pwrite;
  assign word        = paddr[RVM_APB_ADDR_W-1:2];
  assign carve_hit   = (word >= AddrCarve) && (word < AddrCarve + WordW'(CFG.num_sms));
  assign carve_index = SmIndexW'(word - AddrCarve);

  always_comb begin
    access = ACCESS_NONE;
    unique case (word)
      AddrId, AddrVersion, AddrConfig, AddrModePending: access = ACCESS_RO;
      AddrErrStatus, AddrErrInfo, AddrErrAddrLo, AddrErrAddrHi: access = ACCESS_RO;
      AddrApertureBase, AddrApertureLimit, AddrHash, AddrIrqEnable: access = ACCESS_RW;
      AddrIrqStatus: access = ACCESS_W1C;
      AddrErrOverflow: access = ACCESS_WC;
      default: if (carve_hit) access = ACCESS_RW;
    endcase
  end

  always_comb begin
    error = 1'b0;
    if (access == ACCESS_NONE) begin
      error = 1'b1;
    end else if (pwrite) begin
      if (access == ACCESS_RO || pstrb != 4'hF) error = 1'b1;
      if (carve_hit && pwdata[2:0] > CarveWaysMax) error = 1'b1;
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
      AddrHash: read_value = {23'd0, hash_select, 7'd0, hash_shadow};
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
      default:
      if (carve_hit) read_value = {23'd0, mode_request[carve_index], 5'd0, carve[carve_index]};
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

  // a write in the cycle of an apply keeps the request, the l1 latched the older value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_request <= '0;
    end else begin
      for (int unsigned i = 0; i < CFG.num_sms; i++) begin
        if (write_ok && (word == AddrApertureBase || word == AddrApertureLimit)) begin
          mode_request[i] <= 1'b1;
        end else if (write_ok && carve_hit && carve_index == SmIndexW'(i)) begin
          mode_request[i] <= 1'b1;
        end else if (mode_applied[i]) begin
          mode_request[i] <= 1'b0;
        end
      end
    end
  end

  assign carve_ways_shadow = carve;
  assign aperture_base_shadow = {aperture_base, 12'h000};
  assign aperture_limit_shadow = {aperture_limit, 12'hFFF};

  // the hash apply sequence is not built, so the reset hash stays active
  assign hash_select = 1'b0;

  // error-record queue
  assign err_ready = active;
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

  // a drop in the cycle of the clearing write is still counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count <= '0;
    end else begin
      if (write_ok && word == AddrErrOverflow) begin
        overflow_count <= OverflowW'(record_drop);
      end else if (record_drop && overflow_count != '1) begin
        overflow_count <= overflow_count + 1'b1;
      end
    end
  end

  // interrupts, a set wins over a clear in the same cycle
  always_comb begin
    irq_set              = '0;
    irq_set[IrqRecord]   = record_push;
    irq_set[IrqOverflow] = record_drop;
    irq_set[IrqFatal]    = record_fatal;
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
  assert property (@(posedge clk) disable iff (!rst_n) active |-> pready)
  else $error("rvm_csr: wait state inserted");
  assert property (@(posedge clk) disable iff (!rst_n) (mode_applied & ~mode_request) == '0)
  else $error("rvm_csr: mode applied without a request");
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid)
  else $error("rvm_csr: pop of an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n) record_drop |-> queue_full)
  else $error("rvm_csr: record dropped with room in the queue");
  assert property (@(posedge clk) disable iff (!rst_n) record_drop |=> overflow_count != '0)
  else $error("rvm_csr: dropped record not counted");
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
