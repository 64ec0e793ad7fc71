`timescale 1ns / 10ps

module rvm_xbar_reset_tb;

  localparam int unsigned Sms = 2;
  localparam int unsigned Slices = 2;
  localparam int unsigned Checks = 5;

  logic               clk;
  logic               rst_n;
  logic               checking;
  logic [ Checks-1:0] failed;
  logic [    Sms-1:0] req_in_credit;
  logic [ Slices-1:0] req_out_valid;
  logic [ Slices-1:0] rsp_in_credit;
  logic [2 * Sms-1:0] rsp_out_valid;
  logic               stall;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_xbar")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (),
      .failed  (|failed)
  );

  // no flit and no credit returned, flits unknown
  rvm_xbar_block u_block (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_in_valid  ('0),
      .req_in        ('x),
      .req_in_credit (req_in_credit),
      .req_out_valid (req_out_valid),
      .req_out       (),
      .req_out_credit('0),
      .rsp_in_valid  ('0),
      .rsp_in        ('x),
      .rsp_in_credit (rsp_in_credit),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out       (),
      .stall         (stall)
  );

  rvm_gates_known #(
      .NAME ("req_in_credit"),
      .WIDTH(Sms)
  ) u_req_in_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (req_in_credit),
      .failed  (failed[0])
  );

  rvm_gates_known #(
      .NAME ("req_out_valid"),
      .WIDTH(Slices)
  ) u_req_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (req_out_valid),
      .failed  (failed[1])
  );

  rvm_gates_known #(
      .NAME ("rsp_in_credit"),
      .WIDTH(Slices)
  ) u_rsp_in_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (rsp_in_credit),
      .failed  (failed[2])
  );

  rvm_gates_known #(
      .NAME ("rsp_out_valid"),
      .WIDTH(2 * Sms)
  ) u_rsp_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (rsp_out_valid),
      .failed  (failed[3])
  );

  rvm_gates_known #(
      .NAME("stall")
  ) u_stall (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (stall),
      .failed  (failed[4])
  );

endmodule
