package rvm_l2_tb_pkg;
  import rvm_pkg::*;

  typedef logic [RVM_LINE_BITS-1:0] line_image_t;

  // memory contents before any write: every 64-bit word names its own address
  function automatic line_image_t initial_line(input rvm_line_t line);
    line_image_t image;
    for (int w = 0; w < RVM_LINE_BITS / 64; w++) begin
      image[64*w+:64] = {8'ha5, 11'(w), 12'h0, 33'(line)} ^ 64'h0123_4567_89ab_cdef;
    end
    return image;
  endfunction

  // reference: the value every byte must hold at the point of coherence
  class rvm_l2_ref;
    line_image_t image  [rvm_line_t];
    // every state a line has taken, for loads that race writes of the same line
    line_image_t history[rvm_line_t] [$];

    // a change from outside the slice, such as a write from the host or a lost write
    function void set(input rvm_line_t line, input line_image_t value);
      void'(get(line));
      image[line] = value;
      history[line].push_back(value);
    endfunction

    function int unsigned version(input rvm_line_t line);
      void'(get(line));
      return history[line].size() - 1;
    endfunction

    // a racing load may return any state from the one at its issue to the latest
    function bit in_window(input rvm_line_t line, input int unsigned first,
                           input logic [1:0] sector, input rvm_sector_data_t data);
      void'(get(line));
      for (int unsigned v = first; v < history[line].size(); v++) begin
        if (history[line][v][256*sector+:256] == data) return 1'b1;
      end
      return 1'b0;
    endfunction

    // performs the lanes in order and returns their old values
    function logic [1:0][63:0] atomic(input rvm_line_t line, input logic [1:0] sector,
                                      input rvm_amo_e op, input bit wide, input logic [1:0] lanes,
                                      input logic [1:0][2:0] word, input rvm_sector_data_t data);
      logic        [1:0][63:0] old;
      line_image_t             current;
      old = '0;
      for (int k = 0; k < 2; k++) begin
        if (lanes[k]) begin
          int unsigned bit_offset;
          logic [63:0] value;
          current    = get(line);
          bit_offset = 256 * sector + 32 * word[k];
          value      = wide ? current[bit_offset+:64] : {32'h0, current[bit_offset+:32]};
          old[k]     = value;
          value      = amo_apply(op, wide, value, data[128*k+:64], data[128*k+64+:64]);
          if (wide) current[bit_offset+:64] = value;
          else current[bit_offset+:32] = value[31:0];
          image[line] = current;
          history[line].push_back(current);
        end
      end
      return old;
    endfunction
    bit poisoned[rvm_line_t][RVM_SECTORS];

    function line_image_t get(input rvm_line_t line);
      if (!image.exists(line)) image[line] = initial_line(line);
      if (!history.exists(line)) history[line].push_back(image[line]);
      return image[line];
    endfunction

    function void write(input rvm_line_t line, input logic [1:0] sector, input rvm_sector_be_t mask,
                        input rvm_sector_data_t data);
      line_image_t current;
      current = get(line);
      for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
        if (mask[b]) current[256*sector+8*b+:8] = data[8*b+:8];
      end
      image[line] = current;
      history[line].push_back(current);
    endfunction
  endclass

  // independent model of one atomic lane on a 32- or 64-bit word
  // fp32 add of normal operands and results, summed in double precision and rounded once to
  // nearest even, which gives the correctly rounded single-precision sum
  function automatic real fp32_to_real(input logic [31:0] value);
    if (value[30:23] == 8'h00 || value[30:23] == 8'hff) begin
      $fatal(1, "fp32 reference: operand %h is not a normal number", value);
    end
    return $bitstoreal({value[31], 11'(value[30:23]) + 11'd896, value[22:0], 29'b0});
  endfunction

  function automatic logic [31:0] fp32_add(input logic [31:0] a, input logic [31:0] b);
    logic [63:0] sum;
    int          exponent;
    logic [23:0] mantissa;
    sum = $realtobits(fp32_to_real(a) + fp32_to_real(b));
    if (sum[62:0] == '0) return {sum[63], 31'b0};
    exponent = int'(sum[62:52]) - 896;
    mantissa = {1'b0, sum[51:29]};
    if (sum[28] && (sum[27:0] != '0 || sum[29])) mantissa++;
    if (mantissa[23]) exponent++;
    if (exponent <= 0 || exponent >= 255) begin
      $fatal(1, "fp32 reference: sum of %h and %h is not a normal number", a, b);
    end
    return {sum[63], 8'(exponent), mantissa[22:0]};
  endfunction

  function automatic logic [63:0] amo_apply(input rvm_amo_e op, input bit wide,
                                            input logic [63:0] old, input logic [63:0] operand,
                                            input logic [63:0] compare);
    logic [63:0] result;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    a = wide ? old : {32'h0, old[31:0]};
    b = wide ? operand : {32'h0, operand[31:0]};
    c = wide ? compare : {32'h0, compare[31:0]};
    unique case (op)
      RVM_AMO_ADD: result = a + b;
      RVM_AMO_SMIN:
      result = wide ?
          (($signed(a) < $signed(b)) ? a : b) : (($signed(a[31:0]) < $signed(b[31:0])) ? a : b);
      RVM_AMO_SMAX:
      result = wide ?
          (($signed(a) > $signed(b)) ? a : b) : (($signed(a[31:0]) > $signed(b[31:0])) ? a : b);
      RVM_AMO_UMIN: result = (a < b) ? a : b;
      RVM_AMO_UMAX: result = (a > b) ? a : b;
      RVM_AMO_AND: result = a & b;
      RVM_AMO_OR: result = a | b;
      RVM_AMO_XOR: result = a ^ b;
      RVM_AMO_EXCH: result = b;
      RVM_AMO_CAS: result = (a == c) ? b : a;
      RVM_AMO_FADD: result = {32'h0, fp32_add(a[31:0], b[31:0])};
      default: result = a;
    endcase
    return wide ? result : {32'h0, result[31:0]};
  endfunction

  // request sent and not yet answered
  class rvm_l2_pending;
    rvm_req_kind_e                kind;
    rvm_line_t                    line;
    rvm_sector_mask_t             left;
    line_image_t                  expect_data;
    logic             [1:0][63:0] expect_old;
    rvm_err_e                     expect_status;
    rvm_sector_mask_t             bad;
    int unsigned                  first_version;
    bit                           exact;
    int unsigned                  sent_cycle;
    bit                           sys_shared;
    int unsigned                  write_responses;
  endclass

endpackage
