`timescale 1ns / 10ps

module rvm_gates_reset_seq #(
    parameter string BLOCK = "",
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned IDLE_CYCLES = 32,
    parameter int unsigned DIRECTED_CYCLES = 8,
    parameter int unsigned TRAFFIC_CYCLES = 64
) (
    output logic clk,
    output logic rst_n,
    output logic checking,
    output logic directed,
    output int   step,
    output logic traffic,
    input  logic failed
);

  localparam realtime HalfPeriod = 1.389ns;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Reset is unknown until the first falling edge, then asserted. Outputs are checked from the
  // second falling edge in reset, when every reset flop has been cleared, to the end of the run.
  // The inputs idle before each phase, so that a control flop left unknown keeps its value
  // instead of being overwritten, and after the last, so that the block drains. The directed
  // sequence comes first, because random traffic can overwrite a flop without reset before it
  // is read.
  initial begin
    rst_n    = 1'bx;
    checking = 1'b0;
    directed = 1'b0;
    step     = 0;
    traffic  = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);
    directed = 1'b1;
    for (step = 0; step < DIRECTED_CYCLES; step++) @(negedge clk);
    directed = 1'b0;
    repeat (IDLE_CYCLES) @(negedge clk);
    traffic = 1'b1;
    repeat (TRAFFIC_CYCLES) @(negedge clk);
    traffic = 1'b0;
    repeat (IDLE_CYCLES) @(negedge clk);
    if (failed) begin
      $display("reset-x: %s FAIL", BLOCK);
      $fatal(1);
    end
    $display("reset-x: %s PASS (%0d cycles in reset, %0d idle, %0d directed, %0d idle, %0d of traffic, %0d idle)",
             BLOCK, RESET_CYCLES, IDLE_CYCLES, DIRECTED_CYCLES, IDLE_CYCLES, TRAFFIC_CYCLES,
             IDLE_CYCLES);
    $finish;
  end

endmodule
