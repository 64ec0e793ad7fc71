module rvm_l1_pass_stage
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter  rvm_cfg_t CFG    = RVM_CFG_DEFAULT,
    localparam type      pass_t = rvm_l1_pipe_types#(CFG)::pass_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    input  pass_t in_pass,
    output logic  out_valid,
    output pass_t out_pass
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_pass  <= '0;
    end else begin
      out_valid <= in_valid;
      if (in_valid) out_pass <= in_pass;
    end
  end

endmodule
