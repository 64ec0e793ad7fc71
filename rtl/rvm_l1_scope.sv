module rvm_l1_scope
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      l2_ready,

    // counts and fences from the coalescer
    input  logic                      count_valid,
    input  rvm_warp_t                 count_warp,
    input  logic [5:0]                count_writes,
    input  logic                      count_read,
    input  logic                      fence_valid,
    output logic                      fence_ready,
    input  rvm_l1_fence_t             fence,
    output logic [CFG.num_warps-1:0]  fence_open,

    // write acknowledgments and atomic responses, one per response port
    input  logic [1:0]                ack_valid,
    input  rvm_warp_t                 ack_warp         [2],
    input  logic [1:0]                ack_error,

    // loads and atomics returned to the sm
    input  logic                      read_done_valid,
    input  rvm_warp_t                 read_done_warp,

    // fence completions
    output logic                      fence_rsp_valid,
    input  logic                      fence_rsp_ready,
    output rvm_l1_fence_rsp_t         fence_rsp,

    // flash invalidation and system invalidates
    output logic                      invalidate,
    output logic                      sysinv_valid,
    input  logic                      sysinv_ready,
    output logic [RVM_SLICE_W-1:0]    sysinv_slice,
    input  logic [1:0]                sysinv_ack,

    // modes
    input  logic                      mode_request,
    output logic                      mode_applied,
    input  logic [2:0]                carve_ways_shadow,
    input  rvm_addr_t                 aperture_base_shadow,
    input  rvm_addr_t                 aperture_limit_shadow,
    output logic [2:0]                carve_ways,
    output rvm_addr_t                 aperture_base,
    output rvm_addr_t                 aperture_limit,
    output logic                      hold,
    input  logic                      l1_idle
);

endmodule
