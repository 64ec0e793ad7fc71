module rvm_l2_atomic
  import rvm_pkg::*;
  import rvm_l2_atomic_fp_pkg::*;
#(
    parameter rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter int unsigned FWD_WINDOW = 4
) (
    input logic clk,
    input logic rst_n,

    // operation with its sector as read from the data array
    input logic           op_valid,
    input rvm_l2_amo_op_t op,

    // result, to be written back to the array in the cycle it is valid
    output logic               result_valid,
    output rvm_l2_amo_result_t result,

    // sectors with an operation in flight, for the slice's line hazard check
    output logic            [3:0] busy_valid,
    output rvm_l2_amo_key_t       busy_key  [4]
);

  localparam int unsigned KeyW = $bits(rvm_l2_amo_key_t);

  logic [4*KeyW-1:0] key_bits;

  if (CFG != RVM_CFG_SMALL || FWD_WINDOW != 1) begin : g_size_check
    $error("rvm_l2_atomic: the netlist is mapped for the two-SM configuration");
  end

  for (genvar i = 0; i < 4; i++) begin : g_key
    assign busy_key[i] = key_bits[i*KeyW+:KeyW];
  end

  rvm_l2_atomic_block u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .result_valid(result_valid),
      .result      (result),
      .busy_valid  (busy_valid),
      .busy_key    (key_bits)
  );

endmodule
