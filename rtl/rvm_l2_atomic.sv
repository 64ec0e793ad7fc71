module rvm_l2_atomic
  import rvm_pkg::*;
  import rvm_l2_atomic_fp_pkg::*;
#(
    parameter rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter int unsigned FWD_WINDOW = 4
) (
    input logic clk,
    input logic rst_n,

    // operation with its sector as read from the data array
    input logic           op_valid,
    input rvm_l2_amo_op_t op,

    // result, to be written back to the array in the cycle it is valid
    output logic               result_valid,
    output rvm_l2_amo_result_t result,

    // sectors with an operation in flight, for the slice's line hazard check
    output logic            [3:0] busy_valid,
    output rvm_l2_amo_key_t       busy_key  [4]
);

  localparam int unsigned Latency = 4;
  localparam int unsigned HistoryDepth = FWD_WINDOW + 1;
  localparam int unsigned Dwords = RVM_SECTOR_BITS / 64;
  localparam int unsigned DwordW = $clog2(Dwords);
  localparam int unsigned Sources = HistoryDepth + 2;
  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
  localparam rvm_l2_amo_key_t KeyOnes = '1;
  localparam int unsigned KeySetW = $bits(KeyOnes.set);
  localparam int unsigned KeyWayW = $bits(KeyOnes.way);

  typedef logic [63:0] dword_t;
  typedef logic [DwordW-1:0] dword_index_t;

  // fields that ride along to the result
  typedef struct packed {
    logic [1:0]               lane_valid;
    logic                     poison;
    logic [RVM_SM_W-1:0]      src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_warp_t                warp;
  } meta_t;

  if (SetW > KeySetW || WayW > KeyWayW) begin : g_key_check
    $error("rvm_l2_atomic: sector key too narrow for the configured sets and ways");
  end

  function automatic dword_t dword_of(input rvm_sector_data_t sector, input dword_index_t index);
    return sector[64*index+:64];
  endfunction

  // input stage, a two-lane op stays one more cycle for its second lane
  logic           a_valid;
  logic           a_first;
  logic           a_more;
  logic           a_lane;
  rvm_l2_amo_op_t a_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_first <= 1'b0;
      a_more  <= 1'b0;
      a_lane  <= 1'b0;
    end else if (a_valid && a_more) begin
      a_first <= 1'b0;
      a_more  <= 1'b0;
      a_lane  <= 1'b1;
    end else begin
      a_valid <= op_valid;
      a_first <= 1'b1;
      a_more  <= op.lane_valid == 2'b11;
      a_lane  <= op.lane_valid == 2'b10;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && !(a_valid && a_more)) a_op <= op;
  end

  // execute and result registers, declared here for the forwarding search
  logic                                  x_exec;
  logic                                  x_wide;
  logic                                  x_half;
  logic                                  x_valid;
  rvm_l2_amo_key_t                       x_key;
  dword_index_t                          x_dword;
  rvm_sector_data_t                      x_base_full;
  logic                                  r_valid;
  logic                                  r_last;
  logic                                  r_two;
  rvm_l2_amo_result_t                    r_result;
  dword_t                                r_dword;
  rvm_fp32_t                             r_unpacked     [           2];
  logic                                  d_valid;
  rvm_l2_amo_result_t                    d_result;
  logic               [HistoryDepth-1:0] history_valid;
  rvm_l2_amo_key_t                       history_key    [HistoryDepth];
  rvm_sector_data_t                      history_sector [HistoryDepth];
  logic               [HistoryDepth-1:0] history_poison;

  // newest older copy of the sector, from results in flight or written within the window
  logic                                  source_valid   [     Sources];
  rvm_l2_amo_key_t                       source_key     [     Sources];
  rvm_sector_data_t                      source_sector  [     Sources];
  logic                                  source_poison  [     Sources];
  rvm_sector_data_t                      older_sector;
  logic                                  older_poison;

  always_comb begin
    source_valid[0]  = r_valid;
    source_key[0]    = r_result.key;
    source_sector[0] = r_result.sector_data;
    source_poison[0] = r_result.poison;
    source_valid[1]  = d_valid;
    source_key[1]    = d_result.key;
    source_sector[1] = d_result.sector_data;
    source_poison[1] = d_result.poison;
    for (int i = 0; i < HistoryDepth; i++) begin
      source_valid[i+2]  = history_valid[i];
      source_key[i+2]    = history_key[i];
      source_sector[i+2] = history_sector[i];
      source_poison[i+2] = history_poison[i];
    end
  end

  always_comb begin
    older_sector = a_op.sector_data;
    older_poison = 1'b0;
    for (int i = Sources - 1; i >= 0; i--) begin
      if (source_valid[i] && (source_key[i] == a_op.key)) begin
        older_sector = source_sector[i];
        older_poison = source_poison[i];
      end
    end
  end

  // operand preparation one stage ahead of the loop
  logic               a_match_prev;
  logic         [2:0] a_word;
  dword_index_t       a_dword;
  dword_t             a_prev_dword;
  dword_t             a_older_dword;
  dword_t             a_other_dword;

  assign a_word = a_op.word[a_lane];
  assign a_dword = a_word[2:1];
  assign a_match_prev = x_valid && (x_key == a_op.key);
  assign a_prev_dword = dword_of(x_base_full, a_dword);
  assign a_older_dword = dword_of(older_sector, a_dword);
  assign a_other_dword = a_match_prev ? a_prev_dword : a_older_dword;

  // the fp32 operand comes from the loop only when the op in execute writes that very word
  logic      [1:0] x_writes_half;
  logic      [1:0] a_fp_from_loop;
  logic            a_fadd_loop;
  rvm_fp32_t       a_fadd_other;

  assign x_writes_half[0] = x_exec && (x_wide || !x_half);
  assign x_writes_half[1] = x_exec && (x_wide || x_half);
  assign a_fp_from_loop[0] = a_match_prev && (a_dword == x_dword) && !a_word[0] && x_writes_half[0];
  assign a_fp_from_loop[1] = a_match_prev && (a_dword == x_dword) && a_word[0] && x_writes_half[1];

  // execute stage registers
  logic             x_lane;
  logic             x_first;
  logic             x_last;
  logic             x_two;
  logic             x_match_prev;
  logic             x_same_dword;
  rvm_amo_e         x_amo;
  dword_t           x_operand;
  dword_t           x_compare;
  rvm_fp32_t        x_operand_unpacked;
  rvm_sector_data_t x_base_sector;
  logic             x_base_poison;
  dword_t           x_other_dword;
  rvm_fp32_t        x_other_unpacked   [2];
  rvm_fp32_t        x_fadd_base;
  logic             x_is_fadd;
  meta_t            x_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) x_valid <= 1'b0;
    else x_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      x_key <= a_op.key;
      x_exec <= a_op.lane_valid[a_lane];
      x_lane <= a_lane;
      x_first <= a_first;
      x_last <= !a_more;
      x_two <= a_op.lane_valid == 2'b11;
      x_match_prev <= a_match_prev;
      x_same_dword <= a_match_prev && (a_dword == x_dword);
      x_amo <= a_op.amo;
      x_wide <= a_op.wide;
      x_half <= a_word[0];
      x_dword <= a_dword;
      x_operand <= a_op.operand[a_lane];
      x_compare <= a_op.compare[a_lane];
      x_operand_unpacked <= rvm_fp32_unpack(a_op.operand[a_lane][31:0]);
      x_base_sector <= older_sector;
      x_base_poison <= older_poison;
      x_other_dword <= a_other_dword;
      x_other_unpacked[0] <= rvm_fp32_unpack(a_other_dword[31:0]);
      x_other_unpacked[1] <= rvm_fp32_unpack(a_other_dword[63:32]);
      x_is_fadd <= a_op.amo == RVM_AMO_FADD;
      x_meta.lane_valid <= a_op.lane_valid;
      x_meta.poison <= a_op.poison;
      x_meta.src <= a_op.src;
      x_meta.id <= a_op.id;
      x_meta.warp <= a_op.warp;
    end
  end

  // forwarding loop operands
  dword_t    base_dword;
  rvm_fp32_t base_unpacked[2];
  logic      base_poison;

  assign x_base_full      = x_match_prev ? r_result.sector_data : x_base_sector;
  assign base_poison      = x_match_prev ? r_result.poison : x_base_poison;
  assign base_dword       = x_same_dword ? r_dword : x_other_dword;
  assign base_unpacked[0] = x_same_dword ? r_unpacked[0] : x_other_unpacked[0];
  assign base_unpacked[1] = x_same_dword ? r_unpacked[1] : x_other_unpacked[1];

  // integer and fp32 lane
  logic      [31:0] base_word;
  dword_t           value;
  dword_t           signed_value;
  dword_t           signed_operand;
  dword_t           unsigned_operand;
  dword_t           unsigned_compare;
  logic             less_signed;
  logic             less_unsigned;
  dword_t           combined;
  logic      [31:0] fadd_sum;
  rvm_fp32_t        fadd_unpacked;
  dword_t           new_dword;
  dword_t           old_value;
  rvm_fp32_t        new_unpacked     [2];

  assign base_word        = x_half ? base_dword[63:32] : base_dword[31:0];
  assign value            = x_wide ? base_dword : {32'b0, base_word};
  assign signed_value     = x_wide ? base_dword : {{32{base_word[31]}}, base_word};
  assign signed_operand   = x_wide ? x_operand : {{32{x_operand[31]}}, x_operand[31:0]};
  assign unsigned_operand = x_wide ? x_operand : {32'b0, x_operand[31:0]};
  assign unsigned_compare = x_wide ? x_compare : {32'b0, x_compare[31:0]};
  assign less_signed      = $signed(signed_value) < $signed(signed_operand);
  assign less_unsigned    = value < unsigned_operand;

  rvm_l2_atomic_fadd u_fadd (
      .a           (x_fadd_base),
      .b           (x_operand_unpacked),
      .sum         (fadd_sum),
      .sum_unpacked(fadd_unpacked)
  );

  always_comb begin
    unique case (x_amo)
      RVM_AMO_ADD:  combined = value + unsigned_operand;
      RVM_AMO_SMIN: combined = less_signed ? value : unsigned_operand;
      RVM_AMO_SMAX: combined = less_signed ? unsigned_operand : value;
      RVM_AMO_UMIN: combined = less_unsigned ? value : unsigned_operand;
      RVM_AMO_UMAX: combined = less_unsigned ? unsigned_operand : value;
      RVM_AMO_AND:  combined = value & unsigned_operand;
      RVM_AMO_OR:   combined = value | unsigned_operand;
      RVM_AMO_XOR:  combined = value ^ unsigned_operand;
      RVM_AMO_EXCH: combined = unsigned_operand;
      RVM_AMO_CAS:  combined = (value == unsigned_compare) ? unsigned_operand : value;
      default:      combined = value;
    endcase
  end

  // the adder result skips the integer select to keep the fp32 loop short
  logic [31:0] new_word;

  assign new_word = x_is_fadd ? fadd_sum : combined[31:0];

  always_comb begin
    new_dword       = base_dword;
    new_unpacked[0] = base_unpacked[0];
    new_unpacked[1] = base_unpacked[1];
    if (x_exec) begin
      if (x_wide) new_dword = combined;
      else if (x_half) new_dword[63:32] = new_word;
      else new_dword[31:0] = new_word;

      // An fadd result is forwarded unpacked straight from the adder. Other results are
      // unpacked from the integer lane and never from the written dword, which also carries
      // the packed adder sum and would put the unpacking into the fp32 loop.
      if (x_is_fadd) begin
        new_unpacked[x_half] = fadd_unpacked;
      end else if (x_wide) begin
        new_unpacked[0] = rvm_fp32_unpack(combined[31:0]);
        new_unpacked[1] = rvm_fp32_unpack(combined[63:32]);
      end else begin
        new_unpacked[x_half] = rvm_fp32_unpack(combined[31:0]);
      end
    end
  end

  assign old_value = x_exec ? value : '0;

  // The next fadd takes its base straight from this cycle's adder through one select whose
  // control comes from registers, so the loop is the adder and a 2:1 mux. The base register has
  // no enable because it is read only in a cycle after a valid input stage.
  always_comb begin
    unique case (a_fp_from_loop)
      2'b01: a_fadd_other = new_unpacked[0];
      2'b10: a_fadd_other = new_unpacked[1];
      default:
      a_fadd_other = rvm_fp32_unpack(a_word[0] ? a_other_dword[63:32] : a_other_dword[31:0]);
    endcase
  end

  assign a_fadd_loop = x_is_fadd && (a_fp_from_loop != 2'b00);

  always_ff @(posedge clk) begin
    x_fadd_base <= a_fadd_loop ? fadd_unpacked : a_fadd_other;
  end

  // result register
  rvm_sector_data_t new_sector;

  always_comb begin
    new_sector = x_base_full;
    new_sector[64*x_dword+:64] = new_dword;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_last  <= 1'b0;
      r_two   <= 1'b0;
    end else begin
      r_valid <= x_valid;
      r_last  <= x_last;
      r_two   <= x_two;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      r_result.key               <= x_key;
      r_result.sector_data       <= new_sector;
      r_result.old_value[x_lane] <= old_value;
      if (x_first) r_result.old_value[!x_lane] <= '0;
      r_result.lane_valid <= x_meta.lane_valid;
      r_result.poison     <= base_poison || x_meta.poison;
      r_result.src        <= x_meta.src;
      r_result.id         <= x_meta.id;
      r_result.warp       <= x_meta.warp;
      r_dword             <= new_dword;
      r_unpacked[0]       <= new_unpacked[0];
      r_unpacked[1]       <= new_unpacked[1];
    end
  end

  // single-lane results wait one cycle so that every op takes the same latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= r_valid && r_last && !r_two;
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_last && !r_two) d_result <= r_result;
  end

  assign result_valid = d_valid || (r_valid && r_last && r_two);
  assign result       = d_valid ? d_result : r_result;

  // results already written, kept for reads that were issued before the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_valid <= '0;
    else history_valid <= HistoryDepth'({history_valid, result_valid});
  end

  always_ff @(posedge clk) begin
    history_key[0]    <= result.key;
    history_sector[0] <= result.sector_data;
    history_poison[0] <= result.poison;
    for (int i = 1; i < HistoryDepth; i++) begin
      history_key[i]    <= history_key[i-1];
      history_sector[i] <= history_sector[i-1];
      history_poison[i] <= history_poison[i-1];
    end
  end

  // sectors of the ops presented in the last four cycles
  logic            [Latency-1:0] busy_shift;
  rvm_l2_amo_key_t               busy_shift_key[Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_shift <= '0;
    else busy_shift <= {busy_shift[Latency-2:0], op_valid};
  end

  always_ff @(posedge clk) begin
    busy_shift_key[0] <= op.key;
    for (int i = 1; i < Latency; i++) busy_shift_key[i] <= busy_shift_key[i-1];
  end

  assign busy_valid = busy_shift;
  for (genvar i = 0; i < Latency; i++) begin : g_busy
    assign busy_key[i] = busy_shift_key[i];
  end

`ifndef SYNTHESIS
  // the cycle after a two-lane op belongs to its second lane
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.lane_valid == 2'b11 |=> !op_valid)
  else $error("rvm_l2_atomic: op presented in the second-lane cycle of a two-lane op");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid && op.lane_valid[lane] && op.wide |-> !op.word[lane][0] && op.amo != RVM_AMO_FADD)
    else $error("rvm_l2_atomic: lane %0d 64-bit op misaligned or fadd", lane);
    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid && op.lane_valid[lane] |-> op.amo inside {[RVM_AMO_ADD : RVM_AMO_FADD]})
    else $error("rvm_l2_atomic: lane %0d reserved atomic op", lane);
  end

  // fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> ##Latency result_valid && result.key == $past(
      op.key, Latency
  ))
  else $error("rvm_l2_atomic: result missing or out of order");
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(op_valid, Latency))
  else $error("rvm_l2_atomic: result without an op");
  assert property (@(posedge clk) disable iff (!rst_n) !(d_valid && r_valid && r_last && r_two))
  else $error("rvm_l2_atomic: one-lane and two-lane results collide");
`endif

endmodule
