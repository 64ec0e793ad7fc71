module rvm_l1_bank_stage
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter  rvm_cfg_t CFG    = RVM_CFG_DEFAULT,
    localparam type      plan_t = rvm_l1_pipe_types#(CFG)::plan_t
) (
    input logic clk,
    input logic rst_n,

    input  logic              in_valid,
    input  rvm_l1_bank_pass_t in_pass,
    input  logic              in_hit,
    input  rvm_sector_mask_t  in_failed,
    input  plan_t             in_plan,
    output logic              out_valid,
    output rvm_l1_bank_pass_t out_pass,
    output logic              out_hit,
    output rvm_sector_mask_t  out_failed,
    output plan_t             out_plan
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_pass   <= '0;
      out_hit    <= 1'b0;
      out_failed <= '0;
      out_plan   <= '0;
    end else begin
      out_valid <= in_valid;
      if (in_valid) begin
        out_pass   <= in_pass;
        out_hit    <= in_hit;
        out_failed <= in_failed;
        out_plan   <= in_plan;
      end
    end
  end

endmodule
