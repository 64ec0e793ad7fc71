`timescale 1ns / 10ps

module rvm_l2_atomic_reset_tb;

  localparam int unsigned Slots = 4;
  localparam int unsigned Checks = 2;

  logic              clk;
  logic              rst_n;
  logic              checking;
  logic [Checks-1:0] unknown;
  logic              result_valid;
  logic [ Slots-1:0] busy_valid;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_l2_atomic")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (),
      .failed  (|unknown)
  );

  // no operation, its fields and sector data unknown
  rvm_l2_atomic_block u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (1'b0),
      .op          ('x),
      .result_valid(result_valid),
      .result      (),
      .busy_valid  (busy_valid),
      .busy_key    ()
  );

  rvm_gates_known #(
      .NAME("result_valid")
  ) u_result_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (result_valid),
      .unknown (unknown[0])
  );

  rvm_gates_known #(
      .NAME ("busy_valid"),
      .WIDTH(Slots)
  ) u_busy_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (busy_valid),
      .unknown (unknown[1])
  );

endmodule
