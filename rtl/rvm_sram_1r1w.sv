module rvm_sram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [WIDTH-1:0]         read_data,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [WIDTH-1:0]         write_data
);

  // a read and a write to one address in the same cycle return the old data
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (read_enable) read_data <= memory[read_addr];
    if (write_enable) memory[write_addr] <= write_data;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_addr))
  else $error("rvm_sram_1r1w: unknown read address");
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_addr))
  else $error("rvm_sram_1r1w: unknown write address");
`endif

endmodule
