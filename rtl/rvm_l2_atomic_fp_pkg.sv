package rvm_l2_atomic_fp_pkg;

  localparam int unsigned RVM_FP32_EXP_W = 8;
  localparam int unsigned RVM_FP32_MANT_W = 24;
  localparam logic [RVM_FP32_EXP_W-1:0] RVM_FP32_EXP_MAX = 8'hff;
  localparam logic [31:0] RVM_FP32_QNAN = 32'h7fc0_0000;

  // operand kept unpacked between atomics, zero and subnormals carry exponent 1
  typedef struct packed {
    logic                       sign;
    logic [RVM_FP32_EXP_W-1:0]  exponent;
    logic [RVM_FP32_MANT_W-1:0] mantissa;
    logic                       is_inf;
    logic                       is_nan;
  } rvm_fp32_t;

  function automatic rvm_fp32_t rvm_fp32_unpack(input logic [31:0] value);
    rvm_fp32_t unpacked;
    logic      exp_zero;
    logic      exp_max;
    logic      frac_zero;
    exp_zero          = (value[30:23] == '0);
    exp_max           = (value[30:23] == RVM_FP32_EXP_MAX);
    frac_zero         = (value[22:0] == '0);
    unpacked.sign     = value[31];
    unpacked.exponent = exp_zero ? RVM_FP32_EXP_W'(1) : value[30:23];
    unpacked.mantissa = {!exp_zero, value[22:0]};
    unpacked.is_inf   = exp_max && frac_zero;
    unpacked.is_nan   = exp_max && !frac_zero;
    return unpacked;
  endfunction

endpackage
