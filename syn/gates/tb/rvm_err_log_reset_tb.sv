`timescale 1ns / 10ps

module rvm_err_log_reset_tb;

  localparam int unsigned Sources = 4;
  localparam int unsigned Checks = 2;

  logic               clk;
  logic               rst_n;
  logic               checking;
  logic               ready;
  logic [ Checks-1:0] unknown;
  logic [Sources-1:0] in_ready;
  logic               out_valid;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_err_log")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (ready),
      .failed  (|unknown)
  );

  // records unknown, sources idle
  rvm_err_log_block u_block (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  ('0),
      .in_ready  (in_ready),
      .in_rec    ('x),
      .in_dropped('0),
      .out_valid (out_valid),
      .out_ready (ready),
      .out_rec   (),
      .lost      ()
  );

  rvm_gates_known #(
      .NAME ("in_ready"),
      .WIDTH(Sources)
  ) u_in_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (in_ready),
      .unknown (unknown[0])
  );

  rvm_gates_known #(
      .NAME("out_valid")
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (out_valid),
      .unknown (unknown[1])
  );

endmodule
