module rvm_sram_1p_check #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 34
) (
    input logic clk,
    input logic run
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             enable;
  logic             write;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int unsigned      checks;
  int unsigned      errors;

  rvm_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    expected = '0;
    expected_valid = 1'b0;
    checks = 0;
    errors = 0;
  end

  // the access applied at the last falling edge took effect at the rising edge since
  always @(negedge clk) begin
    if (enable && !write) begin
      expected = reference[addr];
      expected_valid = 1'b1;
    end
    if (enable && write) reference[addr] = write_data;

    if (expected_valid) begin
      checks++;
      if (read_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display("sram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
      end
    end

    enable = run && ($urandom_range(3) != 0);
    write = $urandom_range(1) == 1;
    addr = AddrW'($urandom_range(DEPTH - 1));
    write_data = random_word();
  end

endmodule
