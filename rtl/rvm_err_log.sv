module rvm_err_log
  import rvm_pkg::*;
#(
    parameter int unsigned SOURCES = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [SOURCES-1:0]   in_valid,
    output logic [SOURCES-1:0]   in_ready,
    input  rvm_err_rec_t         in_rec     [SOURCES],
    output logic                 out_valid,
    input  logic                 out_ready,
    output rvm_err_rec_t         out_rec
);

endmodule
