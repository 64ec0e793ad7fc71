module rvm_l1_shared_lanes
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned LANES = 8,
    localparam int unsigned Banks = CFG.l1_banks
) (
    input logic clk,
    input logic rst_n,

    // held request
    input logic                        accepted,
    input logic      [LANES-1:0][63:0] accept_data,
    input logic                        held_store,
    input rvm_size_e                   size,
    input logic                        wide,
    input logic      [LANES-1:0][ 6:0] lane_offset,

    // store word and byte enables of each lane for the bank plan
    output logic [LANES-1:0][31:0] lane_word,
    output logic [LANES-1:0][31:0] lane_high,
    output logic [LANES-1:0][ 3:0] lane_bytes,

    // lane crossbar of the pass in R
    input  logic                       gather_valid,
    input  logic     [LANES-1:0]       gather_served,
    input  logic     [Banks-1:0][31:0] gather_data,
    input  logic     [Banks-1:0][ 1:0] gather_error,
    output logic     [LANES-1:0][63:0] result_data,
    output rvm_err_e [LANES-1:0]       result_err,
    // served lanes of a read whose bank word has a parity error
    output logic     [LANES-1:0]       gather_bad
);

  logic     [LANES-1:0][63:0] store_data;
  logic     [LANES-1:0][63:0] lane_value;
  rvm_err_e [LANES-1:0]       lane_err;
  logic     [LANES-1:0][63:0] buffer_data;
  rvm_err_e [LANES-1:0]       buffer_err;

  function automatic logic [4:0] bank_of(input logic [6:2] word, input logic lane_wide);
    return lane_wide ? {word[6:3], 1'b0} : word;
  endfunction

  // store data of the held request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_data <= '0;
    end else if (accepted) begin
      store_data <= accept_data;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_high[lane] = store_data[lane][63:32];
      case (size)
        RVM_SIZE_8, RVM_SIZE_4: begin
          lane_word[lane]  = store_data[lane][31:0];
          lane_bytes[lane] = 4'hf;
        end
        RVM_SIZE_2: begin
          lane_word[lane]  = {2{store_data[lane][15:0]}};
          lane_bytes[lane] = lane_offset[lane][1] ? 4'hc : 4'h3;
        end
        default: begin
          lane_word[lane]  = {4{store_data[lane][7:0]}};
          lane_bytes[lane] = 4'h1 << lane_offset[lane][1:0];
        end
      endcase
    end
  end

  // lane crossbar
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [4:0] bank;
      logic [31:0] low;
      logic [31:0] high;
      logic bad;
      bank = bank_of(lane_offset[lane][6:2], wide);
      low  = gather_data[bank];
      high = gather_data[bank|5'd1];
      bad  = |gather_error[bank] || (wide && |gather_error[bank|5'd1]);
      case (size)
        RVM_SIZE_8: lane_value[lane] = {high, low};
        RVM_SIZE_4: lane_value[lane] = {32'd0, low};
        RVM_SIZE_2: lane_value[lane] = {48'd0, lane_offset[lane][1] ? low[31:16] : low[15:0]};
        default: lane_value[lane] = {56'd0, low[8*lane_offset[lane][1:0]+:8]};
      endcase
      lane_err[lane] = bad ? RVM_ERR_DATA : RVM_ERR_NONE;
    end
  end

  always_comb begin
    result_data = buffer_data;
    result_err  = buffer_err;
    gather_bad  = '0;
    if (gather_valid && !held_store) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (gather_served[lane]) begin
          result_data[lane] = lane_value[lane];
          result_err[lane]  = lane_err[lane];
          gather_bad[lane]  = (lane_err[lane] != RVM_ERR_NONE);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_data <= '0;
      buffer_err  <= '{default: RVM_ERR_NONE};
    end else if (accepted) begin
      buffer_err <= '{default: RVM_ERR_NONE};
    end else if (gather_valid) begin
      buffer_data <= result_data;
      buffer_err  <= result_err;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> !gather_valid)
  else $error("rvm_l1_shared_lanes: request accepted beside a gather of the last one");
`endif

endmodule
