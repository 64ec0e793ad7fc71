module rvm_l1_shared
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned Banks = CFG.l1_banks,
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] carve_ways,

    // shared-memory line request, held until its last pass retires
    input  logic                                                          accept_valid,
    output logic                                                          accept_ready,
    input  logic           [      RVM_PRT_W-1:0]                          accept_prt,
    input  rvm_lane_mask_t                                                accept_lanes,
    input  rvm_warp_t                                                     accept_warp,
    input  logic                                                          accept_store,
    input  rvm_size_e                                                     accept_size,
    input  logic           [      RVM_LANES-1:0][RVM_SHARED_OFFSET_W-1:0] accept_offset,
    input  logic           [2*RVM_LINE_BITS-1:0]                          accept_data,
    output logic                                                          busy,
    output logic           [      RVM_PRT_W-1:0]                          held_prt,
    output rvm_lane_mask_t                                                held_lanes,
    output rvm_warp_t                                                     held_warp,
    output logic                                                          held_store,

    // passes, each serving the lanes whose bank has no other row requested
    output logic           pass_valid,
    input  logic           pass_ready,
    output rvm_lane_mask_t pass_served,
    output logic           pass_last,
    output logic           pass_rmw,

    // bank plan of the pass in H
    input  rvm_lane_mask_t                       plan_served,
    output logic           [Banks-1:0]           plan_enable,
    output logic           [Banks-1:0][RowW-1:0] plan_row,
    output logic           [Banks-1:0][    31:0] plan_data,
    output logic           [Banks-1:0][     3:0] plan_byte_enable,

    // lane crossbar of the pass in R
    input  logic                                 gather_valid,
    input  rvm_lane_mask_t                       gather_served,
    input  logic           [    Banks-1:0][31:0] gather_data,
    input  logic           [    Banks-1:0][ 1:0] gather_error,
    output logic           [RVM_LANES-1:0][63:0] result_data,
    output rvm_err_e       [RVM_LANES-1:0]       result_err,
    output logic                                 result_parity,
    input  logic                                 retire
);

  localparam int unsigned Lanes = RVM_LANES;
  localparam int unsigned PlanBanks = 8;
  localparam int unsigned SliceLanes = 8;

  // wires between the units
  rvm_size_e                            size;
  logic                                 wide;
  logic                                 accepted;
  logic           [Lanes-1:0][     6:0] lane_offset;
  logic           [Lanes-1:0][     6:2] lane_word_index;
  logic           [Lanes-1:0][RowW-1:0] lane_row;
  logic           [Lanes-1:0][    31:0] lane_word;
  logic           [Lanes-1:0][    31:0] lane_high;
  logic           [Lanes-1:0][     3:0] lane_bytes;
  rvm_lane_mask_t                       gather_bad;

  rvm_l1_shared_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .carve_ways   (carve_ways),
      .accept_valid (accept_valid),
      .accept_ready (accept_ready),
      .accept_prt   (accept_prt),
      .accept_lanes (accept_lanes),
      .accept_warp  (accept_warp),
      .accept_store (accept_store),
      .accept_size  (accept_size),
      .accept_offset(accept_offset),
      .accepted     (accepted),
      .busy         (busy),
      .held_prt     (held_prt),
      .held_lanes   (held_lanes),
      .held_warp    (held_warp),
      .held_store   (held_store),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass_served  (pass_served),
      .pass_last    (pass_last),
      .pass_rmw     (pass_rmw),
      .size         (size),
      .wide         (wide),
      .lane_offset  (lane_offset),
      .lane_row     (lane_row),
      .gather_valid (gather_valid),
      .gather_bad   (gather_bad),
      .result_parity(result_parity),
      .retire       (retire)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_word_index[lane] = lane_offset[lane][6:2];
  end

  // bank plan, a slice per group of banks
  for (genvar group = 0; group < Banks / PlanBanks; group++) begin : g_plan
    rvm_l1_shared_plan #(
        .CFG  (CFG),
        .BANKS(PlanBanks)
    ) u_plan (
        .clk             (clk),
        .rst_n           (rst_n),
        .first_bank      (5'(group * PlanBanks)),
        .plan_served     (plan_served),
        .wide            (wide),
        .lane_word_index (lane_word_index),
        .lane_row        (lane_row),
        .lane_word       (lane_word),
        .lane_high       (lane_high),
        .lane_bytes      (lane_bytes),
        .plan_enable     (plan_enable[group*PlanBanks+:PlanBanks]),
        .plan_row        (plan_row[group*PlanBanks+:PlanBanks]),
        .plan_data       (plan_data[group*PlanBanks+:PlanBanks]),
        .plan_byte_enable(plan_byte_enable[group*PlanBanks+:PlanBanks])
    );
  end

  // store words and lane crossbar, a slice per group of lanes
  for (genvar group = 0; group < Lanes / SliceLanes; group++) begin : g_lanes
    rvm_l1_shared_lanes #(
        .CFG  (CFG),
        .LANES(SliceLanes)
    ) u_lanes (
        .clk          (clk),
        .rst_n        (rst_n),
        .accepted     (accepted),
        .accept_data  (accept_data[group*SliceLanes*64+:SliceLanes*64]),
        .held_store   (held_store),
        .size         (size),
        .wide         (wide),
        .lane_offset  (lane_offset[group*SliceLanes+:SliceLanes]),
        .lane_word    (lane_word[group*SliceLanes+:SliceLanes]),
        .lane_high    (lane_high[group*SliceLanes+:SliceLanes]),
        .lane_bytes   (lane_bytes[group*SliceLanes+:SliceLanes]),
        .gather_valid (gather_valid),
        .gather_served(gather_served[group*SliceLanes+:SliceLanes]),
        .gather_data  (gather_data),
        .gather_error (gather_error),
        .result_data  (result_data[group*SliceLanes+:SliceLanes]),
        .result_err   (result_err[group*SliceLanes+:SliceLanes]),
        .gather_bad   (gather_bad[group*SliceLanes+:SliceLanes])
    );
  end

`ifndef SYNTHESIS
  if (Banks != 32) begin : g_bank_check
    $error("rvm_l1_shared: a line is 32 banks of one word");
  end
`endif

endmodule
