module rvm_l1_shared_plan
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned BANKS = 8,
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets)
) (
    input logic       clk,
    input logic       rst_n,
    // number of the first bank of this slice, a multiple of BANKS
    input logic [4:0] first_bank,

    // held lanes and those served by the pass in H
    input rvm_lane_mask_t                           plan_served,
    input logic                                     wide,
    input logic           [RVM_LANES-1:0][     6:2] lane_word_index,
    input logic           [RVM_LANES-1:0][RowW-1:0] lane_row,
    input logic           [RVM_LANES-1:0][    31:0] lane_word,
    input logic           [RVM_LANES-1:0][    31:0] lane_high,
    input logic           [RVM_LANES-1:0][     3:0] lane_bytes,

    // plan of the slice's banks
    output logic [BANKS-1:0]           plan_enable,
    output logic [BANKS-1:0][RowW-1:0] plan_row,
    output logic [BANKS-1:0][    31:0] plan_data,
    output logic [BANKS-1:0][     3:0] plan_byte_enable
);

  localparam int unsigned Lanes = RVM_LANES;

  logic [Lanes-1:0][31:0] lane_keep;

  function automatic logic covers(input logic [6:2] word, input logic lane_wide, input int bank);
    return lane_wide ? word[6:3] == 4'(bank >> 1) : word == 5'(bank);
  endfunction

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < 4; index++) begin
        lane_keep[lane][8*index+:8] = {8{lane_bytes[lane][index]}};
      end
    end
  end

  // bank plan, the highest lane wins a byte written twice
  always_comb begin
    plan_enable = '0;
    plan_row = '0;
    plan_data = '0;
    plan_byte_enable = '0;
    for (int index = 0; index < BANKS; index++) begin
      int bank;
      bank = 32'(first_bank | 5'(index));
      for (int lane = 0; lane < Lanes; lane++) begin
        if (plan_served[lane] && covers(lane_word_index[lane], wide, bank)) begin
          plan_enable[index] = 1'b1;
          plan_row[index] = plan_row[index] | lane_row[lane];
          plan_data[index] = (plan_data[index] & ~lane_keep[lane])
              | (((wide && bank[0]) ? lane_high[lane] : lane_word[lane]) & lane_keep[lane]);
          plan_byte_enable[index] = plan_byte_enable[index] | lane_bytes[lane];
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(first_bank) % BANKS == 0)
  else $error("rvm_l1_shared_plan: first bank not aligned to the slice");
`endif

endmodule
