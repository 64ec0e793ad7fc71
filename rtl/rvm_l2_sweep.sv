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
    input  logic                           retry,
    output logic                           active,
    output logic                           close_sys,

    // system-shared lines by set, the flag of the set written a cycle ago and taken from the
    // entries the tag unit holds for its write
    input  logic set_write,
    input  logic set_sys_late,
    output logic sys_present,

    // acknowledgments owed to each SM
    output logic [CFG.num_sms-1:0] sysinv_pending,
    input  logic [CFG.num_sms-1:0] sysinv_sent,

    // maintenance sweep, one set and way per pass
    input  logic                           sweep_start,
    output logic                           sweep_busy,
    input  logic                           drained,
    input  logic                           writes_done,
    output logic                           maint_valid,
    output logic [$clog2(CFG.l2_sets)-1:0] maint_set,
    input  logic                           maint_issue,
    input  logic                           maint_pass,
    input  logic                           maint_retry,
    output logic [$clog2(CFG.l2_ways)-1:0] maint_pass_way
);

  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);

  typedef enum logic [1:0] {
    MAINT_IDLE,
    MAINT_DRAIN,
    MAINT_WALK,
    MAINT_FLUSH
  } maint_state_e;

  maint_state_e                           maint_state;
  logic                                   walk_done;
  logic         [$clog2(CFG.l2_ways)-1:0] maint_way;

  logic                                   issue_done;
  logic         [        CFG.num_sms-1:0] current;
  logic         [        CFG.num_sms-1:0] next;
  logic         [               Sets-1:0] set_has_sys;

  assign issue_valid = active && !issue_done;
  // The flag of a set is written one cycle after its update stage, because the entries that set it
  // are decided late there. A flag raised in that cycle already counts as present.
  logic            set_write_late;
  logic [SetW-1:0] set_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_write_late <= 1'b0;
    else set_write_late <= set_write;
  end

  always_ff @(posedge clk) begin
    set_late <= t_set;
  end

  assign sys_present = set_has_sys != '0 || (set_write_late && set_sys_late);
  assign close_sys   = t_valid && (sysinv_start || (finish && issue_done && next != '0));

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
      // a sweep pass that read a tag error is issued again, and so is the set behind it, which
      // cannot finish the sweep while the walk is not fully issued
      if (t_valid && retry) begin
        issue_set  <= t_set;
        issue_done <= 1'b0;
      end
      if (t_valid && finish && issue_done) begin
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
      if (set_write_late) set_has_sys[set_late] <= set_sys_late;
    end
  end

  // maintenance walk: a pass that finds the write-back buffer full rewinds the walk to its way,
  // and the passes issued after it are repeated, which changes nothing
  assign sweep_busy  = maint_state != MAINT_IDLE;
  assign maint_valid = maint_state == MAINT_WALK && !walk_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_state    <= MAINT_IDLE;
      maint_set      <= '0;
      maint_way      <= '0;
      maint_pass_way <= '0;
      walk_done      <= 1'b0;
    end else begin
      maint_pass_way <= maint_way;
      unique case (maint_state)
        MAINT_IDLE: begin
          if (sweep_start) maint_state <= MAINT_DRAIN;
        end
        MAINT_DRAIN: begin
          if (drained) begin
            maint_state <= MAINT_WALK;
            maint_set   <= '0;
            maint_way   <= '0;
            walk_done   <= 1'b0;
          end
        end
        MAINT_WALK: begin
          if (maint_issue) begin
            {maint_set, maint_way} <= {maint_set, maint_way} + 1'b1;
            if ({maint_set, maint_way} == '1) walk_done <= 1'b1;
          end
          if (maint_pass && maint_retry) begin
            maint_set <= t_set;
            maint_way <= maint_pass_way;
            walk_done <= 1'b0;
          end
          if (walk_done && !maint_pass) maint_state <= MAINT_FLUSH;
        end
        default: begin
          if (writes_done) maint_state <= MAINT_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) maint_issue |-> maint_valid);
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> maint_state == MAINT_IDLE)
  else $error("rvm_l2_sweep: maintenance sweep started while one runs");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_valid);

`endif

endmodule
