module rvm_coalescer
  import rvm_pkg::*;
  import rvm_coalescer_pkg::*;
#(
    parameter rvm_cfg_t CFG      = RVM_CFG_DEFAULT,
    parameter type      sm_req_t = rvm_sm_req_t
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,

    // sm request port
    input  logic    req_valid,
    output logic    req_ready,
    input  sm_req_t req,

    // active modes and port hold from the scope engine
    input  logic      [              2:0] carve_ways,
    input  rvm_addr_t                     aperture_base,
    input  rvm_addr_t                     aperture_limit,
    input  logic                          hold,
    input  logic      [CFG.num_warps-1:0] fence_open,
    output logic      [CFG.num_warps-1:0] unsent,

    // pending request table
    output logic                           prt_alloc_valid,
    input  logic                           prt_alloc_ready,
    input  logic           [RVM_PRT_W-1:0] prt_alloc_index,
    output rvm_prt_entry_t                 prt_alloc_entry,
    output logic                           prt_line_valid,
    output logic           [RVM_PRT_W-1:0] prt_line_index,
    output logic                           prt_line_last,

    // answer for the failed lanes
    output logic         err_beat_valid,
    input  logic         err_beat_ready,
    output rvm_l1_beat_t err_beat,

    // line requests
    output logic         lreq_valid,
    input  logic         lreq_ready,
    output rvm_l1_lreq_t lreq,

    // counts and fences toward the scope engine
    output logic             count_valid,
    output rvm_warp_t        count_warp,
    output logic       [5:0] count_writes,
    output logic             count_read,
    output logic             fence_valid,
    output rvm_warp_t        fence_warp,
    output rvm_scope_e       fence_scope,
    output rvm_sem_e         fence_sem,

    // error record of a malformed request
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err,

    output logic idle
);

  localparam int unsigned Lanes = RVM_LANES;
  localparam int unsigned ByteLanes = RVM_COALESCER_BYTE_LANES;
  localparam int unsigned DataBytes = RVM_COALESCER_DATA_BYTES;
  localparam int unsigned MaskBytes = RVM_COALESCER_MASK_BYTES;

  // request split into addresses and byte lanes
  rvm_addr_t          [    Lanes-1:0]                 req_addr;
  rvm_coalescer_req_t                                 req_head;
  logic               [ByteLanes-1:0][Lanes-1:0][7:0] req_data;
  logic               [ByteLanes-1:0][Lanes-1:0][7:0] req_compare;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign req_addr[lane] = req.lane[lane].addr;
    for (genvar byte_lane = 0; byte_lane < ByteLanes; byte_lane++) begin : g_byte
      assign req_data[byte_lane][lane] = req.lane[lane].data[8*byte_lane+:8];
      assign req_compare[byte_lane][lane] = req.lane[lane].compare[8*byte_lane+:8];
    end
  end

  assign req_head = '{
          warp: req.warp,
          tag: req.tag,
          op: req.op,
          space: req.space,
          size: req.size,
          scope: req.scope,
          policy: req.policy,
          sys_shared: req.sys_shared,
          amo: req.amo,
          sem: req.sem,
          lane_mask: req.lane_mask,
          addr: req_addr
      };

  // control unit
  rvm_coalescer_lreq_t                  lreq_head;
  rvm_err_e            [Lanes-1:0]      beat_err;
  logic                                 a_load;
  logic                                 b_load;
  logic                                 b_from_a;
  logic                                 b_from_bad;
  logic                                 c_load;
  logic                                 d_load;
  logic                                 spare_load;
  logic                                 spare_valid;
  rvm_op_e                              c_op;
  rvm_space_e                           c_space;
  rvm_size_e                            c_size;
  rvm_lane_mask_t                       c_lanes;
  logic                [Lanes-1:0][6:0] c_offset;
  logic                [      1:0][4:0] c_amo_lane;
  logic                [      1:0]      c_amo_valid;

  rvm_coalescer_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .sm_id            (sm_id),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req              (req_head),
      .carve_ways       (carve_ways),
      .aperture_base    (aperture_base),
      .aperture_limit   (aperture_limit),
      .hold             (hold),
      .fence_open       (fence_open),
      .unsent           (unsent),
      .prt_alloc_valid  (prt_alloc_valid),
      .prt_alloc_ready  (prt_alloc_ready),
      .prt_alloc_index  (prt_alloc_index),
      .prt_alloc_entry  (prt_alloc_entry),
      .prt_line_valid   (prt_line_valid),
      .prt_line_index   (prt_line_index),
      .prt_line_last    (prt_line_last),
      .err_beat_valid   (err_beat_valid),
      .err_beat_ready   (err_beat_ready),
      .err_beat_lane_err(beat_err),
      .lreq_valid       (lreq_valid),
      .lreq_ready       (lreq_ready),
      .lreq_head        (lreq_head),
      .count_valid      (count_valid),
      .count_warp       (count_warp),
      .count_writes     (count_writes),
      .count_read       (count_read),
      .fence_valid      (fence_valid),
      .fence_warp       (fence_warp),
      .fence_scope      (fence_scope),
      .fence_sem        (fence_sem),
      .err_valid        (err_valid),
      .err_ready        (err_ready),
      .err              (err),
      .idle             (idle),
      .a_load           (a_load),
      .b_load           (b_load),
      .b_from_a         (b_from_a),
      .b_from_bad       (b_from_bad),
      .c_load           (c_load),
      .d_load           (d_load),
      .spare_load       (spare_load),
      .spare_valid      (spare_valid),
      .c_op             (c_op),
      .c_space          (c_space),
      .c_size           (c_size),
      .c_lanes          (c_lanes),
      .c_offset         (c_offset),
      .c_amo_lane       (c_amo_lane),
      .c_amo_valid      (c_amo_valid)
  );

  // byte lanes of the store and operand crossbar
  /* verilator lint_off UNUSEDSIGNAL */  // a narrow store repeats only byte lanes 0 to 3
  logic [ByteLanes-1:0][    Lanes-1:0][7:0] c_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ByteLanes-1:0][DataBytes-1:0][7:0] lane_data;
  logic [ByteLanes-1:0][MaskBytes-1:0]      lane_mask;

  for (genvar byte_lane = 0; byte_lane < ByteLanes; byte_lane++) begin : g_bytes
    rvm_coalescer_bytes u_bytes (
        .clk        (clk),
        .rst_n      (rst_n),
        .byte_lane  (3'(byte_lane)),
        .req_data   (req_data[byte_lane]),
        .req_compare(req_compare[byte_lane]),
        .a_load     (a_load),
        .b_load     (b_load),
        .b_from_a   (b_from_a),
        .b_from_bad (b_from_bad),
        .c_load     (c_load),
        .d_load     (d_load),
        .spare_load (spare_load),
        .spare_valid(spare_valid),
        .c_op       (c_op),
        .c_space    (c_space),
        .c_size     (c_size),
        .c_lanes    (c_lanes),
        .c_offset   (c_offset),
        .c_amo_lane (c_amo_lane),
        .c_amo_valid(c_amo_valid),
        .c_data     (c_data[byte_lane]),
        .c_narrow   ({c_data[byte_lane&3], c_data[byte_lane&1], c_data[0]}),
        .data       (lane_data[byte_lane]),
        .byte_mask  (lane_mask[byte_lane])
    );
  end

  // line request and error beat
  logic [2*RVM_LINE_BITS-1:0] lreq_data;
  logic [ RVM_LINE_BYTES-1:0] lreq_mask;

  for (genvar index = 0; index < 2 * RVM_LINE_BYTES; index++) begin : g_data
    assign lreq_data[8*index+:8] = lane_data[index%ByteLanes][index/ByteLanes];
  end

  for (genvar index = 0; index < RVM_LINE_BYTES; index++) begin : g_mask
    assign lreq_mask[index] = lane_mask[index%ByteLanes][index/ByteLanes];
  end

  assign lreq = '{
          prt: lreq_head.prt,
          warp: lreq_head.warp,
          op: lreq_head.op,
          space: lreq_head.space,
          size: lreq_head.size,
          scope: lreq_head.scope,
          policy: lreq_head.policy,
          sys_shared: lreq_head.sys_shared,
          amo: lreq_head.amo,
          lanes: lreq_head.lanes,
          line: lreq_head.line,
          sectors: lreq_head.sectors,
          byte_mask: lreq_mask,
          amo_lane: lreq_head.amo_lane,
          amo_valid: lreq_head.amo_valid,
          shared_offset: lreq_head.shared_offset,
          data: lreq_data
      };

  assign err_beat = '{
          prt: lreq_head.prt,
          kind: RVM_BEAT_ERROR,
          lanes: lreq_head.lanes,
          lane_err: beat_err,
          default: '0
      };

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid && !lreq_ready |=> lreq_valid && $stable(
      lreq
  ))
  else $error("rvm_coalescer: line request changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      err_beat_valid && !err_beat_ready |=> err_beat_valid && $stable(
      err_beat
  ))
  else $error("rvm_coalescer: error beat changed while stalled");
`endif

endmodule
