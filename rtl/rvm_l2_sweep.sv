module rvm_l2_sweep
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // set passes
    output logic                           issue_valid,
    output logic [$clog2(CFG.l2_sets)-1:0] issue_set,
    input  logic                           issue,

    // system invalidation decided in the update stage
    input  logic                           t_valid,
    input  logic [$clog2(CFG.l2_sets)-1:0] t_set,
    input  logic [           RVM_SM_W-1:0] src,
    input  logic                           sysinv_now,
    input  logic                           sysinv_start,
    input  logic                           sysinv_queue,
    input  logic                           finish,
    output logic                           active,
    output logic                           close_sys,

    // system-shared lines by set
    input  logic set_write,
    input  logic set_sys,
    output logic sys_present,

    // acknowledgments owed to each SM
    output logic [CFG.num_sms-1:0] sysinv_pending,
    input  logic [CFG.num_sms-1:0] sysinv_sent
);

  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);

  logic                   issue_done;
  logic [CFG.num_sms-1:0] current;
  logic [CFG.num_sms-1:0] next;
  logic [       Sets-1:0] set_has_sys;

  assign issue_valid = active && !issue_done;
  assign sys_present = set_has_sys != '0;
  assign close_sys   = t_valid && (sysinv_start || (finish && next != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active         <= 1'b0;
      issue_set      <= '0;
      issue_done     <= 1'b0;
      current        <= '0;
      next           <= '0;
      sysinv_pending <= '0;
      set_has_sys    <= '0;
    end else begin
      sysinv_pending <= sysinv_pending & ~sysinv_sent;
      if (issue) begin
        issue_set <= issue_set + 1'b1;
        if (issue_set == SetW'(Sets - 1)) issue_done <= 1'b1;
      end
      if (t_valid && sysinv_now) begin
        sysinv_pending <= (sysinv_pending & ~sysinv_sent) | (CFG.num_sms'(1) << src);
      end
      if (t_valid && sysinv_start) begin
        active     <= 1'b1;
        issue_set  <= '0;
        issue_done <= 1'b0;
        current    <= CFG.num_sms'(1) << src;
      end
      if (t_valid && sysinv_queue) next <= next | (CFG.num_sms'(1) << src);
      if (t_valid && finish) begin
        sysinv_pending <= (sysinv_pending & ~sysinv_sent) | current;
        if (next != '0) begin
          current    <= next;
          next       <= '0;
          issue_set  <= '0;
          issue_done <= 1'b0;
        end else begin
          active <= 1'b0;
        end
      end
      if (set_write) set_has_sys[t_set] <= set_sys;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_valid);
`endif

endmodule
