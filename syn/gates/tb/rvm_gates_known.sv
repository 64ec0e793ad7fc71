`timescale 1ns / 10ps

module rvm_gates_known #(
    parameter string NAME = "",
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             checking,
    input  logic [WIDTH-1:0] value,
    output logic             unknown
);

  initial unknown = 1'b0;

  always @(negedge clk) begin
    if (checking && $isunknown(value)) begin
      if (!unknown) $display("reset-x: %s is %b with rst_n %b at %0t", NAME, value, rst_n, $time);
      unknown = 1'b1;
    end
  end

endmodule
