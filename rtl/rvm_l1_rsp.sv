module rvm_l1_rsp
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG      = RVM_CFG_DEFAULT,
    parameter type      sm_rsp_t = rvm_sm_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,

    // pending request table
    input  logic                      prt_alloc_valid,
    output logic                      prt_alloc_ready,
    output logic [RVM_PRT_W-1:0]      prt_alloc_index,
    input  rvm_prt_entry_t            prt_alloc_entry,
    input  logic                      prt_line_valid,
    input  logic [RVM_PRT_W-1:0]      prt_line_index,
    input  logic                      prt_line_last,

    // beats
    input  logic                      err_beat_valid,
    output logic                      err_beat_ready,
    input  rvm_l1_beat_t              err_beat,
    input  logic                      beat_valid,
    output logic                      beat_ready,
    input  rvm_l1_beat_t              beat,
    input  logic                      fence_rsp_valid,
    output logic                      fence_rsp_ready,
    input  rvm_l1_fence_rsp_t         fence_rsp,

    // returned loads and atomics
    output logic                      read_done_valid,
    output rvm_warp_t                 read_done_warp,

    // sm response port
    output logic                      rsp_valid,
    input  logic                      rsp_ready,
    output sm_rsp_t                   rsp,

    output logic                      idle
);

endmodule
