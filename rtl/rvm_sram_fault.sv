module rvm_sram_fault #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             read,
    output logic [WIDTH-1:0] mask
);

`ifdef SYNTHESIS
  assign mask = '0;
`else
  // +rvm_flip_width=W picks the arrays of that width, and +rvm_flip_single_ppm and
  // +rvm_flip_double_ppm give the chance per read of one inverted bit or of two inverted bits in
  // one code word of +rvm_flip_word bits (64 unless given)
  int unsigned flip_width = 0;
  int unsigned single_ppm = 0;
  int unsigned double_ppm = 0;
  int unsigned word_bits = 64;

  initial begin
    void'($value$plusargs("rvm_flip_width=%d", flip_width));
    void'($value$plusargs("rvm_flip_single_ppm=%d", single_ppm));
    void'($value$plusargs("rvm_flip_double_ppm=%d", double_ppm));
    void'($value$plusargs("rvm_flip_word=%d", word_bits));
  end

  function automatic logic [WIDTH-1:0] draw();
    logic        [WIDTH-1:0] flips;
    int unsigned             chance;
    int unsigned             word;
    int unsigned             first;
    flips = '0;
    if (flip_width == WIDTH) begin
      chance = $urandom_range(999_999);
      if (chance < double_ppm && word_bits >= 2 && WIDTH >= word_bits) begin
        word = $urandom_range(WIDTH / word_bits - 1);
        first = $urandom_range(word_bits - 1);
        flips[word*word_bits+first] = 1'b1;
        flips[word*word_bits+(first+1+$urandom_range(word_bits-2))%word_bits] = 1'b1;
      end else if (chance < double_ppm + single_ppm) begin
        flips[$urandom_range(WIDTH-1)] = 1'b1;
      end
    end
    return flips;
  endfunction

  // the mask holds with the read data until the next read
  always_ff @(posedge clk) begin
    if (read) mask <= draw();
  end
`endif

endmodule
