module rvm_mem_port
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input  logic                   clk,
    input  logic                   rst_n,

    // slices 2k and 2k+1
    input  logic             [1:0] rd_req_valid,
    output logic             [1:0] rd_req_ready,
    input  rvm_mem_rd_req_t        rd_req         [2],
    output logic             [1:0] rd_rsp_valid,
    output rvm_mem_rd_rsp_t        rd_rsp         [2],
    input  logic             [1:0] wr_req_valid,
    output logic             [1:0] wr_req_ready,
    input  rvm_mem_wr_req_t        wr_req         [2],
    input  logic             [1:0] wr_data_valid,
    output logic             [1:0] wr_data_ready,
    input  rvm_mem_wr_data_t       wr_data        [2],
    output logic             [1:0] wr_rsp_valid,
    output rvm_mem_wr_rsp_t        wr_rsp         [2],

    // axi4 master
    output logic                   axi_aw_valid,
    input  logic                   axi_aw_ready,
    output rvm_axi_aw_t            axi_aw,
    output logic                   axi_w_valid,
    input  logic                   axi_w_ready,
    output rvm_axi_w_t             axi_w,
    input  logic                   axi_b_valid,
    output logic                   axi_b_ready,
    input  rvm_axi_b_t             axi_b,
    output logic                   axi_ar_valid,
    input  logic                   axi_ar_ready,
    output rvm_axi_ar_t            axi_ar,
    input  logic                   axi_r_valid,
    output logic                   axi_r_ready,
    input  rvm_axi_r_t             axi_r
);

endmodule
