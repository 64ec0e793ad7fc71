module rvm_secded_enc #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = $clog2(DATA_W + 1 + $clog2(DATA_W + 1)) + 1
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  localparam int unsigned HammingW = CHECK_W - 1;

  // data bits covered by each hamming bit, positions skip the powers of two
  function automatic logic [HammingW-1:0][DATA_W-1:0] coverage();
    logic        [HammingW-1:0][DATA_W-1:0] masks;
    int unsigned                            pos;
    masks = '0;
    pos   = 3;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < HammingW; j++) masks[j][data_bit] = pos[j];
      pos++;
    end
    return masks;
  endfunction

  localparam logic [HammingW-1:0][DATA_W-1:0] Coverage = coverage();

  always_comb begin
    for (int j = 0; j < HammingW; j++) check[j] = ^(data & Coverage[j]);
    check[HammingW] = ^{data, check[HammingW-1:0]};
  end

endmodule
