module rvm_mem_port_block
  import rvm_pkg::*;
#(
    localparam rvm_cfg_t CFG = RVM_CFG_SMALL
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic             [1:0] rd_req_valid,
    output logic             [1:0] rd_req_ready,
    input  rvm_mem_rd_req_t  [1:0] rd_req,
    output logic             [1:0] rd_rsp_valid,
    output rvm_mem_rd_rsp_t  [1:0] rd_rsp,
    input  logic             [1:0] wr_req_valid,
    output logic             [1:0] wr_req_ready,
    input  rvm_mem_wr_req_t  [1:0] wr_req,
    input  logic             [1:0] wr_data_valid,
    output logic             [1:0] wr_data_ready,
    input  rvm_mem_wr_data_t [1:0] wr_data,
    output logic             [1:0] wr_rsp_valid,
    output rvm_mem_wr_rsp_t  [1:0] wr_rsp,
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

  rvm_mem_rd_req_t  rd_req_array [2];
  rvm_mem_rd_rsp_t  rd_rsp_array [2];
  rvm_mem_wr_req_t  wr_req_array [2];
  rvm_mem_wr_data_t wr_data_array[2];
  rvm_mem_wr_rsp_t  wr_rsp_array [2];

  for (genvar slice = 0; slice < 2; slice++) begin : g_slice
    assign rd_req_array[slice]  = rd_req[slice];
    assign wr_req_array[slice]  = wr_req[slice];
    assign wr_data_array[slice] = wr_data[slice];
    assign rd_rsp[slice]        = rd_rsp_array[slice];
    assign wr_rsp[slice]        = wr_rsp_array[slice];
  end

  rvm_mem_port #(
      .CFG(CFG)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req_array),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rd_rsp_array),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req_array),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data_array),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp       (wr_rsp_array),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw_ready (axi_aw_ready),
      .axi_aw       (axi_aw),
      .axi_w_valid  (axi_w_valid),
      .axi_w_ready  (axi_w_ready),
      .axi_w        (axi_w),
      .axi_b_valid  (axi_b_valid),
      .axi_b_ready  (axi_b_ready),
      .axi_b        (axi_b),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar_ready (axi_ar_ready),
      .axi_ar       (axi_ar),
      .axi_r_valid  (axi_r_valid),
      .axi_r_ready  (axi_r_ready),
      .axi_r        (axi_r)
  );

endmodule
