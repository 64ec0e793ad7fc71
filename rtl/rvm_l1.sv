module rvm_l1
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      sm_req_t   = rvm_sm_req_t,
    parameter type      sm_rsp_t   = rvm_sm_rsp_t,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [RVM_SM_W-1:0]     sm_id,
    input  logic                    l2_ready,

    // sm port
    input  logic                    sm_req_valid,
    output logic                    sm_req_ready,
    input  sm_req_t                 sm_req,
    output logic                    sm_rsp_valid,
    input  logic                    sm_rsp_ready,
    output sm_rsp_t                 sm_rsp,

    // shadow modes and their apply handshake
    input  logic                    mode_request,
    output logic                    mode_applied,
    input  logic [2:0]              carve_ways_shadow,
    input  rvm_addr_t               aperture_base_shadow,
    input  rvm_addr_t               aperture_limit_shadow,
    input  logic                    hash_select,

    // request network
    output logic                    net_req_valid,
    output req_flit_t               net_req,
    input  logic                    net_req_credit,

    // response network, two ports without ready
    input  logic [1:0]              net_rsp_valid,
    input  rsp_flit_t               net_rsp          [2],

    // error records
    output logic                    err_valid,
    input  logic                    err_ready,
    output rvm_err_rec_t            err,

    output logic                    idle
);

endmodule
