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

  localparam int unsigned L1EventW = $bits(rvm_l1_events_t);
  localparam int unsigned L2EventW = $bits(rvm_l2_events_t);

  logic [   CFG.num_sms*L1EventW-1:0] l1_event_bits;
  logic [CFG.num_slices*L2EventW-1:0] l2_event_bits;

  if (CFG != RVM_CFG_SMALL) begin : g_size_check
    $error("rvm_csr: the netlist is mapped for the two-SM configuration");
  end

  for (genvar i = 0; i < CFG.num_sms; i++) begin : g_sm
    assign l1_event_bits[i*L1EventW+:L1EventW] = l1_events[i];
  end

  for (genvar i = 0; i < CFG.num_slices; i++) begin : g_slice
    assign l2_event_bits[i*L2EventW+:L2EventW] = l2_events[i];
  end

  rvm_csr_block u_block (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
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
      .hash_active          (hash_active),
      .scrub_interval       (scrub_interval),
      .l1_events            (l1_event_bits),
      .l2_events            (l2_event_bits),
      .axi_read_beat        (axi_read_beat),
      .axi_write_beat       (axi_write_beat),
      .xbar_stall           (xbar_stall),
      .err_valid            (err_valid),
      .err_ready            (err_ready),
      .err                  (err),
      .err_lost             (err_lost),
      .irq                  (irq)
  );

endmodule
