module rvm_err_log
  import rvm_pkg::*;
#(
    parameter  int unsigned SOURCES = 32,
    localparam int unsigned LostW   = $clog2(SOURCES * ((1 << RVM_ERR_DROP_W) - 1) + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [SOURCES-1:0] in_valid,
    output logic          [SOURCES-1:0] in_ready,
    input  rvm_err_rec_t                in_rec    [SOURCES],
    input  rvm_err_drop_t               in_dropped[SOURCES],
    output logic                        out_valid,
    input  logic                        out_ready,
    output rvm_err_rec_t                out_rec,
    output logic          [  LostW-1:0] lost
);

  localparam int unsigned RecW = $bits(rvm_err_rec_t);

  logic [          SOURCES*RecW-1:0] rec_bits;
  logic [SOURCES*RVM_ERR_DROP_W-1:0] dropped_bits;

  if (SOURCES != RVM_CFG_SMALL.num_sms + RVM_CFG_SMALL.num_slices) begin : g_size_check
    $error("rvm_err_log: the netlist is mapped for the two-SM configuration");
  end

  for (genvar i = 0; i < SOURCES; i++) begin : g_source
    assign rec_bits[i*RecW+:RecW] = in_rec[i];
    assign dropped_bits[i*RVM_ERR_DROP_W+:RVM_ERR_DROP_W] = in_dropped[i];
  end

  rvm_err_log_block u_block (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_rec    (rec_bits),
      .in_dropped(dropped_bits),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_rec   (out_rec),
      .lost      (lost)
  );

endmodule
