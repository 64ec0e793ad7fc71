module rvm_xbar
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input  logic                          clk,
    input  logic                          rst_n,

    // request network, l1 sources hold credits for their input buffers
    input  logic      [CFG.num_sms-1:0]    req_in_valid,
    input  req_flit_t                      req_in         [CFG.num_sms],
    output logic      [CFG.num_sms-1:0]    req_in_credit,
    output logic      [CFG.num_slices-1:0] req_out_valid,
    output req_flit_t                      req_out        [CFG.num_slices],
    input  logic      [CFG.num_slices-1:0] req_out_credit,

    // response network, outputs {sm, port} without ready
    input  logic      [CFG.num_slices-1:0] rsp_in_valid,
    input  rsp_flit_t                      rsp_in         [CFG.num_slices],
    output logic      [CFG.num_slices-1:0] rsp_in_credit,
    output logic      [2*CFG.num_sms-1:0]  rsp_out_valid,
    output rsp_flit_t                      rsp_out        [2*CFG.num_sms]
);

endmodule
