module rvm_l2_slice
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [RVM_SLICE_W-1:0] slice_id,
    output logic                   init_done,

    // request network side, the crossbar holds credits for the input queue
    input  logic                   req_valid,
    input  req_flit_t              req,
    output logic                   req_credit,

    // response network side, the slice holds credits for the crossbar input buffer
    output logic                   rsp_valid,
    output rsp_flit_t              rsp,
    input  logic                   rsp_credit,

    // memory port
    output logic                   rd_req_valid,
    input  logic                   rd_req_ready,
    output rvm_mem_rd_req_t        rd_req,
    input  logic                   rd_rsp_valid,
    input  rvm_mem_rd_rsp_t        rd_rsp,
    output logic                   wr_req_valid,
    input  logic                   wr_req_ready,
    output rvm_mem_wr_req_t        wr_req,
    output logic                   wr_data_valid,
    input  logic                   wr_data_ready,
    output rvm_mem_wr_data_t       wr_data,
    input  logic                   wr_rsp_valid,
    input  rvm_mem_wr_rsp_t        wr_rsp,

    // error records
    output logic                   err_valid,
    input  logic                   err_ready,
    output rvm_err_rec_t           err
);

endmodule
