`timescale 1ns / 10ps

module rvm_gates_reset_seq #(
    parameter string BLOCK = "",
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned RUN_CYCLES = 64
) (
    output logic clk,
    output logic rst_n,
    output logic checking,
    output logic ready,
    input  logic failed
);

  localparam realtime HalfPeriod = 1.389ns;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Reset is unknown until the first falling edge, then asserted. Outputs are checked from the
  // second falling edge in reset, when every reset flop has been cleared, to the end of the run.
  // The ready inputs stay low for the first half of the run, so that a control flop left
  // unknown keeps its value instead of being drained, and rise for the second half.
  initial begin
    rst_n    = 1'bx;
    checking = 1'b0;
    ready    = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES / 2) @(negedge clk);
    ready = 1'b1;
    repeat (RUN_CYCLES - RUN_CYCLES / 2) @(negedge clk);
    if (failed) begin
      $display("reset-x: %s FAIL", BLOCK);
      $fatal(1);
    end
    $display("reset-x: %s PASS (%0d cycles in reset, %0d after)", BLOCK, RESET_CYCLES, RUN_CYCLES);
    $finish;
  end

endmodule
