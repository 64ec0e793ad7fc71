module rvm_l2_atomic
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter int unsigned FWD_WINDOW = 4
) (
    input  logic               clk,
    input  logic               rst_n,

    // operation with its sector as read from the data array
    input  logic               op_valid,
    input  rvm_l2_amo_op_t     op,

    // result, to be written back to the array in the cycle it is valid
    output logic               result_valid,
    output rvm_l2_amo_result_t result,

    // sectors with an operation in flight, for the slice's line hazard check
    output logic [3:0]         busy_valid,
    output rvm_l2_amo_key_t    busy_key      [4]
);

endmodule
