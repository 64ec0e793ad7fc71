module rvm_l1_tags_formal
  import rvm_pkg::*;
#(
    parameter int unsigned SETS = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic      [           2:0]                  carve_ways,
    input logic                                        invalidate,
    input logic                                        read_valid,
    input logic      [           7:0]                  read_set,
    input logic                                        compare_valid,
    input rvm_line_t                                   compare_line,
    input logic                                        move,
    input logic                                        tag_write,
    input logic      [           1:0]                  tag_write_way,
    input logic      [RVM_LINE_W-1:0]                  tag_write_tag,
    input logic                                        valid_write,
    input logic      [           3:0][RVM_SECTORS-1:0] valid_write_data,
    input logic                                        touch,
    input logic      [           1:0]                  touch_way,
    input logic                                        touch_last
);

  function automatic rvm_cfg_t reduced();
    rvm_cfg_t cfg;
    cfg = RVM_CFG_SMALL;
    cfg.l1_sets = SETS;
    return cfg;
  endfunction

  localparam rvm_cfg_t Cfg = reduced();
  localparam int unsigned Ways = Cfg.l1_ways;
  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned TagW = RVM_LINE_W - SetW;

  logic [SetW-1:0]                  set;
  logic [Ways-1:0]                  tag_equal;
  logic [Ways-1:0]                  tag_error;
  logic [Ways-1:0][RVM_SECTORS-1:0] valid;
  logic [     1:0]                  victim;

  rvm_l1_tags #(
      .CFG(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (carve_ways),
      .invalidate      (invalidate),
      .read_valid      (read_valid),
      .read_set        (read_set[SetW-1:0]),
      .compare_valid   (compare_valid),
      .compare_line    (compare_line),
      .tag_equal       (tag_equal),
      .tag_error       (tag_error),
      .set             (set),
      .valid           (valid),
      .victim          (victim),
      .tag_write       (tag_write),
      .tag_write_way   (tag_write_way),
      .tag_write_tag   (tag_write_tag[TagW-1:0]),
      .valid_write     (valid_write),
      .valid_write_data(valid_write_data),
      .touch           (touch),
      .touch_way       (touch_way),
      .touch_last      (touch_last)
  );

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // set of the pass in H, which moves from C with or without a compare, as a shared pass does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set <= '0;
    else if (compare_valid || move) set <= compare_line[SetW-1:0];
  end

  // reference valid bits, read in H
  logic [SETS-1:0][Ways-1:0][RVM_SECTORS-1:0] expected;
  logic [     2:0]                            carve_before;
  logic                                       compared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected     <= '0;
      carve_before <= '0;
      compared     <= 1'b0;
    end else begin
      carve_before <= carve_ways;
      compared     <= compare_valid;
      if (invalidate || carve_ways != carve_before) expected <= '0;
      else if (valid_write) expected[set] <= valid_write_data;
    end
  end

  // the bits of a pass that was compared in C are those of its set in H
`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || !compared || valid == expected[set]);
`else
  assert property (@(posedge clk) disable iff (!rst_n) compared |-> valid == expected[set]);
`endif

endmodule
