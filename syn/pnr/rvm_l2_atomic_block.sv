module rvm_l2_atomic_block
  import rvm_pkg::*;
#(
    localparam rvm_cfg_t    CFG    = RVM_CFG_SMALL,
    // the slice presents an op one cycle after its data read, so it forwards over one cycle
    localparam int unsigned Window = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     op_valid,
    input  rvm_l2_amo_op_t           op,
    output logic                     result_valid,
    output rvm_l2_amo_result_t       result,
    output logic               [3:0] busy_valid,
    output rvm_l2_amo_key_t    [3:0] busy_key
);

  rvm_l2_amo_key_t key[4];

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    assign busy_key[slot] = key[slot];
  end

  rvm_l2_atomic #(
      .CFG       (CFG),
      .FWD_WINDOW(Window)
  ) u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .result_valid(result_valid),
      .result      (result),
      .busy_valid  (busy_valid),
      .busy_key    (key)
  );

endmodule
