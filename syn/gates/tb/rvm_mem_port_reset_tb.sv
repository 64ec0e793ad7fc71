`timescale 1ns / 10ps

module rvm_mem_port_reset_tb;

  localparam int unsigned Slices = 2;
  localparam int unsigned Checks = 10;

  logic              clk;
  logic              rst_n;
  logic              checking;
  logic              ready;
  logic [Checks-1:0] unknown;
  logic [Slices-1:0] rd_req_ready;
  logic [Slices-1:0] rd_rsp_valid;
  logic [Slices-1:0] wr_req_ready;
  logic [Slices-1:0] wr_data_ready;
  logic [Slices-1:0] wr_rsp_valid;
  logic              axi_aw_valid;
  logic              axi_w_valid;
  logic              axi_b_ready;
  logic              axi_ar_valid;
  logic              axi_r_ready;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_mem_port")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (ready),
      .failed  (|unknown)
  );

  // slices and memory idle, payloads unknown
  rvm_mem_port_block u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid ('0),
      .rd_req_ready (rd_req_ready),
      .rd_req       ('x),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (),
      .wr_req_valid ('0),
      .wr_req_ready (wr_req_ready),
      .wr_req       ('x),
      .wr_data_valid('0),
      .wr_data_ready(wr_data_ready),
      .wr_data      ('x),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp       (),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw_ready (ready),
      .axi_aw       (),
      .axi_w_valid  (axi_w_valid),
      .axi_w_ready  (ready),
      .axi_w        (),
      .axi_b_valid  (1'b0),
      .axi_b_ready  (axi_b_ready),
      .axi_b        ('x),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar_ready (ready),
      .axi_ar       (),
      .axi_r_valid  (1'b0),
      .axi_r_ready  (axi_r_ready),
      .axi_r        ('x)
  );

  rvm_gates_known #(
      .NAME ("rd_req_ready"),
      .WIDTH(Slices)
  ) u_rd_req_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (rd_req_ready),
      .unknown (unknown[0])
  );

  rvm_gates_known #(
      .NAME ("rd_rsp_valid"),
      .WIDTH(Slices)
  ) u_rd_rsp_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (rd_rsp_valid),
      .unknown (unknown[1])
  );

  rvm_gates_known #(
      .NAME ("wr_req_ready"),
      .WIDTH(Slices)
  ) u_wr_req_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (wr_req_ready),
      .unknown (unknown[2])
  );

  rvm_gates_known #(
      .NAME ("wr_data_ready"),
      .WIDTH(Slices)
  ) u_wr_data_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (wr_data_ready),
      .unknown (unknown[3])
  );

  rvm_gates_known #(
      .NAME ("wr_rsp_valid"),
      .WIDTH(Slices)
  ) u_wr_rsp_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (wr_rsp_valid),
      .unknown (unknown[4])
  );

  rvm_gates_known #(
      .NAME("axi_aw_valid")
  ) u_axi_aw_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_aw_valid),
      .unknown (unknown[5])
  );

  rvm_gates_known #(
      .NAME("axi_w_valid")
  ) u_axi_w_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_w_valid),
      .unknown (unknown[6])
  );

  rvm_gates_known #(
      .NAME("axi_b_ready")
  ) u_axi_b_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_b_ready),
      .unknown (unknown[7])
  );

  rvm_gates_known #(
      .NAME("axi_ar_valid")
  ) u_axi_ar_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_ar_valid),
      .unknown (unknown[8])
  );

  rvm_gates_known #(
      .NAME("axi_r_ready")
  ) u_axi_r_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_r_ready),
      .unknown (unknown[9])
  );

endmodule
