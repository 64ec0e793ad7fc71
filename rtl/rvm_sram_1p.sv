module rvm_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);

  // simulation model of a one-port macro without write mask: one access per cycle, read data
  // valid the cycle after the access and held until the next read
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= write_data;
      end else begin
        read_data <= memory[addr];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) enable |-> !$isunknown(addr))
  else $error("rvm_sram_1p: unknown address");
  assert property (@(posedge clk) enable |-> !$isunknown(write))
  else $error("rvm_sram_1p: unknown write enable");
`endif

endmodule
