module rvm_l2_ecc
  import rvm_pkg::*;
#(
    parameter int unsigned WORDS = RVM_SECTOR_BITS / 64
) (
    input  logic [WORDS*64-1:0] encode_data,
    output logic [ WORDS*8-1:0] encode_check,

    input  logic [WORDS*64-1:0] decode_data,
    input  logic [ WORDS*8-1:0] decode_check,
    output logic [WORDS*64-1:0] corrected,
    output logic                single_error,
    output logic                double_error,
    output logic [         7:0] syndrome
);

  logic [WORDS-1:0]      word_single;
  logic [WORDS-1:0]      word_double;
  logic [WORDS-1:0][7:0] word_syndrome;

  for (genvar w = 0; w < WORDS; w++) begin : gen_word
    rvm_secded_enc #(
        .DATA_W(64)
    ) u_enc (
        .data (encode_data[64*w+:64]),
        .check(encode_check[8*w+:8])
    );

    rvm_secded_dec #(
        .DATA_W(64)
    ) u_dec (
        .data        (decode_data[64*w+:64]),
        .check       (decode_check[8*w+:8]),
        .corrected   (corrected[64*w+:64]),
        .syndrome    (word_syndrome[w]),
        .single_error(word_single[w]),
        .double_error(word_double[w])
    );
  end

  // a sector with any uncorrectable word counts as a double error
  always_comb begin
    double_error = |word_double;
    single_error = |word_single && !double_error;
    syndrome     = '0;
    for (int w = WORDS - 1; w >= 0; w--) begin
      if (word_single[w] || word_double[w]) syndrome = word_syndrome[w];
    end
  end

endmodule
