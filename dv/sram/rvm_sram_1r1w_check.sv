module rvm_sram_1r1w_check #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic run
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             read_enable;
  logic [AddrW-1:0] read_addr;
  logic [WIDTH-1:0] read_data;
  logic             write_enable;
  logic [AddrW-1:0] write_addr;
  logic [WIDTH-1:0] write_data;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int unsigned      checks;
  int unsigned      errors;

  rvm_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    read_enable = 1'b0;
    read_addr = '0;
    write_enable = 1'b0;
    write_addr = '0;
    write_data = '0;
    expected = '0;
    expected_valid = 1'b0;
    checks = 0;
    errors = 0;
  end

  // a read meeting a write to its address returns the old word
  always @(negedge clk) begin
    if (read_enable) begin
      expected = reference[read_addr];
      expected_valid = 1'b1;
    end
    if (write_enable) reference[write_addr] = write_data;

    if (expected_valid) begin
      checks++;
      if (read_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display("sram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
      end
    end

    read_enable = run && ($urandom_range(3) != 0);
    write_enable = run && ($urandom_range(1) == 1);
    write_addr = AddrW'($urandom_range(DEPTH - 1));
    read_addr = ($urandom_range(3) == 0) ? write_addr : AddrW'($urandom_range(DEPTH - 1));
    write_data = random_word();
  end

endmodule
