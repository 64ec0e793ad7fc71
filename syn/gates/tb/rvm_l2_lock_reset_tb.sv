`timescale 1ns / 10ps

module rvm_l2_lock_reset_tb;

  localparam int unsigned Ways = 16;
  localparam int unsigned Checks = 6;

  logic              clk;
  logic              rst_n;
  logic              checking;
  logic [Checks-1:0] failed;
  logic              line_hit;
  logic [  Ways-1:0] held_ways;
  logic              free_valid;
  logic              pick_valid;
  logic              released;
  logic              idle;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_l2_lock")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (),
      .failed  (|failed)
  );

  // no lookup hit, pass, allocation, result or correction strobed, every field unknown
  rvm_l2_lock_block u_block (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_line    ('x),
      .lookup_set     ('x),
      .line_hit       (line_hit),
      .held_ways      (held_ways),
      .free_valid     (free_valid),
      .free_index     (),
      .pick_valid     (pick_valid),
      .pick           (),
      .pick_set       (),
      .pick_take      ('0),
      .pass_valid     ('0),
      .pass_index     ('x),
      .pass_done      ('x),
      .pass_retry     ('x),
      .pass_line      (),
      .pass_reading   (),
      .pass_way       (),
      .pass_sector    (),
      .pass_allocate  (),
      .pass_fix       (),
      .pass_dirty     (),
      .pass_poison    (),
      .pass_data      (),
      .alloc_valid    ('0),
      .alloc_ready    ('x),
      .alloc_line     ('x),
      .alloc_set      ('x),
      .alloc_way      ('x),
      .alloc_sector   ('x),
      .alloc_dirty    ('x),
      .alloc_allocate ('x),
      .alloc_fix      ('x),
      .alloc_data     ('x),
      .result_rmw     ('0),
      .result_fix_read('0),
      .result_index   ('x),
      .result_single  ('x),
      .result_double  ('x),
      .result_poison  ('x),
      .result_merged  ('x),
      .result_read    ('x),
      .correct_valid  ('0),
      .correct_line   ('x),
      .correct_set    ('x),
      .correct_way    ('x),
      .correct_sector ('x),
      .correct_poison ('x),
      .correct_fix    ('x),
      .released       (released),
      .idle           (idle)
  );

  rvm_gates_known #(
      .NAME("line_hit")
  ) u_line_hit (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (line_hit),
      .failed  (failed[0])
  );

  rvm_gates_known #(
      .NAME ("held_ways"),
      .WIDTH(Ways)
  ) u_held_ways (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (held_ways),
      .failed  (failed[1])
  );

  rvm_gates_known #(
      .NAME("free_valid")
  ) u_free_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (free_valid),
      .failed  (failed[2])
  );

  rvm_gates_known #(
      .NAME("pick_valid")
  ) u_pick_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (pick_valid),
      .failed  (failed[3])
  );

  rvm_gates_known #(
      .NAME("released")
  ) u_released (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (released),
      .failed  (failed[4])
  );

  rvm_gates_known #(
      .NAME("idle")
  ) u_idle (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (idle),
      .failed  (failed[5])
  );

endmodule
