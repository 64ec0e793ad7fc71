module rvm_err_log_block
  import rvm_pkg::*;
#(
    localparam rvm_cfg_t    CFG     = RVM_CFG_SMALL,
    localparam int unsigned Sources = CFG.num_sms + CFG.num_slices,
    localparam int unsigned LostW   = $clog2(Sources * ((1 << RVM_ERR_DROP_W) - 1) + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [Sources-1:0] in_valid,
    output logic          [Sources-1:0] in_ready,
    input  rvm_err_rec_t  [Sources-1:0] in_rec,
    input  rvm_err_drop_t [Sources-1:0] in_dropped,
    output logic                        out_valid,
    input  logic                        out_ready,
    output rvm_err_rec_t                out_rec,
    output logic          [  LostW-1:0] lost
);

  rvm_err_rec_t  rec    [Sources];
  rvm_err_drop_t dropped[Sources];

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign rec[source]     = in_rec[source];
    assign dropped[source] = in_dropped[source];
  end

  rvm_err_log #(
      .SOURCES(Sources)
  ) u_err_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_rec    (rec),
      .in_dropped(dropped),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_rec   (out_rec),
      .lost      (lost)
  );

endmodule
