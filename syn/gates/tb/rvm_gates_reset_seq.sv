`timescale 1ns / 10ps

module rvm_gates_reset_seq #(
    parameter string BLOCK = "",
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned UNKNOWN_CYCLES = 4,
    parameter int unsigned IDLE_CYCLES = 32,
    parameter int unsigned SETUP_CYCLES = 0,
    parameter int unsigned DIRECTED_CYCLES = 8,
    parameter int unsigned TRAFFIC_CYCLES = 64
) (
    output logic clk,
    output logic rst_n,
    output logic sample,
    output logic checking,
    output logic unknown,
    output logic directed,
    output int   step,
    output logic traffic,
    input  logic failed
);

  localparam realtime HalfPeriod = 1.389ns;

  logic clock_on;

  initial clk = 1'b0;
  always #(HalfPeriod) if (clock_on) clk = ~clk;

  // Reset is unknown for half a period, then asserted with the clock stopped, and the outputs
  // are sampled once before any clock edge, so that a flop without reset that drives an output
  // shows there. The clock then runs in reset with the idle inputs, and the outputs are checked
  // at every falling edge. The last cycles of reset drive every input unknown and are not
  // checked, because an output may follow an input combinationally, so that a flop without
  // reset that reloads from an input on every edge leaves reset unknown. The inputs idle before
  // each later phase, so that a control flop left unknown keeps its value instead of being
  // overwritten, and after the last, so that the block drains. The directed sequence comes
  // before the random traffic, because the traffic can overwrite a flop without reset before
  // it is read.
  initial begin
    rst_n    = 1'bx;
    clock_on = 1'b0;
    sample   = 1'b0;
    checking = 1'b0;
    unknown  = 1'b0;
    directed = 1'b0;
    step     = 0;
    traffic  = 1'b0;

    #(HalfPeriod);
    rst_n = 1'b0;
    #(HalfPeriod);
    checking = 1'b1;
    sample   = 1'b1;
    #(HalfPeriod);
    sample   = 1'b0;
    clock_on = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);

    // the flags change at rising edges, half a cycle before the inputs follow them
    @(posedge clk);
    checking = 1'b0;
    unknown  = 1'b1;
    repeat (UNKNOWN_CYCLES) @(posedge clk);
    unknown = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    checking = 1'b1;

    // The step and the phase flags change at rising edges too. The bench reads them at falling
    // edges, and a change at the same falling edge would be seen before or after it, so that
    // steps are repeated and skipped.
    repeat (IDLE_CYCLES) @(negedge clk);
    @(posedge clk);
    directed = 1'b1;
    // the RAM writes and the ID round of the block's line take the steps below zero
    for (step = -int'(SETUP_CYCLES); step < int'(DIRECTED_CYCLES); step++) @(posedge clk);
    directed = 1'b0;
    repeat (IDLE_CYCLES) @(negedge clk);
    @(posedge clk);
    traffic = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (IDLE_CYCLES) @(negedge clk);
    if (failed) begin
      $display("reset-x: %s FAIL", BLOCK);
      $fatal(1);
    end
    $display("reset-x: %s PASS (%0d cycles in reset and %0d more with unknown inputs, %0d idle, %0d directed, %0d idle, %0d of traffic, %0d idle)",
             BLOCK, RESET_CYCLES, UNKNOWN_CYCLES, IDLE_CYCLES, SETUP_CYCLES + DIRECTED_CYCLES,
             IDLE_CYCLES, TRAFFIC_CYCLES, IDLE_CYCLES);
    $finish;
  end

endmodule
