`timescale 1ns / 10ps

module rvm_l2_replay_reset_tb;

  localparam int unsigned CountW = 5;
  localparam int unsigned Checks = 3;

  logic              clk;
  logic              rst_n;
  logic              checking;
  logic [Checks-1:0] failed;
  logic              head_valid;
  logic [CountW-1:0] count;
  logic              lookup_hit;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_l2_replay")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (),
      .failed  (|failed)
  );

  // no push, pop or issue, the flit and the looked-up line unknown
  rvm_l2_replay_block u_block (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       ('0),
      .push_flit  ('x),
      .pop        ('0),
      .head_issued('0),
      .head_valid (head_valid),
      .head_flit  (),
      .count      (count),
      .lookup_line('x),
      .lookup_hit (lookup_hit)
  );

  rvm_gates_known #(
      .NAME("head_valid")
  ) u_head_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (head_valid),
      .failed  (failed[0])
  );

  rvm_gates_known #(
      .NAME ("count"),
      .WIDTH(CountW)
  ) u_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (count),
      .failed  (failed[1])
  );

  rvm_gates_known #(
      .NAME("lookup_hit")
  ) u_lookup_hit (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (lookup_hit),
      .failed  (failed[2])
  );

endmodule
