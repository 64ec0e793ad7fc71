module rvm_mem_port
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // slices 2k and 2k+1
    input  logic             [1:0] rd_req_valid,
    output logic             [1:0] rd_req_ready,
    input  rvm_mem_rd_req_t        rd_req       [2],
    output logic             [1:0] rd_rsp_valid,
    output rvm_mem_rd_rsp_t        rd_rsp       [2],
    input  logic             [1:0] wr_req_valid,
    output logic             [1:0] wr_req_ready,
    input  rvm_mem_wr_req_t        wr_req       [2],
    input  logic             [1:0] wr_data_valid,
    output logic             [1:0] wr_data_ready,
    input  rvm_mem_wr_data_t       wr_data      [2],
    output logic             [1:0] wr_rsp_valid,
    output rvm_mem_wr_rsp_t        wr_rsp       [2],

    // axi4 master
    output logic        axi_aw_valid,
    input  logic        axi_aw_ready,
    output rvm_axi_aw_t axi_aw,
    output logic        axi_w_valid,
    input  logic        axi_w_ready,
    output rvm_axi_w_t  axi_w,
    input  logic        axi_b_valid,
    output logic        axi_b_ready,
    input  rvm_axi_b_t  axi_b,
    output logic        axi_ar_valid,
    input  logic        axi_ar_ready,
    output rvm_axi_ar_t axi_ar,
    input  logic        axi_r_valid,
    output logic        axi_r_ready,
    input  rvm_axi_r_t  axi_r
);

  localparam int unsigned RdReqW = $bits(rvm_mem_rd_req_t);
  localparam int unsigned RdRspW = $bits(rvm_mem_rd_rsp_t);
  localparam int unsigned WrReqW = $bits(rvm_mem_wr_req_t);
  localparam int unsigned WrDataW = $bits(rvm_mem_wr_data_t);
  localparam int unsigned WrRspW = $bits(rvm_mem_wr_rsp_t);

  logic [ 2*RdReqW-1:0] rd_req_bits;
  logic [ 2*RdRspW-1:0] rd_rsp_bits;
  logic [ 2*WrReqW-1:0] wr_req_bits;
  logic [2*WrDataW-1:0] wr_data_bits;
  logic [ 2*WrRspW-1:0] wr_rsp_bits;

  if (CFG != RVM_CFG_SMALL) begin : g_size_check
    $error("rvm_mem_port: the netlist is mapped for the two-SM configuration");
  end

  for (genvar i = 0; i < 2; i++) begin : g_slice
    assign rd_req_bits[i*RdReqW+:RdReqW] = rd_req[i];
    assign wr_req_bits[i*WrReqW+:WrReqW] = wr_req[i];
    assign wr_data_bits[i*WrDataW+:WrDataW] = wr_data[i];
    assign rd_rsp[i] = rd_rsp_bits[i*RdRspW+:RdRspW];
    assign wr_rsp[i] = wr_rsp_bits[i*WrRspW+:WrRspW];
  end

  rvm_mem_port_block u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req_bits),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rd_rsp_bits),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req_bits),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data_bits),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp       (wr_rsp_bits),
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
