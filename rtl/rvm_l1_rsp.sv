module rvm_l1_rsp
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG      = RVM_CFG_DEFAULT,
    parameter type      sm_rsp_t = rvm_sm_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // pending request table
    input  logic                           prt_alloc_valid,
    output logic                           prt_alloc_ready,
    output logic           [RVM_PRT_W-1:0] prt_alloc_index,
    input  rvm_prt_entry_t                 prt_alloc_entry,
    input  logic                           prt_line_valid,
    input  logic           [RVM_PRT_W-1:0] prt_line_index,
    input  logic                           prt_line_last,

    // beats
    input  logic         err_beat_valid,
    output logic         err_beat_ready,
    input  rvm_l1_beat_t err_beat,
    input  logic         beat_valid,
    output logic         beat_ready,
    input  rvm_l1_beat_t beat,

    // fence completions
    input  logic [CFG.num_warps-1:0] fence_done,
    input  logic [CFG.num_warps-1:0] fence_error,
    output logic [CFG.num_warps-1:0] fence_taken,

    // returned loads and atomics
    output logic      read_done_valid,
    output rvm_warp_t read_done_warp,

    // sm response port
    output logic    rsp_valid,
    input  logic    rsp_ready,
    output sm_rsp_t rsp,

    output logic idle
);

  localparam int unsigned Entries = CFG.l1_prt_entries;
  localparam int unsigned EntryW = $bits(rvm_prt_entry_t);
  // Every product configuration has all RVM_LANES lanes. A layout block at reduced size builds the
  // lane crossbar for fewer, and the responses of the others carry no data.
  localparam int unsigned Lanes = CFG.num_lanes;
  localparam int unsigned CountW = 6;
  localparam int unsigned Depth = 4;
  localparam int unsigned DepthW = $clog2(Depth + 1);

  // table state, payload in ram
  logic [Entries-1:0]             in_use;
  logic [Entries-1:0]             last_seen;
  logic [Entries-1:0][CountW-1:0] count;
  logic                           alloc;

  // lowest free entry through a log-depth prefix or
  always_comb begin
    logic [Entries-1:0] free;
    logic [Entries-1:0] below;
    logic [Entries-1:0] first;
    free  = ~in_use;
    below = free << 1;
    for (int step = 1; step < Entries; step = step * 2) below = below | (below << step);
    first = free & ~below;
    for (int bit_index = 0; bit_index < RVM_PRT_W; bit_index++) begin
      logic [Entries-1:0] column;
      for (int entry = 0; entry < Entries; entry++) begin
        column[entry] = first[entry] && (((entry >> bit_index) & 1) != 0);
      end
      prt_alloc_index[bit_index] = |column;
    end
  end

  assign prt_alloc_ready = !(&in_use);
  assign alloc = prt_alloc_valid && prt_alloc_ready;

  // beat selection
  logic         [DepthW-1:0] queued;
  logic         [DepthW-1:0] occupancy;
  logic                      s1_valid;
  logic                      room;
  logic                      prefer_error;
  logic                      take_error;
  logic                      take_beat;
  logic                      take;
  rvm_l1_beat_t              chosen;

  assign occupancy = queued + DepthW'(s1_valid);
  assign room = (occupancy < DepthW'(Depth));
  assign take_error = room && err_beat_valid && (prefer_error || !beat_valid);
  assign take_beat = room && beat_valid && (!prefer_error || !err_beat_valid);
  assign take = take_error || take_beat;
  assign chosen = take_error ? err_beat : beat;

  assign err_beat_ready = take_error;
  assign beat_ready = take_beat;

  // count update and release
  logic [CountW-1:0] remaining;
  logic              same_line;
  logic              final_beat;

  assign same_line  = prt_line_valid && (prt_line_index == chosen.prt);
  assign remaining  = count[chosen.prt] + CountW'(same_line) - CountW'(1);
  assign final_beat = (remaining == '0) && (last_seen[chosen.prt] || (same_line && prt_line_last));

  logic [Entries-1:0] line_hit;
  logic [Entries-1:0] beat_hit;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      line_hit[entry] = prt_line_valid && (prt_line_index == RVM_PRT_W'(entry));
      beat_hit[entry] = take && (chosen.prt == RVM_PRT_W'(entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      last_seen <= '0;
      count <= '0;
      prefer_error <= 1'b0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        count[entry] <= count[entry] + CountW'(line_hit[entry]) - CountW'(beat_hit[entry]);
        if (line_hit[entry] && prt_line_last) last_seen[entry] <= 1'b1;
        if (beat_hit[entry] && final_beat) begin
          in_use[entry] <= 1'b0;
          last_seen[entry] <= 1'b0;
        end
        // An entry is released with a zero count and last_seen clear, so the allocation sets
        // only in_use. The late allocation then stays off the count and last_seen flops.
        if (alloc && prt_alloc_index == RVM_PRT_W'(entry)) in_use[entry] <= 1'b1;
      end
      if (err_beat_valid && beat_valid && room) prefer_error <= !prefer_error;
    end
  end

  rvm_prt_entry_t entry_data;

  rvm_sram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(EntryW)
  ) u_entry_ram (
      .clk         (clk),
      .read_enable (take),
      .read_addr   (chosen.prt),
      .read_data   (entry_data),
      .write_enable(alloc),
      .write_addr  (prt_alloc_index),
      .write_data  (prt_alloc_entry)
  );

  // beat register, the entry arrives from the ram in this cycle
  logic         s1_last;
  rvm_l1_beat_t s1_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_last <= final_beat;
      s1_beat <= chosen;
    end
  end

  // lane crossbar
  typedef struct packed {
    logic      read;
    rvm_warp_t warp;
    sm_rsp_t   rsp;
  } queued_t;

  queued_t assembled;

  always_comb begin
    logic [63:0] size_mask;
    logic [63:0] word;
    logic        data_error;
    unique case (entry_data.size)
      RVM_SIZE_1: size_mask = 64'h0000_0000_0000_00ff;
      RVM_SIZE_2: size_mask = 64'h0000_0000_0000_ffff;
      RVM_SIZE_4: size_mask = 64'h0000_0000_ffff_ffff;
      default: size_mask = '1;
    endcase

    assembled = '0;
    assembled.read = (s1_beat.kind == RVM_BEAT_LINE) || (s1_beat.kind == RVM_BEAT_LANES) ||
        (s1_beat.kind == RVM_BEAT_SHARED && entry_data.op == RVM_OP_LOAD) ||
        (s1_beat.kind == RVM_BEAT_ERROR &&
         (entry_data.op == RVM_OP_LOAD || entry_data.op == RVM_OP_ATOMIC));
    assembled.warp = entry_data.warp;
    assembled.rsp.beat_valid = 1'b1;
    assembled.rsp.warp = entry_data.warp;
    assembled.rsp.tag = entry_data.tag;
    assembled.rsp.last = s1_last;
    assembled.rsp.lane_mask = s1_beat.lanes;
    if (s1_beat.kind == RVM_BEAT_ERROR && s1_beat.lane_err[0] == RVM_ERR_MALFORMED) begin
      assembled.rsp.status = RVM_ERR_MALFORMED;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      data_error = 1'b0;
      word = '0;
      if (s1_beat.lanes[lane]) begin
        data_error = (s1_beat.kind == RVM_BEAT_LINE) &&
            s1_beat.sector_err[entry_data.offset[lane][6:5]];
        assembled.rsp.lane_err[lane] = data_error ? RVM_ERR_DATA : s1_beat.lane_err[lane];
        unique case (s1_beat.kind)
          RVM_BEAT_LINE: begin
            word = s1_beat.data[64*entry_data.offset[lane][6:3]+:64];
            word = word >> (8 * entry_data.offset[lane][2:0]);
          end
          RVM_BEAT_SHARED: begin
            if (entry_data.op == RVM_OP_LOAD) word = s1_beat.data[64*lane+:64];
          end
          default: word = '0;
        endcase
        if (assembled.rsp.lane_err[lane] == RVM_ERR_NONE) begin
          assembled.rsp.lane_data[lane] = word & size_mask;
        end
      end
    end
    if (s1_beat.kind == RVM_BEAT_LANES) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (s1_beat.amo_valid[slot] && s1_beat.lanes[s1_beat.amo_lane[slot]] &&
            s1_beat.lane_err[s1_beat.amo_lane[slot]] == RVM_ERR_NONE) begin
          assembled.rsp.lane_data[s1_beat.amo_lane[slot]] = s1_beat.data[64*slot+:64] & size_mask;
        end
      end
    end
  end

  // response queue
  logic    [DepthW-1:0] fill;
  logic                 queue_ready;
  logic                 queue_valid;
  logic                 queue_pop;
  queued_t              head;

  rvm_l1_queue #(
      .T    (queued_t),
      .DEPTH(Depth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_valid),
      .push_ready(queue_ready),
      .push_data (assembled),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (head),
      .count     (fill)
  );

  assign queued = fill;

  // sm port: fence completions ride on the head beat or go alone. While a transfer is stalled
  // its beat and completion mask are frozen, and completions that arrive meanwhile wait for the
  // next transfer.
  logic                     locked;
  logic                     locked_beat;
  logic [CFG.num_warps-1:0] locked_done;
  logic                     show_beat;
  logic [CFG.num_warps-1:0] offer;

  assign show_beat = locked ? locked_beat : queue_valid;
  assign offer = locked ? locked_done : fence_done;
  assign rsp_valid = show_beat || (offer != '0);
  assign queue_pop = show_beat && rsp_ready;
  assign fence_taken = rsp_ready ? offer : '0;

  always_comb begin
    rsp = show_beat ? head.rsp : '0;
    rsp.beat_valid = show_beat;
    rsp.fence_done = RVM_WARPS'(offer);
    rsp.fence_error = RVM_WARPS'(offer & fence_error);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      locked_beat <= 1'b0;
      locked_done <= '0;
    end else begin
      locked <= rsp_valid && !rsp_ready;
      locked_beat <= show_beat;
      locked_done <= offer;
    end
  end

  // returned loads and atomics
  assign read_done_valid = queue_valid && queue_pop && head.read;
  assign read_done_warp = head.warp;

  assign idle = (in_use == '0) && !s1_valid && (fill == '0);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("rvm_l1_rsp: response changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> queue_ready)
  else $error("rvm_l1_rsp: response queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !in_use[prt_alloc_index])
  else $error("rvm_l1_rsp: entry allocated twice");
  for (genvar entry = 0; entry < Entries; entry++) begin : g_free_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_use[entry] |-> count[entry] == '0 && !last_seen[entry])
    else $error("rvm_l1_rsp: free entry with a count or its last line request seen");
  end
  assert property (@(posedge clk) disable iff (!rst_n) take |-> in_use[chosen.prt])
  else $error("rvm_l1_rsp: beat for a free entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> count[chosen.prt] + CountW'(same_line) != '0)
  else $error("rvm_l1_rsp: more beats than line requests");
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_last |-> in_use[s1_beat.prt])
  else $error("rvm_l1_rsp: entry released before its final beat");
  assert property (@(posedge clk) disable iff (!rst_n) prt_line_valid |-> in_use[prt_line_index])
  else $error("rvm_l1_rsp: line request for a free entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_line_valid |-> !last_seen[prt_line_index])
  else $error("rvm_l1_rsp: line request after the last one");
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_line_valid |-> count[prt_line_index] != '1)
  else $error("rvm_l1_rsp: line count overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      err_beat_valid && !err_beat_ready |=> err_beat_valid)
  else $error("rvm_l1_rsp: error beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) (offer & ~fence_done) == '0)
  else $error("rvm_l1_rsp: completion offered for a fence that is not done");
`endif

endmodule
