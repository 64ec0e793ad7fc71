module rvm_l2_drain
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG          = RVM_CFG_DEFAULT,
    localparam int unsigned ReplayCountW = $clog2(CFG.l2_replay_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // miss handler allocations and releases
    input logic mshr_cmd_valid,
    input logic mshr_cmd_alloc,
    input logic mshr_released,

    // write-back buffer allocations and final write responses
    input logic                              wb_alloc_applied,
    input logic            [RVM_L2_WB_W-1:0] wb_alloc_applied_index,
    input logic                              wr_rsp_valid,
    input rvm_mem_wr_rsp_t                   wr_rsp,

    // work still in the slice
    input logic [ReplayCountW-1:0] replay_count,
    input logic                    lock_idle,
    input logic                    amo_idle,
    input logic                    install_valid,
    input logic                    sweep_active,
    input logic                    sweep_busy,
    input logic                    t_valid,
    input logic                    d_valid,
    input logic                    r_valid,

    output logic drained,
    output logic writes_done,
    output logic scrub_hold
);

  localparam int unsigned MshrCountW = $clog2(CFG.l2_mshrs + 1);
  localparam int unsigned WbEntries = 1 << RVM_L2_WB_W;

  logic                       mshr_alloc_late;
  logic [MshrCountW-1:0]      mshr_count;
  logic [ WbEntries-1:0]      wb_busy;
  logic [ WbEntries-1:0][1:0] wb_errors;

  // the sweep starts once every request taken before it has left the slice, and it ends when every
  // write-back has its final response. an entry is given up after its third error response
  // An allocation is counted a cycle after the decision, and the drain check covers that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_alloc_late <= 1'b0;
      mshr_count      <= '0;
      wb_busy         <= '0;
      wb_errors       <= '0;
    end else begin
      mshr_alloc_late <= mshr_cmd_valid && mshr_cmd_alloc;
      mshr_count      <= mshr_count + MshrCountW'(mshr_alloc_late) - MshrCountW'(mshr_released);
      // the error count is cleared by the final response, not by the allocation, to keep the
      // update decision off its flops
      if (wr_rsp_valid) begin
        if (!wr_rsp.error || wb_errors[wr_rsp.entry] == 2'd2) begin
          wb_busy[wr_rsp.entry]   <= 1'b0;
          wb_errors[wr_rsp.entry] <= '0;
        end else begin
          wb_errors[wr_rsp.entry] <= wb_errors[wr_rsp.entry] + 1'b1;
        end
      end
      // an entry counts as busy once the buffer applies its allocation, a cycle after the decision
      if (wb_alloc_applied) wb_busy[wb_alloc_applied_index] <= 1'b1;
    end
  end

  assign drained = replay_count == '0 && mshr_count == '0 && !mshr_alloc_late && lock_idle && amo_idle
                 && !install_valid
                 && !sweep_active && !t_valid && !d_valid && !r_valid;
  assign writes_done = wb_busy == '0 && !wb_alloc_applied && !t_valid && !d_valid && !r_valid;

  // the scrubber waits while a sweep runs
  assign scrub_hold = sweep_busy || sweep_active;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_released |-> mshr_count != '0 || mshr_alloc_late)
  else $error("rvm_l2_drain: miss handler count underflow");
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> wb_busy[wr_rsp.entry])
  else $error("rvm_l2_drain: write response for an entry not counted busy");
`endif

endmodule
