module rvm_secded_dec #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = $clog2(DATA_W + 1 + $clog2(DATA_W + 1)) + 1
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] corrected,
    output logic [CHECK_W-1:0] syndrome,
    output logic               single_error,
    output logic               double_error
);

  localparam int unsigned HammingW = CHECK_W - 1;

  // codeword position of every data bit, skipping the powers of two
  function automatic logic [DATA_W-1:0][HammingW-1:0] positions();
    logic        [DATA_W-1:0][HammingW-1:0] table_out;
    int unsigned                            pos;
    pos = 3;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      table_out[data_bit] = HammingW'(pos);
      pos++;
    end
    return table_out;
  endfunction

  function automatic logic [HammingW-1:0][DATA_W-1:0] coverage();
    logic [  DATA_W-1:0][HammingW-1:0] pos;
    logic [HammingW-1:0][  DATA_W-1:0] masks;
    pos = positions();
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      for (int j = 0; j < HammingW; j++) masks[j][data_bit] = pos[data_bit][j];
    end
    return masks;
  endfunction

  localparam logic [DATA_W-1:0][HammingW-1:0] Positions = positions();
  localparam logic [HammingW-1:0][DATA_W-1:0] Coverage = coverage();

  logic [HammingW-1:0] hamming;
  logic                parity;

  always_comb begin
    for (int j = 0; j < HammingW; j++) hamming[j] = check[j] ^ (^(data & Coverage[j]));
    parity   = ^{data, check};
    syndrome = {parity, hamming};
  end

  // an odd overall parity is a single error, which may sit in a check bit
  always_comb begin
    single_error = parity;
    double_error = !parity && (hamming != '0);
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      corrected[data_bit] = data[data_bit] ^ (parity && hamming == Positions[data_bit]);
    end
  end

endmodule
