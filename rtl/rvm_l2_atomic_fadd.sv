module rvm_l2_atomic_fadd
  import rvm_l2_atomic_fp_pkg::*;
(
    input rvm_fp32_t a,
    input rvm_fp32_t b,
    output logic [31:0] sum,
    output rvm_fp32_t sum_unpacked
);

  localparam int unsigned MantW = RVM_FP32_MANT_W;
  localparam int unsigned ExpW = RVM_FP32_EXP_W;
  localparam int unsigned WideExpW = ExpW + 2;
  localparam int unsigned ExtraW = 3;
  localparam int unsigned AlignW = MantW + ExtraW;
  localparam int unsigned ShiftW = $clog2(AlignW + 1);
  localparam int unsigned LzcW = $clog2(MantW + 1);
  localparam int unsigned TreeW = 32;
  localparam int unsigned TreeLevels = $clog2(TreeW);
  localparam int unsigned TreePairs = TreeW / 2;

  typedef logic [WideExpW-1:0] wide_exp_t;

  // leading zeros by a tree of pairs, the mantissa is padded with ones to the tree width
  function automatic logic [LzcW-1:0] leading_zeros_of(input logic [MantW-1:0] value);
    logic [     TreeW-1:0] padded;
    logic                  valid  [TreeLevels][TreePairs];
    logic [TreeLevels-1:0] count  [TreeLevels][TreePairs];
    padded = {value, {(TreeW - MantW) {1'b1}}};
    for (int pair = 0; pair < TreePairs; pair++) begin
      valid[0][pair] = padded[2*pair+1] || padded[2*pair];
      count[0][pair] = TreeLevels'(!padded[2*pair+1]);
    end
    for (int level = 1; level < TreeLevels; level++) begin
      for (int i = 0; i < (TreePairs >> level); i++) begin
        valid[level][i] = valid[level-1][2*i+1] || valid[level-1][2*i];
        count[level][i] = valid[level-1][2*i+1] ? count[level-1][2*i+1]
                                                : (count[level-1][2*i] | TreeLevels'(1 << level));
      end
    end
    return LzcW'(count[TreeLevels-1][0]);
  endfunction

  // order by exponent only, so no full magnitude compare sits ahead of the shifter
  logic             a_first;
  logic             exp_equal;
  logic [ ExpW-1:0] diff_ab;
  logic [ ExpW-1:0] diff_ba;
  logic             larger_sign;
  logic [ ExpW-1:0] larger_exponent;
  logic [MantW-1:0] larger_mantissa;
  logic [MantW-1:0] smaller_mantissa;
  logic             subtract;
  logic [ ExpW-1:0] exp_diff;
  logic             close;

  assign a_first          = a.exponent >= b.exponent;
  assign exp_equal        = a.exponent == b.exponent;
  assign diff_ab          = a.exponent - b.exponent;
  assign diff_ba          = b.exponent - a.exponent;
  assign larger_sign      = a_first ? a.sign : b.sign;
  assign larger_exponent  = a_first ? a.exponent : b.exponent;
  assign larger_mantissa  = a_first ? a.mantissa : b.mantissa;
  assign smaller_mantissa = a_first ? b.mantissa : a.mantissa;
  assign subtract         = a.sign ^ b.sign;
  assign exp_diff         = a_first ? diff_ab : diff_ba;
  assign close            = subtract && (exp_diff <= ExpW'(1));

  // far path alignment, sticky jammed into the last extra bit
  logic [ShiftW-1:0] shift;
  logic [AlignW-1:0] aligned;
  logic [ MantW-1:0] sticky_mask;
  logic              sticky;
  logic [ MantW-1:0] smaller_high;
  logic [ExtraW-1:0] smaller_low;

  assign shift   = (exp_diff > ExpW'(AlignW)) ? ShiftW'(AlignW) : ShiftW'(exp_diff);
  assign aligned = {smaller_mantissa, ExtraW'(0)} >> shift;

  // sticky from a mask decoded from the shift, so it does not wait for the shifter
  for (genvar i = 0; i < MantW; i++) begin : g_sticky_mask
    assign sticky_mask[i] = ShiftW'(i + ExtraW) < shift;
  end

  assign sticky = |(smaller_mantissa & sticky_mask);
  assign smaller_high = aligned[AlignW-1:ExtraW];
  assign smaller_low = {aligned[ExtraW-1:1], aligned[0] | sticky};

  // Sum, sum+1 and sum+2 come from three separate carry-propagate adders, because written as
  // one sum plus a constant they are built as an adder followed by an incrementer. The +1 rides
  // in a low bit set in both operands and the +2 goes through one carry-save row.
  logic [MantW:0] augend;
  logic [MantW:0] addend;
  logic [MantW:0] far_sum        [3];
  logic [MantW:0] plus_two_sum;
  logic [MantW:0] plus_two_carry;

  assign augend = {1'b0, larger_mantissa};
  assign addend = subtract ? ~{1'b0, smaller_high} : {1'b0, smaller_high};
  assign plus_two_sum = augend ^ addend ^ (MantW + 1)'(2);
  assign plus_two_carry = {
    augend[MantW-1:2] & addend[MantW-1:2], augend[1] | addend[1], augend[0] & addend[0], 1'b0
  };

  assign far_sum[0] = augend + addend;
  assign far_sum[1] = (MantW + 1)'(({augend, 1'b1} + {addend, 1'b1}) >> 1);
  assign far_sum[2] = plus_two_sum + plus_two_carry;

  // far path rounding by selection, exponents prepared before the sums settle
  logic      [   MantW:0] far_value;
  wide_exp_t              far_exp;
  logic      [   MantW:0] far_base;
  logic      [   MantW:0] far_next;
  logic      [ExtraW-1:0] far_low;
  logic                   borrow;
  logic                   round_up;
  logic                   far_carry;
  logic                   far_cancel;
  wide_exp_t              exp_less;
  wide_exp_t              exp_same;
  wide_exp_t              exp_more;
  logic      [ MantW-1:0] far_mant;
  wide_exp_t              far_exp_final;

  assign exp_less   = wide_exp_t'(larger_exponent) - wide_exp_t'(1);
  assign exp_same   = wide_exp_t'(larger_exponent);
  assign exp_more   = wide_exp_t'(larger_exponent) + wide_exp_t'(1);

  // a subtraction with nonzero extra bits borrows from the mantissa sum
  assign borrow     = subtract && (smaller_low != '0);
  assign far_low    = subtract ? ExtraW'(-smaller_low) : smaller_low;
  assign far_base   = (subtract && !borrow) ? far_sum[1] : far_sum[0];
  assign far_next   = (subtract && !borrow) ? far_sum[2] : far_sum[1];
  assign far_carry  = !subtract && far_base[MantW];
  assign far_cancel = subtract && !far_base[MantW-1];

  always_comb begin
    round_up  = 1'b0;
    far_value = far_base;
    far_exp   = exp_same;
    if (far_carry) begin
      round_up  = far_base[0] && ((|far_low) || far_base[1]);
      far_value = {1'b0, round_up ? far_sum[2][MantW:1] : far_base[MantW:1]};
      far_exp   = exp_more;
    end else if (!far_cancel) begin
      round_up  = far_low[ExtraW-1] && ((|far_low[ExtraW-2:0]) || far_base[0]);
      far_value = round_up ? far_next : far_base;
    end else begin
      // one place of cancellation, the first extra bit moves into the mantissa
      round_up = far_low[1] && (far_low[0] || far_low[2]);
      far_value = {
        (far_low[2] && round_up) ? far_next[MantW-1:0] : far_base[MantW-1:0], far_low[2] ^ round_up
      };
      far_exp = exp_less;
    end
  end

  // a carry out of rounding moves the exponent one up
  assign far_mant = far_value[MantW] ? far_value[MantW:1] : far_value[MantW-1:0];
  assign far_exp_final = !far_value[MantW] ? far_exp : far_cancel ? exp_same : exp_more;

  // close path, both differences and their leading zeros side by side, the one without borrow wins
  logic      [MantW+1:0] close_ab;
  logic      [  MantW:0] close_ba;
  logic      [MantW-1:0] short_ab;
  logic      [MantW-1:0] short_ba;
  logic      [ LzcW-1:0] zeros_ab;
  logic      [ LzcW-1:0] zeros_ba;
  logic                  close_pick_a;
  logic                  close_sign;
  logic      [  MantW:0] close_diff;
  logic                  close_zero;
  logic                  close_rounds;
  logic      [MantW-1:0] close_round;
  logic      [MantW-1:0] close_short;
  wide_exp_t             close_short_exp;
  logic      [ LzcW-1:0] leading_zeros;
  wide_exp_t             exp_after_shift;
  logic                  shift_fits;
  wide_exp_t             norm_shift;
  logic      [MantW-1:0] close_mant;
  wide_exp_t             close_exp;

  assign close_ab = {1'b0, a.mantissa, 1'b0}
      - (exp_equal ? {1'b0, b.mantissa, 1'b0} : {2'b0, b.mantissa});
  assign close_ba = {b.mantissa, 1'b0} - (exp_equal ? {a.mantissa, 1'b0} : {1'b0, a.mantissa});
  assign short_ab = exp_equal ? close_ab[MantW:1] : close_ab[MantW-1:0];
  assign short_ba = exp_equal ? close_ba[MantW:1] : close_ba[MantW-1:0];
  assign zeros_ab = leading_zeros_of(short_ab);
  assign zeros_ba = leading_zeros_of(short_ba);
  assign close_pick_a = exp_equal ? !close_ab[MantW+1] : a_first;
  assign close_sign = close_pick_a ? a.sign : b.sign;
  assign close_diff = close_pick_a ? close_ab[MantW:0] : close_ba;
  assign close_short = close_pick_a ? short_ab : short_ba;
  assign leading_zeros = close_pick_a ? zeros_ab : zeros_ba;
  assign close_zero = (close_diff == '0);
  assign close_rounds = close_diff[MantW];
  assign close_round = close_diff[MantW:1] + MantW'(close_diff[0] && close_diff[1]);
  assign close_short_exp = wide_exp_t'(larger_exponent) - wide_exp_t'(!exp_equal);

  // stop normalizing at the smallest exponent, which leaves a subnormal
  assign exp_after_shift = close_short_exp - wide_exp_t'(leading_zeros);
  assign shift_fits = !exp_after_shift[WideExpW-1] && (exp_after_shift != '0);
  assign norm_shift = shift_fits ? wide_exp_t'(leading_zeros) : close_short_exp - wide_exp_t'(1);

  always_comb begin
    if (close_rounds) begin
      close_mant = close_round;
      close_exp  = wide_exp_t'(larger_exponent);
    end else begin
      close_mant = close_short << norm_shift;
      close_exp  = shift_fits ? exp_after_shift : wide_exp_t'(1);
    end
  end

  // pick the path
  logic [MantW-1:0] result_mant;
  logic [ ExpW-1:0] result_exp;
  logic             result_sign;
  logic             larger_at_max;
  logic             overflow;
  logic             nan_out;
  logic             inf_out;

  assign result_mant = close ? close_mant : far_mant;
  assign result_exp = ExpW'(close ? close_exp : far_exp_final);
  assign result_sign = close ? (close_sign && !close_zero) : larger_sign;

  // only an addition can overflow, and only from the largest finite exponent
  assign larger_at_max = larger_exponent >= RVM_FP32_EXP_MAX - 8'd1;
  assign overflow = !subtract && larger_at_max && (far_carry || far_value[MantW]);
  assign nan_out = a.is_nan || b.is_nan || (a.is_inf && b.is_inf && subtract);
  assign inf_out = !nan_out && (a.is_inf || b.is_inf || overflow);

  always_comb begin
    if (nan_out) begin
      sum                   = RVM_FP32_QNAN;
      sum_unpacked.sign     = 1'b0;
      sum_unpacked.exponent = RVM_FP32_EXP_MAX;
      sum_unpacked.mantissa = {2'b11, (MantW - 2)'(0)};
      sum_unpacked.is_inf   = 1'b0;
      sum_unpacked.is_nan   = 1'b1;
    end else if (inf_out) begin
      sum                   = {larger_sign, RVM_FP32_EXP_MAX, (MantW - 1)'(0)};
      sum_unpacked.sign     = larger_sign;
      sum_unpacked.exponent = RVM_FP32_EXP_MAX;
      sum_unpacked.mantissa = {1'b1, (MantW - 1)'(0)};
      sum_unpacked.is_inf   = 1'b1;
      sum_unpacked.is_nan   = 1'b0;
    end else begin
      sum = {result_sign, result_mant[MantW-1] ? result_exp : ExpW'(0), result_mant[MantW-2:0]};
      sum_unpacked.sign = result_sign;
      sum_unpacked.exponent = (close && close_zero) ? ExpW'(1) : result_exp;
      sum_unpacked.mantissa = result_mant;
      sum_unpacked.is_inf = 1'b0;
      sum_unpacked.is_nan = 1'b0;
    end
  end

endmodule
