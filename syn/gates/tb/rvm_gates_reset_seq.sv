`timescale 1ns / 10ps

module rvm_gates_reset_seq #(
    parameter string BLOCK = "",
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned IDLE_CYCLES = 32,
    parameter int unsigned TRAFFIC_CYCLES = 64
) (
    output logic clk,
    output logic rst_n,
    output logic checking,
    output logic traffic,
    input  logic failed
);

  localparam realtime HalfPeriod = 1.389ns;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Reset is unknown until the first falling edge, then asserted. Outputs are checked from the
  // second falling edge in reset, when every reset flop has been cleared, to the end of the run.
  // The inputs idle before the traffic, so that a control flop left unknown keeps its value
  // instead of being overwritten, and again after it, so that the block drains.
  initial begin
    rst_n    = 1'bx;
    checking = 1'b0;
    traffic  = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);
    traffic = 1'b1;
    repeat (TRAFFIC_CYCLES) @(negedge clk);
    traffic = 1'b0;
    repeat (IDLE_CYCLES) @(negedge clk);
    if (failed) begin
      $display("reset-x: %s FAIL", BLOCK);
      $fatal(1);
    end
    $display("reset-x: %s PASS (%0d cycles in reset, %0d idle, %0d of traffic, %0d idle)", BLOCK,
             RESET_CYCLES, IDLE_CYCLES, TRAFFIC_CYCLES, IDLE_CYCLES);
    $finish;
  end

endmodule
