module rvm_maint_formal
  import rvm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                start_free,
    input rvm_maint_op_e       op,
    input rvm_line_t           range_base,
    input rvm_line_t           range_limit,
    input logic                hash_request,
    input logic          [1:0] drained_free,
    input logic          [1:0] busy_free,
    input logic          [1:0] error_free
);

  localparam rvm_cfg_t CFG = RVM_CFG_SMALL;

  logic                  done;
  logic           [15:0] errors;
  logic                  start;
  logic           [ 1:0] l1_drained;
  logic           [ 1:0] sweep_busy;
  logic           [ 1:0] sweep_error;
  logic                  maint_hold;
  logic                  hash_select;
  logic                  sweep_start;
  rvm_sweep_cmd_t        sweep_cmd;

  rvm_maint #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .op          (op),
      .range_base  (range_base),
      .range_limit (range_limit),
      .hash_request(hash_request),
      .done        (done),
      .errors      (errors),
      .maint_hold  (maint_hold),
      .l1_drained  (l1_drained),
      .hash_select (hash_select),
      .sweep_start (sweep_start),
      .sweep_cmd   (sweep_cmd),
      .sweep_busy  (sweep_busy),
      .sweep_error (sweep_error)
  );

  // reference state of one operation
  logic                 active;
  logic                 swept;
  logic                 started_before;
  logic                 drained_before;
  logic                 drained_earlier;
  logic           [1:0] busy_before;
  logic                 hash_before;
  logic                 hash_expected;
  rvm_sweep_cmd_t       cmd_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active          <= 1'b0;
      swept           <= 1'b0;
      started_before  <= 1'b0;
      drained_before  <= 1'b0;
      drained_earlier <= 1'b0;
      busy_before     <= '0;
      hash_before     <= 1'b0;
      hash_expected   <= 1'b0;
      cmd_expected    <= '0;
    end else begin
      started_before  <= sweep_start;
      drained_before  <= &l1_drained && maint_hold;
      drained_earlier <= drained_before;
      busy_before     <= sweep_busy;
      hash_before     <= hash_select;
      if (start) begin
        active                  <= 1'b1;
        swept                   <= 1'b0;
        hash_expected           <= (op == RVM_MAINT_INV_RANGE) ? hash_select : hash_request;
        cmd_expected.invalidate <= op != RVM_MAINT_WB_ALL || hash_request != hash_select;
        cmd_expected.ranged     <= op == RVM_MAINT_INV_RANGE;
        cmd_expected.base       <= range_base;
        cmd_expected.limit      <= range_limit;
      end else begin
        if (done) active <= 1'b0;
        if (sweep_start) swept <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // legal environment: one operation at a time, an l1 drained only under the hold, a slice
  // busy from the cycle after sweep_start for one or more cycles, errors only while busy
  assign start       = start_free && !active && op != RVM_MAINT_RESERVED;
  assign l1_drained  = drained_free & {2{maint_hold}};
  assign sweep_busy  = {2{started_before}} | (busy_before & busy_free);
  assign sweep_error = error_free & sweep_busy;

`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || !sweep_start || drained_earlier);
  assert property (@(posedge clk) !rst_n || !sweep_start || !swept);
  assert property (@(posedge clk) !rst_n || !sweep_start || sweep_cmd == cmd_expected);
  assert property (@(posedge clk) !rst_n || sweep_busy == '0 || maint_hold);
  assert property (@(posedge clk) !rst_n || hash_select == hash_before || (maint_hold && sweep_busy == '0));
  assert property (@(posedge clk) !rst_n || !done || (swept && sweep_busy == '0 && !maint_hold));
  assert property (@(posedge clk) !rst_n || !done || hash_select == hash_expected);
  assert property (@(posedge clk) !rst_n || active || !maint_hold);
`else
  // concurrent forms
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> drained_earlier && !swept);
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> sweep_cmd == cmd_expected);
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy != '0 |-> maint_hold);
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      hash_select
  ) |-> maint_hold && sweep_busy == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> swept && sweep_busy == '0 && !maint_hold && hash_select == hash_expected);
  assert property (@(posedge clk) disable iff (!rst_n) maint_hold |-> active);
`endif

endmodule
