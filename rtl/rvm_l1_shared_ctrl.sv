module rvm_l1_shared_ctrl
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] carve_ways,

    // shared-memory line request, held until its last pass retires
    input  logic                                                    accept_valid,
    output logic                                                    accept_ready,
    input  logic           [RVM_PRT_W-1:0]                          accept_prt,
    input  rvm_lane_mask_t                                          accept_lanes,
    input  rvm_warp_t                                               accept_warp,
    input  logic                                                    accept_store,
    input  rvm_size_e                                               accept_size,
    input  logic           [RVM_LANES-1:0][RVM_SHARED_OFFSET_W-1:0] accept_offset,
    output logic                                                    accepted,
    output logic                                                    busy,
    output logic           [RVM_PRT_W-1:0]                          held_prt,
    output rvm_lane_mask_t                                          held_lanes,
    output rvm_warp_t                                               held_warp,
    output logic                                                    held_store,

    // passes, each serving the lanes whose bank has no other row requested
    output logic           pass_valid,
    input  logic           pass_ready,
    output rvm_lane_mask_t pass_served,
    output logic           pass_last,
    output logic           pass_rmw,

    // held lanes for the lane slices and the bank plan
    output rvm_size_e                           size,
    output logic                                wide,
    output logic      [RVM_LANES-1:0][     6:0] lane_offset,
    output logic      [RVM_LANES-1:0][RowW-1:0] lane_row,

    // parity of the lanes that the crossbar answers
    input  logic           gather_valid,
    input  rvm_lane_mask_t gather_bad,
    output logic           result_parity,
    input  logic           retire
);

  localparam int unsigned Lanes = RVM_LANES;
  localparam int unsigned SetW = $clog2(CFG.l1_sets);

  logic                                                issuing;
  rvm_lane_mask_t                                      remaining;
  logic           [Lanes-1:0][RVM_SHARED_OFFSET_W-1:0] offset;
  logic           [Lanes-1:0][               RowW-1:0] row;
  logic           [Lanes-1:0][              Lanes-1:0] same_group;
  logic           [Lanes-1:0][              Lanes-1:0] same_row;
  rvm_lane_mask_t                                      leader;
  logic                                                buffer_parity;

  function automatic logic [4:0] bank_of(input logic [6:2] word, input logic lane_wide);
    return lane_wide ? {word[6:3], 1'b0} : word;
  endfunction

  // accept and conflict matrices
  assign accept_ready = !busy;
  assign accepted = accept_valid && accept_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      issuing    <= 1'b0;
      remaining  <= '0;
      offset     <= '0;
      row        <= '0;
      same_group <= '0;
      same_row   <= '0;
      size       <= RVM_SIZE_1;
      wide       <= 1'b0;
      held_prt   <= '0;
      held_lanes <= '0;
      held_warp  <= '0;
      held_store <= 1'b0;
    end else if (accepted) begin
      busy       <= 1'b1;
      issuing    <= 1'b1;
      remaining  <= accept_lanes;
      offset     <= accept_offset;
      size       <= accept_size;
      wide       <= accept_size == RVM_SIZE_8;
      held_prt   <= accept_prt;
      held_lanes <= accept_lanes;
      held_warp  <= accept_warp;
      held_store <= accept_store;
      for (int lane = 0; lane < Lanes; lane++) begin
        row[lane] <= (RowW'(carve_ways) << SetW) + RowW'(accept_offset[lane] >> RVM_LINE_OFFSET_W);
        for (int other = 0; other < Lanes; other++) begin
          same_group[lane][other] <= bank_of(
              accept_offset[lane][6:2], accept_size == RVM_SIZE_8
          ) == bank_of(
              accept_offset[other][6:2], accept_size == RVM_SIZE_8
          );
          same_row[lane][other] <= accept_offset[lane][RVM_SHARED_OFFSET_W-1:7]
              == accept_offset[other][RVM_SHARED_OFFSET_W-1:7];
        end
      end
    end else begin
      if (pass_valid && pass_ready) begin
        remaining <= remaining & ~pass_served;
        if (pass_last) issuing <= 1'b0;
      end
      if (retire) busy <= 1'b0;
    end
  end

  // lowest remaining lane of each bank leads, every lane on its row goes along
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic below;
      below = 1'b0;
      for (int other = 0; other < lane; other++) begin
        below = below | (remaining[other] && same_group[lane][other]);
      end
      leader[lane] = remaining[lane] && !below;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      pass_served[lane] = remaining[lane] && |(leader & same_group[lane] & same_row[lane]);
    end
  end

  assign pass_valid = issuing;
  assign pass_last  = (remaining & ~pass_served) == '0;
  assign pass_rmw   = held_store && (size == RVM_SIZE_1 || size == RVM_SIZE_2);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_offset[lane] = offset[lane][6:0];
      lane_row[lane] = row[lane];
    end
  end

  // parity of the read, gathered over the passes of the request
  assign result_parity = buffer_parity | (|gather_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_parity <= 1'b0;
    end else if (accepted) begin
      buffer_parity <= 1'b0;
    end else if (gather_valid) begin
      buffer_parity <= result_parity;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_valid |-> pass_served != '0 || pass_last)
  else $error("rvm_l1_shared_ctrl: pass serves no lane");
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> busy && !issuing)
  else $error("rvm_l1_shared_ctrl: retire without a finished request");
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid && !pass_ready |=> pass_valid)
  else $error("rvm_l1_shared_ctrl: pass withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) gather_bad != '0 |-> gather_valid && !held_store)
  else $error("rvm_l1_shared_ctrl: parity error outside a read gather");
`endif

endmodule
