package rvm_tb_pkg;
  import rvm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned STALL_CYCLES = 10000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned TB_WARPS = 64;
  localparam int unsigned TB_L1_WAYS = 4;
  localparam int unsigned AXI_LATENCY = 144;
  localparam int unsigned AXI_LATENCY_RANDOM = 32;
  localparam int unsigned RESET_SWEEP_LIMIT = 256;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;

  // register offsets
  localparam logic [11:0] CSR_ID = 12'h000;
  localparam logic [11:0] CSR_VERSION = 12'h004;
  localparam logic [11:0] CSR_CONFIG = 12'h008;
  localparam logic [11:0] CSR_APERTURE_BASE = 12'h010;
  localparam logic [11:0] CSR_APERTURE_LIMIT = 12'h014;
  localparam logic [11:0] CSR_HASH = 12'h018;
  localparam logic [11:0] CSR_MODE_PENDING = 12'h01C;
  localparam logic [11:0] CSR_CARVE = 12'h040;
  localparam logic [11:0] CSR_ERR_STATUS = 12'h080;
  localparam logic [11:0] CSR_ERR_OVERFLOW = 12'h084;
  localparam logic [11:0] CSR_ERR_INFO = 12'h088;
  localparam logic [11:0] CSR_ERR_ADDR_LO = 12'h08C;
  localparam logic [11:0] CSR_ERR_ADDR_HI = 12'h090;
  localparam logic [11:0] CSR_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] CSR_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] CSR_MAINT_CMD = 12'h100;
  localparam logic [11:0] CSR_MAINT_STATUS = 12'h104;
  localparam logic [11:0] CSR_COUNTER = 12'h200;

  // program items
  typedef enum int {
    ITEM_REQ,
    ITEM_DRAIN,
    ITEM_DELAY,
    ITEM_WAIT_FLAG,
    ITEM_SET_FLAG
  } item_e;

  // byte history entry: wild, value, writing op
  typedef struct packed {
    logic        wild;
    logic [7:0]  value;
    logic [31:0] op_id;
  } hist_entry_t;

  typedef class rvm_tb_env;
  typedef int unsigned uint_list_t[];

  function automatic int unsigned size_bytes(logic [1:0] size);
    return 1 << size;
  endfunction

  function automatic logic [7:0] initial_byte(longint unsigned addr);
    logic [63:0] x;
    x = (addr >> 3) * 64'h9E3779B97F4A7C15 ^ 64'hC2B2AE3D27D4EB4F;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[8*(addr%8)+:8];
  endfunction

  function automatic logic [31:0] fp32_add(logic [31:0] a, logic [31:0] b);
    logic sa, sb, sign;
    logic [7:0] ea, eb;
    int xa, xb, x, d;
    logic [23:0] ma, mb;
    logic [27:0] fa, fb, s, lost;
    logic [24:0] m;
    logic round_up;
    int e;
    ea = a[30:23];
    eb = b[30:23];
    if ((ea == 8'hFF && a[22:0] != 0) || (eb == 8'hFF && b[22:0] != 0)) return 32'h7FC00000;
    if (ea == 8'hFF && eb == 8'hFF) return (a[31] == b[31]) ? a : 32'h7FC00000;
    if (ea == 8'hFF) return a;
    if (eb == 8'hFF) return b;
    ma = {ea != 0, a[22:0]};
    mb = {eb != 0, b[22:0]};
    xa = (ea == 0) ? 1 : int'(ea);
    xb = (eb == 0) ? 1 : int'(eb);
    sa = a[31];
    sb = b[31];
    if (xa < xb || (xa == xb && ma < mb)) begin
      {sa, sb} = {sb, sa};
      {ma, mb} = {mb, ma};
      {xa, xb} = {xb, xa};
    end
    d  = xa - xb;
    fa = {1'b0, ma, 3'b000};
    fb = {1'b0, mb, 3'b000};
    if (d >= 27) begin
      fb = (mb != 0) ? 28'd1 : 28'd0;
    end else if (d > 0) begin
      lost = fb & ((28'd1 << d) - 1);
      fb   = (fb >> d) | ((lost != 0) ? 28'd1 : 28'd0);
    end
    s = (sa == sb) ? fa + fb : fa - fb;
    if (s == 0) return (sa == sb) ? {sa, 31'd0} : 32'd0;
    sign = sa;
    x = xa;
    if (s[27]) begin
      s = (s >> 1) | {27'd0, s[0]};
      x++;
    end else begin
      while (!s[26] && x > 1) begin
        s = s << 1;
        x--;
      end
    end
    round_up = s[2] && (s[1] || s[0] || s[3]);
    m = {1'b0, s[26:3]} + {24'd0, round_up};
    if (m[24]) begin
      m = m >> 1;
      x++;
    end
    e = m[23] ? x : 0;
    if (e >= 255) return {sign, 8'hFF, 23'd0};
    return {sign, e[7:0], m[22:0]};
  endfunction

  function automatic logic [63:0] amo_result(rvm_amo_e amo, bit wide, logic [63:0] old_value,
                                             logic [63:0] data, logic [63:0] compare);
    logic [63:0] o, v, c, r;
    o = wide ? old_value : {32'd0, old_value[31:0]};
    v = wide ? data : {32'd0, data[31:0]};
    c = wide ? compare : {32'd0, compare[31:0]};
    case (amo)
      RVM_AMO_ADD: r = o + v;
      RVM_AMO_SMIN:
      r = wide ?
          (($signed(o) < $signed(v)) ? o : v) : (($signed(o[31:0]) < $signed(v[31:0])) ? o : v);
      RVM_AMO_SMAX:
      r = wide ?
          (($signed(o) > $signed(v)) ? o : v) : (($signed(o[31:0]) > $signed(v[31:0])) ? o : v);
      RVM_AMO_UMIN: r = (o < v) ? o : v;
      RVM_AMO_UMAX: r = (o > v) ? o : v;
      RVM_AMO_AND: r = o & v;
      RVM_AMO_OR: r = o | v;
      RVM_AMO_XOR: r = o ^ v;
      RVM_AMO_EXCH: r = v;
      RVM_AMO_CAS: r = (o == c) ? v : o;
      RVM_AMO_FADD: r = {32'd0, fp32_add(o[31:0], v[31:0])};
      default: r = o;
    endcase
    return wide ? r : {32'd0, r[31:0]};
  endfunction

  `include "dv/tb/rvm_tb_rng.sv"
  `include "dv/tb/rvm_tb_vc.sv"
  `include "dv/tb/rvm_tb_op.sv"
  `include "dv/tb/rvm_tb_prog.sv"
  `include "dv/tb/rvm_tb_warp.sv"
  `include "dv/tb/rvm_tb_sm.sv"
  `include "dv/tb/rvm_tb_mem.sv"
  `include "dv/tb/rvm_tb_axi.sv"
  `include "dv/tb/rvm_tb_apb.sv"
  `include "dv/tb/rvm_tb_ref.sv"
  `include "dv/tb/rvm_tb_scoreboard.sv"
  `include "dv/tb/rvm_tb_prog_random.sv"
  `include "dv/tb/rvm_tb_prog_stream.sv"
  `include "dv/tb/rvm_tb_env.sv"
  `include "dv/tb/rvm_tb_prog_mp_consumer.sv"
  `include "dv/tb/rvm_tb_lock_state.sv"
  `include "dv/tb/rvm_tb_prog_lock.sv"
  `include "dv/tb/rvm_tb_l1_set.sv"
  `include "dv/tb/rvm_tb_suite.sv"
  `include "dv/tb/rvm_tb_corner_tests.sv"
  `include "dv/tb/rvm_tb_hazard_tests.sv"
  `include "dv/tb/rvm_tb_tests.sv"
  `include "dv/tb/rvm_tb_axi_watch.sv"
  `include "dv/tb/rvm_tb_feature_tests.sv"
  `include "dv/tb/rvm_tb_stress_tests.sv"
  `include "dv/tb/rvm_tb_wait_tests.sv"
  `include "dv/tb/rvm_tb_contain_tests.sv"
  `include "dv/tb/rvm_tb_scrub_tests.sv"
  `include "dv/tb/rvm_tb_port_rule_tests.sv"

endpackage
