module rvm_mem_port
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // slices 2k and 2k+1
    input  logic             [1:0] rd_req_valid,
    output logic             [1:0] rd_req_ready,
    input  rvm_mem_rd_req_t        rd_req       [2],
    output logic             [1:0] rd_rsp_valid,
    output rvm_mem_rd_rsp_t        rd_rsp       [2],
    input  logic             [1:0] wr_req_valid,
    output logic             [1:0] wr_req_ready,
    input  rvm_mem_wr_req_t        wr_req       [2],
    input  logic             [1:0] wr_data_valid,
    output logic             [1:0] wr_data_ready,
    input  rvm_mem_wr_data_t       wr_data      [2],
    output logic             [1:0] wr_rsp_valid,
    output rvm_mem_wr_rsp_t        wr_rsp       [2],

    // axi4 master
    output logic        axi_aw_valid,
    input  logic        axi_aw_ready,
    output rvm_axi_aw_t axi_aw,
    output logic        axi_w_valid,
    input  logic        axi_w_ready,
    output rvm_axi_w_t  axi_w,
    input  logic        axi_b_valid,
    output logic        axi_b_ready,
    input  rvm_axi_b_t  axi_b,
    output logic        axi_ar_valid,
    input  logic        axi_ar_ready,
    output rvm_axi_ar_t axi_ar,
    input  logic        axi_r_valid,
    output logic        axi_r_ready,
    input  rvm_axi_r_t  axi_r
);

  localparam int unsigned Slices = 2;
  localparam int unsigned ReadIds = CFG.rd_ids;
  localparam int unsigned ReadIdW = $clog2(ReadIds);
  localparam int unsigned SectorCountW = $clog2(CFG.rd_sectors + RVM_SECTORS + 1);
  localparam int unsigned WriteIds = Slices << RVM_L2_WB_W;
  localparam int unsigned WriteIdW = $clog2(WriteIds);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned WriteOrderDepth = 4;
  localparam int unsigned WriteOrderCountW = $clog2(WriteOrderDepth + 1);
  localparam int unsigned BeatW = 2;

  // read id table entry
  typedef struct packed {
    logic                     slice;
    logic [RVM_L2_MSHR_W-1:0] mshr;
    logic [1:0]               first;
    logic [BeatW-1:0]         len;
    logic [BeatW-1:0]         beat;
  } read_entry_t;

  // one granted aw whose w beats are still owed
  typedef struct packed {
    logic             slice;
    logic [BeatW-1:0] len;
  } write_order_t;

  // rst_n is released synchronously by the reset synchronizer, so it qualifies the handshakes
  // directly and the port is ready in the first cycle after reset
  logic running;

  assign running = rst_n;

  // read request queues
  logic            [          Slices-1:0] rd_queue_push_ready;
  logic            [          Slices-1:0] rd_queue_valid;
  logic            [          Slices-1:0] rd_queue_pop;
  rvm_mem_rd_req_t                        rd_queue_head       [Slices];
  logic            [          Slices-1:0] wr_queue_push_ready;
  logic            [          Slices-1:0] wr_queue_valid;
  logic            [          Slices-1:0] wr_queue_pop;
  rvm_mem_wr_req_t                        wr_queue_head       [Slices];
  /* verilator lint_off UNUSEDSIGNAL */  // fifo fill levels are not needed, the fifos check their own bounds
  logic            [     QueueCountW-1:0] rd_queue_count      [Slices];
  logic            [     QueueCountW-1:0] wr_queue_count      [Slices];
  logic            [     QueueCountW-1:0] ar_queue_count;
  logic            [     QueueCountW-1:0] aw_queue_count;
  logic            [     QueueCountW-1:0] w_queue_count;
  logic            [WriteOrderCountW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < Slices; s++) begin : g_slice_queue
    rvm_fifo #(
        .T    (rvm_mem_rd_req_t),
        .DEPTH(QueueDepth)
    ) u_rd_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rd_req_valid[s] && running),
        .push_ready(rd_queue_push_ready[s]),
        .push_data (rd_req[s]),
        .pop_valid (rd_queue_valid[s]),
        .pop_ready (rd_queue_pop[s]),
        .pop_data  (rd_queue_head[s]),
        .count     (rd_queue_count[s])
    );

    rvm_fifo #(
        .T    (rvm_mem_wr_req_t),
        .DEPTH(QueueDepth)
    ) u_wr_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wr_req_valid[s] && running),
        .push_ready(wr_queue_push_ready[s]),
        .push_data (wr_req[s]),
        .pop_valid (wr_queue_valid[s]),
        .pop_ready (wr_queue_pop[s]),
        .pop_data  (wr_queue_head[s]),
        .count     (wr_queue_count[s])
    );

    assign rd_req_ready[s] = running && rd_queue_push_ready[s];
    assign wr_req_ready[s] = running && wr_queue_push_ready[s];
  end

  // read arbitration and admission
  logic                           rd_priority;
  logic                           rd_pick;
  logic                           rd_pick_valid;
  logic        [SectorCountW-1:0] rd_pick_beats;
  logic        [SectorCountW-1:0] rd_outstanding;
  logic                           rd_room;
  logic        [     ReadIds-1:0] rd_id_busy;
  logic                           rd_id_available;
  logic        [     ReadIdW-1:0] rd_free_id;
  logic                           ar_queue_push_ready;
  logic                           rd_issue;
  rvm_axi_ar_t                    ar_next;

  // the preferred slice waits for room rather than letting the other slice pass, to avoid starving
  // its larger bursts when the sector budget is nearly used up
  assign rd_pick = rd_queue_valid[rd_priority] ? rd_priority : !rd_priority;
  assign rd_pick_valid = |rd_queue_valid;
  assign rd_pick_beats = SectorCountW'(rd_queue_head[rd_pick].beats) + SectorCountW'(1);
  assign rd_room = (rd_outstanding + rd_pick_beats) <= SectorCountW'(CFG.rd_sectors);

  always_comb begin
    rd_id_available = 1'b0;
    rd_free_id      = '0;
    for (int i = ReadIds - 1; i >= 0; i--) begin
      if (!rd_id_busy[i]) begin
        rd_id_available = 1'b1;
        rd_free_id      = ReadIdW'(i);
      end
    end
  end

  assign rd_issue = rd_pick_valid && rd_room && rd_id_available && ar_queue_push_ready;

  for (genvar s = 0; s < Slices; s++) begin : g_rd_pop
    assign rd_queue_pop[s] = rd_issue && (rd_pick == 1'(s));
  end

  always_comb begin
    ar_next       = '0;
    ar_next.id    = RVM_AXI_ID_W'(rd_free_id);
    ar_next.addr  = {rd_queue_head[rd_pick].line, rd_queue_head[rd_pick].first, 5'b0};
    ar_next.len   = 8'(rd_queue_head[rd_pick].beats);
    ar_next.size  = RVM_AXI_SIZE_32B;
    ar_next.burst = RVM_AXI_INCR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_priority <= 1'b0;
    else if (rd_issue) rd_priority <= !rd_pick;
  end

  rvm_fifo #(
      .T    (rvm_axi_ar_t),
      .DEPTH(QueueDepth)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_issue),
      .push_ready(ar_queue_push_ready),
      .push_data (ar_next),
      .pop_valid (axi_ar_valid),
      .pop_ready (axi_ar_ready),
      .pop_data  (axi_ar),
      .count     (ar_queue_count)
  );

  // read data capture
  logic                           r_hold_valid;
  rvm_axi_r_t                     r_hold;
  logic        [     ReadIdW-1:0] r_index;
  read_entry_t                    r_entry;
  logic                           r_known;
  logic                           r_accept;
  logic                           r_done;
  logic        [SectorCountW-1:0] rd_done_beats;
  read_entry_t                    read_table    [ReadIds];

  assign axi_r_ready = running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_hold_valid <= 1'b0;
    else r_hold_valid <= axi_r_valid && running;
  end

  always_ff @(posedge clk) begin
    if (axi_r_valid && running) r_hold <= axi_r;
  end

  assign r_index = r_hold.id[ReadIdW-1:0];
  assign r_entry = read_table[r_index];
  assign r_known = (r_hold.id[RVM_AXI_ID_W-1:ReadIdW] == '0) && rd_id_busy[r_index];
  assign r_accept = r_hold_valid && r_known;
  assign r_done = r_accept && r_hold.last;

  // id table and sector budget. the memory counts a read until its last beat, so its sectors are
  // returned together with its id
  assign rd_done_beats = r_done ? SectorCountW'(r_entry.len) + SectorCountW'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_id_busy     <= '0;
      rd_outstanding <= '0;
      for (int i = 0; i < ReadIds; i++) read_table[i] <= '0;
    end else begin
      if (rd_issue) begin
        rd_id_busy[rd_free_id]       <= 1'b1;
        read_table[rd_free_id].slice <= rd_pick;
        read_table[rd_free_id].mshr  <= rd_queue_head[rd_pick].mshr;
        read_table[rd_free_id].first <= rd_queue_head[rd_pick].first;
        read_table[rd_free_id].len   <= rd_queue_head[rd_pick].beats;
        read_table[rd_free_id].beat  <= '0;
      end
      if (r_accept) read_table[r_index].beat <= r_entry.beat + 1'b1;
      if (r_done) rd_id_busy[r_index] <= 1'b0;
      rd_outstanding <= rd_outstanding + (rd_issue ? rd_pick_beats : '0) - rd_done_beats;
    end
  end

  // read response to the owning slice
  logic            rd_rsp_slice;
  logic            rd_rsp_any;
  rvm_mem_rd_rsp_t rd_rsp_next;
  rvm_mem_rd_rsp_t rd_rsp_hold;

  always_comb begin
    rd_rsp_next        = '0;
    rd_rsp_next.mshr   = r_entry.mshr;
    rd_rsp_next.sector = r_entry.first + r_entry.beat;
    rd_rsp_next.data   = r_hold.data;
    rd_rsp_next.error  = r_hold.resp[1];
    rd_rsp_next.resp   = r_hold.resp;
    rd_rsp_next.poison = r_hold.user;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_any   <= 1'b0;
      rd_rsp_slice <= 1'b0;
    end else begin
      rd_rsp_any <= r_accept;
      if (r_accept) rd_rsp_slice <= r_entry.slice;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) rd_rsp_hold <= rd_rsp_next;
  end

  for (genvar s = 0; s < Slices; s++) begin : g_rd_rsp
    assign rd_rsp_valid[s] = rd_rsp_any && (rd_rsp_slice == 1'(s));
    assign rd_rsp[s]       = rd_rsp_hold;
  end

  // write arbitration
  logic         wr_priority;
  logic         wr_pick;
  logic         wr_pick_valid;
  logic         aw_queue_push_ready;
  logic         order_push_ready;
  logic         wr_issue;
  rvm_axi_aw_t  aw_next;
  write_order_t order_next;
  logic         order_valid;
  logic         order_pop;
  write_order_t order_head;

  assign wr_pick = wr_queue_valid[wr_priority] ? wr_priority : !wr_priority;
  assign wr_pick_valid = |wr_queue_valid;
  assign wr_issue = wr_pick_valid && aw_queue_push_ready && order_push_ready;

  for (genvar s = 0; s < Slices; s++) begin : g_wr_pop
    assign wr_queue_pop[s] = wr_issue && (wr_pick == 1'(s));
  end

  always_comb begin
    aw_next          = '0;
    aw_next.id       = RVM_AXI_ID_W'({wr_pick, wr_queue_head[wr_pick].entry});
    aw_next.addr     = {wr_queue_head[wr_pick].line, wr_queue_head[wr_pick].first, 5'b0};
    aw_next.len      = 8'(wr_queue_head[wr_pick].beats);
    aw_next.size     = RVM_AXI_SIZE_32B;
    aw_next.burst    = RVM_AXI_INCR;
    order_next.slice = wr_pick;
    order_next.len   = wr_queue_head[wr_pick].beats;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_priority <= 1'b0;
    else if (wr_issue) wr_priority <= !wr_pick;
  end

  rvm_fifo #(
      .T    (rvm_axi_aw_t),
      .DEPTH(QueueDepth)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_issue),
      .push_ready(aw_queue_push_ready),
      .push_data (aw_next),
      .pop_valid (axi_aw_valid),
      .pop_ready (axi_aw_ready),
      .pop_data  (axi_aw),
      .count     (aw_queue_count)
  );

  // w beats follow the aw grant order, one burst at a time
  rvm_fifo #(
      .T    (write_order_t),
      .DEPTH(WriteOrderDepth)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_issue),
      .push_ready(order_push_ready),
      .push_data (order_next),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  logic                   w_queue_push_ready;
  logic                   w_take;
  logic                   w_last;
  logic       [BeatW-1:0] w_count;
  rvm_axi_w_t             w_next;

  for (genvar s = 0; s < Slices; s++) begin : g_wr_data_ready
    assign wr_data_ready[s] = running && order_valid && (order_head.slice == 1'(s))
        && w_queue_push_ready;
  end

  assign w_take = running && order_valid && wr_data_valid[order_head.slice] && w_queue_push_ready;
  assign w_last = (w_count == order_head.len);
  assign order_pop = w_take && w_last;

  always_comb begin
    w_next      = '0;
    w_next.data = wr_data[order_head.slice].data;
    w_next.strb = wr_data[order_head.slice].strb;
    w_next.user = wr_data[order_head.slice].poison;
    w_next.last = w_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_count <= '0;
    else if (order_pop) w_count <= '0;
    else if (w_take) w_count <= w_count + 1'b1;
  end

  rvm_fifo #(
      .T    (rvm_axi_w_t),
      .DEPTH(QueueDepth)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_take),
      .push_ready(w_queue_push_ready),
      .push_data (w_next),
      .pop_valid (axi_w_valid),
      .pop_ready (axi_w_ready),
      .pop_data  (axi_w),
      .count     (w_queue_count)
  );

  // write responses
  logic       b_hold_valid;
  rvm_axi_b_t b_hold;
  logic       b_known;

  assign axi_b_ready = running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hold_valid <= 1'b0;
      b_hold       <= '0;
    end else begin
      b_hold_valid <= axi_b_valid && running;
      if (axi_b_valid && running) b_hold <= axi_b;
    end
  end

  assign b_known = (b_hold.id[RVM_AXI_ID_W-1:WriteIdW] == '0);

  for (genvar s = 0; s < Slices; s++) begin : g_wr_rsp
    assign wr_rsp_valid[s] = b_hold_valid && b_known && (b_hold.id[RVM_L2_WB_W] == 1'(s));
    assign wr_rsp[s].entry = b_hold.id[RVM_L2_WB_W-1:0];
    assign wr_rsp[s].error = (b_hold.resp != RVM_AXI_OKAY);
  end

`ifndef SYNTHESIS
  // reference counts for the trackers
  logic [SectorCountW+ReadIdW-1:0] rd_remaining;
  logic [WriteIds-1:0] aw_busy;

  always_comb begin
    rd_remaining = '0;
    for (int i = 0; i < ReadIds; i++) begin
      if (rd_id_busy[i]) begin
        rd_remaining = rd_remaining + (SectorCountW + ReadIdW)'(read_table[i].len) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_busy <= '0;
    else begin
      if (wr_issue) aw_busy[aw_next.id[WriteIdW-1:0]] <= 1'b1;
      if (b_hold_valid && b_known) aw_busy[b_hold.id[WriteIdW-1:0]] <= 1'b0;
    end
  end

  // axi handshakes hold until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(
      axi_ar
  ))
  else $error("rvm_mem_port: ar changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_aw_valid && !axi_aw_ready |=> axi_aw_valid && $stable(
      axi_aw
  ))
  else $error("rvm_mem_port: aw changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_w_valid && !axi_w_ready |=> axi_w_valid && $stable(
      axi_w
  ))
  else $error("rvm_mem_port: w changed before ready");

  // slice side handshakes
  for (genvar s = 0; s < Slices; s++) begin : g_slice_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[s] |-> 3'(rd_req[s].first) + 3'(rd_req[s].beats) <= 3'(RVM_SECTORS - 1))
    else $error("rvm_mem_port: read burst of slice %0d crosses its line", s);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[s] |-> 3'(wr_req[s].first) + 3'(wr_req[s].beats) <= 3'(RVM_SECTORS - 1))
    else $error("rvm_mem_port: write burst of slice %0d crosses its line", s);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid[s] && wr_data_ready[s] |-> wr_data[s].last == w_last)
    else $error("rvm_mem_port: slice %0d wr_data last disagrees with the burst length", s);
  end

  // read id free list and sector budget
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_outstanding <= SectorCountW'(CFG.rd_sectors))
  else $error("rvm_mem_port: outstanding sectors above the budget");
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_remaining == (SectorCountW + ReadIdW)'(rd_outstanding))
  else $error("rvm_mem_port: sector count disagrees with the id table");
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !rd_id_busy[rd_free_id])
  else $error("rvm_mem_port: busy read id allocated");
  assert property (@(posedge clk) disable iff (!rst_n) (rd_id_busy == '0) == (rd_outstanding == '0))
  else $error("rvm_mem_port: free list and sector count disagree");
  assert property (@(posedge clk) disable iff (!rst_n) r_hold_valid |-> r_known)
  else $error("rvm_mem_port: r beat for an id with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      r_accept |-> (r_hold.last == (r_entry.beat == r_entry.len)))
  else $error("rvm_mem_port: rlast does not match the burst length");

  // write ids and w beats
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue |-> !aw_busy[aw_next.id[WriteIdW-1:0]])
  else $error("rvm_mem_port: write id reused before its response");
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hold_valid |-> b_known && aw_busy[b_hold.id[WriteIdW-1:0]])
  else $error("rvm_mem_port: b for a write id with no write outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> w_count <= order_head.len)
  else $error("rvm_mem_port: more w beats than len+1");
`endif

endmodule
