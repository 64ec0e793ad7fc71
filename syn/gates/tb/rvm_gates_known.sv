`timescale 1ns / 10ps

module rvm_gates_known #(
    parameter string NAME = "",
    parameter int unsigned WIDTH = 1,
    parameter bit LOW_IN_RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             sample,
    input  logic             checking,
    input  logic [WIDTH-1:0] value,
    output logic             failed
);

  initial failed = 1'b0;

  always @(negedge clk or posedge sample) begin
    if (checking && ($isunknown(value) || (LOW_IN_RESET && rst_n === 1'b0 && value !== '0))) begin
      if (!failed) $display("reset-x: %s is %b with rst_n %b at %0t", NAME, value, rst_n, $time);
      failed = 1'b1;
    end
  end

endmodule
