module rvm_maint
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG         = RVM_CFG_DEFAULT,
    localparam int unsigned ErrorCountW = 16
) (
    input logic clk,
    input logic rst_n,

    // command from the registers
    input  logic                            start,
    input  rvm_maint_op_e                   op,
    input  rvm_line_t                       range_base,
    input  rvm_line_t                       range_limit,
    input  logic                            hash_request,
    output logic                            done,
    output logic          [ErrorCountW-1:0] errors,

    // l1 hold and drain
    output logic                   maint_hold,
    input  logic [CFG.num_sms-1:0] l1_drained,
    output logic                   hash_select,

    // slice sweeps
    output logic                                sweep_start,
    output rvm_sweep_cmd_t                      sweep_cmd,
    input  logic           [CFG.num_slices-1:0] sweep_busy,
    input  logic           [CFG.num_slices-1:0] sweep_error
);

  localparam int unsigned ErrorSumW = $clog2(CFG.num_slices + 1);

  typedef enum logic [2:0] {
    MAINT_IDLE,
    MAINT_HOLD,
    MAINT_DRAIN,
    MAINT_START,
    MAINT_SETTLE,
    MAINT_SWEEP,
    MAINT_RELEASE
  } maint_state_e;

  maint_state_e                      state;
  maint_state_e                      state_next;
  logic                              all_drained;
  logic                              any_busy;
  logic                              hash_change;
  logic                              hash_target;
  logic         [CFG.num_slices-1:0] error_seen;
  logic         [     ErrorSumW-1:0] error_sum;
  logic         [     ErrorCountW:0] error_total;

  // sequence
  always_comb begin
    state_next = state;
    unique case (state)
      MAINT_IDLE:    if (start) state_next = MAINT_HOLD;
      MAINT_HOLD:    state_next = MAINT_DRAIN;
      MAINT_DRAIN:   if (all_drained) state_next = MAINT_START;
      MAINT_START:   state_next = MAINT_SETTLE;
      MAINT_SETTLE:  state_next = MAINT_SWEEP;
      MAINT_SWEEP:   if (!any_busy) state_next = MAINT_RELEASE;
      MAINT_RELEASE: state_next = MAINT_IDLE;
      default:       state_next = MAINT_IDLE;
    endcase
  end

  // the drained and busy flags are registered because they gather from every l1 and slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= MAINT_IDLE;
      maint_hold  <= 1'b0;
      sweep_start <= 1'b0;
      done        <= 1'b0;
      all_drained <= 1'b0;
      any_busy    <= 1'b0;
    end else begin
      state       <= state_next;
      maint_hold  <= state_next != MAINT_IDLE;
      sweep_start <= state_next == MAINT_START;
      done        <= state == MAINT_RELEASE;
      all_drained <= &l1_drained;
      any_busy    <= |sweep_busy;
    end
  end

  // command, held for the whole operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cmd   <= '0;
      hash_change <= 1'b0;
      hash_target <= 1'b0;
    end else if (state == MAINT_IDLE && start) begin
      hash_change          <= op != RVM_MAINT_INV_RANGE && hash_request != hash_select;
      hash_target          <= hash_request;
      sweep_cmd.ranged     <= op == RVM_MAINT_INV_RANGE;
      sweep_cmd.invalidate <= op != RVM_MAINT_WB_ALL || hash_request != hash_select;
      sweep_cmd.base       <= range_base;
      sweep_cmd.limit      <= range_limit;
    end
  end

  // hash switch one cycle before the hold drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_select <= 1'b0;
    end else if (state == MAINT_SWEEP && !any_busy && hash_change) begin
      hash_select <= hash_target;
    end
  end

  // write-back errors of the operation
  always_comb begin
    error_sum = '0;
    for (int unsigned i = 0; i < CFG.num_slices; i++) begin
      error_sum = error_sum + ErrorSumW'(error_seen[i]);
    end
  end

  assign error_total = {1'b0, errors} + (ErrorCountW + 1)'(error_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen <= '0;
      errors     <= '0;
    end else begin
      error_seen <= sweep_error;
      if (state == MAINT_IDLE && start) begin
        errors <= '0;
      end else if (state != MAINT_IDLE) begin
        errors <= error_total[ErrorCountW] ? '1 : error_total[ErrorCountW-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> maint_hold)
  else $error("rvm_maint: sweep started without the hold");
  // drained may fall again after the barrier, when a fill or a parity refetch passes the pipeline
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> $past(
      &l1_drained && maint_hold, 2
  ))
  else $error("rvm_maint: sweep started before every l1 drained");
  assert property (@(posedge clk) disable iff (!rst_n) |sweep_busy |-> maint_hold)
  else $error("rvm_maint: slice sweeping outside an operation");
  assert property (@(posedge clk) disable iff (!rst_n) state != MAINT_IDLE |=> $stable(sweep_cmd))
  else $error("rvm_maint: sweep command changed during an operation");
  assert property (@(posedge clk) disable iff (!rst_n) $changed(hash_select) |-> maint_hold)
  else $error("rvm_maint: hash switched without the hold");
  assert property (@(posedge clk) disable iff (!rst_n) $changed(hash_select) |-> !(|sweep_busy))
  else $error("rvm_maint: hash switched while a slice sweeps");
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !maint_hold)
  else $error("rvm_maint: done raised while the hold is up");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == MAINT_IDLE)
  else $error("rvm_maint: start during an operation");
`endif

endmodule
