module rvm_coalescer
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG      = RVM_CFG_DEFAULT,
    parameter type      sm_req_t = rvm_sm_req_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [RVM_SM_W-1:0]       sm_id,

    // sm request port
    input  logic                      req_valid,
    output logic                      req_ready,
    input  sm_req_t                   req,

    // active modes and port hold from the scope engine
    input  logic [2:0]                carve_ways,
    input  rvm_addr_t                 aperture_base,
    input  rvm_addr_t                 aperture_limit,
    input  logic                      hold,
    input  logic [CFG.num_warps-1:0]  fence_open,

    // pending request table
    output logic                      prt_alloc_valid,
    input  logic                      prt_alloc_ready,
    input  logic [RVM_PRT_W-1:0]      prt_alloc_index,
    output rvm_prt_entry_t            prt_alloc_entry,
    output logic                      prt_line_valid,
    output logic [RVM_PRT_W-1:0]      prt_line_index,
    output logic                      prt_line_last,

    // answer for the failed lanes
    output logic                      err_beat_valid,
    input  logic                      err_beat_ready,
    output rvm_l1_beat_t              err_beat,

    // line requests
    output logic                      lreq_valid,
    input  logic                      lreq_ready,
    output rvm_l1_lreq_t              lreq,

    // counts and fences toward the scope engine
    output logic                      count_valid,
    output rvm_warp_t                 count_warp,
    output logic [5:0]                count_writes,
    output logic                      count_read,
    output logic                      fence_valid,
    input  logic                      fence_ready,
    output rvm_l1_fence_t             fence,

    // error record of a malformed request
    output logic                      err_valid,
    input  logic                      err_ready,
    output rvm_err_rec_t              err
);

endmodule
