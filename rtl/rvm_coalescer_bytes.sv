module rvm_coalescer_bytes
  import rvm_pkg::*;
  import rvm_coalescer_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // byte of every 64-bit word that this slice holds
    input logic [2:0] byte_lane,

    // request bytes of every lane
    input logic [RVM_LANES-1:0][7:0] req_data,
    input logic [RVM_LANES-1:0][7:0] req_compare,

    // stage loads from the control unit
    input logic a_load,
    input logic b_load,
    input logic b_from_a,
    input logic b_from_bad,
    input logic c_load,
    input logic d_load,
    input logic spare_load,
    input logic spare_valid,

    // second stage fields
    input rvm_op_e                             c_op,
    input rvm_space_e                          c_space,
    input rvm_size_e                           c_size,
    input rvm_lane_mask_t                      c_lanes,
    input logic           [RVM_LANES-1:0][6:0] c_offset,
    input logic           [          1:0][4:0] c_amo_lane,
    input logic           [          1:0]      c_amo_valid,

    // second stage bytes, and those of byte lanes 0, byte_lane & 1 and byte_lane & 3, which a
    // narrow store repeats across the word
    output logic [RVM_LANES-1:0][          7:0]      c_data,
    input  logic [          2:0][RVM_LANES-1:0][7:0] c_narrow,

    // output register bytes, byte k being byte 8 * k + byte_lane of the line request
    output logic [RVM_COALESCER_DATA_BYTES-1:0][7:0] data,
    output logic [RVM_COALESCER_MASK_BYTES-1:0]      byte_mask
);

  localparam int unsigned Lanes = RVM_LANES;
  localparam int unsigned Words = RVM_LINE_BYTES / 8;
  localparam int unsigned DataBytes = RVM_COALESCER_DATA_BYTES;
  localparam int unsigned MaskBytes = RVM_COALESCER_MASK_BYTES;

  typedef logic [Lanes-1:0][7:0] lane_bytes_t;

  // skid register, first and second stage
  lane_bytes_t a_data;
  lane_bytes_t a_compare;
  lane_bytes_t b_data;
  lane_bytes_t b_compare;
  lane_bytes_t c_compare;

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_data <= req_data;
      a_compare <= req_compare;
    end
    if (b_load) begin
      if (b_from_a) begin
        b_data <= a_data;
        b_compare <= a_compare;
      end else if (b_from_bad) begin
        b_data <= '0;
        b_compare <= '0;
      end else begin
        b_data <= req_data;
        b_compare <= req_compare;
      end
    end
    if (c_load) begin
      c_data <= b_data;
      c_compare <= b_compare;
    end
  end

  // store bytes, the highest lane wins. The winner is found per word with a log-depth suffix or.
  lane_bytes_t                  repeated;
  logic        [Lanes-1:0]      in_word;
  logic        [      2:0]      size_bits;
  logic        [Words-1:0][7:0] store_data;
  logic        [Words-1:0]      store_mask;

  assign size_bits = 3'((4'd1 << c_size) - 4'd1);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (c_size)
        RVM_SIZE_1: repeated[lane] = c_narrow[0][lane];
        RVM_SIZE_2: repeated[lane] = c_narrow[1][lane];
        RVM_SIZE_4: repeated[lane] = c_narrow[2][lane];
        default: repeated[lane] = c_data[lane];
      endcase
      in_word[lane] = ((byte_lane ^ c_offset[lane][2:0]) & ~size_bits) == 3'd0;
    end
  end

  always_comb begin
    for (int word = 0; word < Words; word++) begin
      rvm_lane_mask_t writers;
      rvm_lane_mask_t above;
      for (int lane = 0; lane < Lanes; lane++) begin
        writers[lane] = c_lanes[lane] && in_word[lane] && c_offset[lane][6:3] == 4'(word);
      end
      above = writers >> 1;
      for (int step = 1; step < Lanes; step = step * 2) above = above | (above >> step);
      store_data[word] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (writers[lane] && !above[lane]) store_data[word] = store_data[word] | repeated[lane];
      end
      store_mask[word] = |writers;
    end
  end

  // global store bytes, atomic operands or shared store data
  logic [DataBytes-1:0][7:0] formed_data;
  logic [MaskBytes-1:0]      formed_mask;
  logic                      global_space;

  always_comb begin
    global_space = (c_space == RVM_SPACE_GLOBAL);
    formed_data  = '0;
    formed_mask  = '0;
    if (global_space && c_op == RVM_OP_STORE) begin
      formed_mask = store_mask;
      formed_data[Words-1:0] = store_data;
    end
    if (c_op == RVM_OP_ATOMIC) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (c_amo_valid[slot]) begin
          formed_data[2*slot]   = c_data[c_amo_lane[slot]];
          formed_data[2*slot+1] = c_compare[c_amo_lane[slot]];
        end
      end
    end else if (!global_space && c_op == RVM_OP_STORE) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (c_lanes[lane]) formed_data[lane] = c_data[lane];
      end
    end
  end

  // output register and its spare
  logic [DataBytes-1:0][7:0] spare_data;
  logic [MaskBytes-1:0]      spare_mask;

  always_ff @(posedge clk) begin
    if (d_load) begin
      data <= spare_valid ? spare_data : formed_data;
      byte_mask <= spare_valid ? spare_mask : formed_mask;
    end
    if (spare_load) begin
      spare_data <= formed_data;
      spare_mask <= formed_mask;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) spare_load |-> !d_load && !spare_valid)
  else $error("rvm_coalescer_bytes: spare loaded while the output register moves or it is full");
  assert property (@(posedge clk) disable iff (!rst_n) a_load |-> !b_load)
  else $error("rvm_coalescer_bytes: skid register loaded while the first stage takes the port");
`endif

endmodule
