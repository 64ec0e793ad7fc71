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

`ifndef SYNTHESIS
  // fault injection for verification: +rvm_flip_width=W picks the arrays of that width, and
  // +rvm_flip_single_ppm / +rvm_flip_double_ppm give the chance per read of one inverted bit or
  // of two inverted bits in one 64-bit word
  int unsigned flip_width = 0;
  int unsigned single_ppm = 0;
  int unsigned double_ppm = 0;

  initial begin
    void'($value$plusargs("rvm_flip_width=%d", flip_width));
    void'($value$plusargs("rvm_flip_single_ppm=%d", single_ppm));
    void'($value$plusargs("rvm_flip_double_ppm=%d", double_ppm));
  end
`endif

  function automatic logic [WIDTH-1:0] fault();
    logic [WIDTH-1:0] mask;
    mask = '0;
`ifndef SYNTHESIS
    if (flip_width == WIDTH) begin
      int unsigned draw;
      int unsigned word;
      int unsigned first;
      draw = $urandom_range(999_999);
      if (draw < double_ppm && WIDTH >= 64) begin
        word = $urandom_range(WIDTH / 64 - 1);
        first = $urandom_range(63);
        mask[word*64+first] = 1'b1;
        mask[word*64+(first+1+$urandom_range(62))%64] = 1'b1;
      end else if (draw < double_ppm + single_ppm) begin
        mask[$urandom_range(WIDTH-1)] = 1'b1;
      end
    end
`endif
    return mask;
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= write_data;
      end else begin
        read_data <= memory[addr] ^ fault();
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
