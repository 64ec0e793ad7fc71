module rvm_mem_port_formal
  import rvm_pkg::*;
#(
    parameter int unsigned RD_IDS     = 4,
    parameter int unsigned RD_SECTORS = 6,
    parameter int unsigned WB_ENTRIES = 2,
    parameter int unsigned CHECK      = 0
) (
    input logic clk,
    input logic rst_n,

    // slice stimulus
    input logic [1:0]               rd_send,
    input logic [1:0][1:0]          rd_first,
    input logic [1:0][1:0]          rd_beats,
    input logic [1:0][2:0]          rd_tag,
    input logic [1:0]               wr_send,
    input logic [1:0][1:0]          wr_first,
    input logic [1:0][1:0]          wr_beats,
    input logic [1:0][RVM_L2_WB_W-1:0] wr_entry,
    input logic [1:0]               wd_send,
    input logic                     pick,
    input logic                     watched_slice,

    // memory stimulus
    input logic                     ar_accept,
    input logic                     aw_accept,
    input logic                     w_accept,
    input logic                     r_send,
    input logic [$clog2(RD_IDS)-1:0] r_id,
    input logic [1:0]               r_resp,
    input logic                     b_send,
    input logic [$clog2(2*WB_ENTRIES)-1:0] b_slot,
    input logic [1:0]               b_resp
);

  localparam int unsigned IdW = $clog2(RD_IDS);
  localparam int unsigned SectorW = $clog2(RD_SECTORS + 2 * RVM_SECTORS + 1);
  localparam int unsigned EntryW = (WB_ENTRIES > 1) ? $clog2(WB_ENTRIES) : 1;
  localparam int unsigned SlotW = EntryW + 1;
  localparam int unsigned Slots = 2 * WB_ENTRIES;
  localparam int unsigned RefDepth = 2 * WB_ENTRIES;

  function automatic rvm_cfg_t formal_cfg();
    rvm_cfg_t cfg;
    cfg            = RVM_CFG_SMALL;
    cfg.rd_ids     = RD_IDS;
    cfg.rd_sectors = RD_SECTORS;
    return cfg;
  endfunction

  localparam rvm_cfg_t Cfg = formal_cfg();

  logic             [1:0] rd_req_valid;
  logic             [1:0] rd_req_ready;
  rvm_mem_rd_req_t        rd_req        [2];
  logic             [1:0] rd_rsp_valid;
  rvm_mem_rd_rsp_t        rd_rsp        [2];
  logic             [1:0] wr_req_valid;
  logic             [1:0] wr_req_ready;
  rvm_mem_wr_req_t        wr_req        [2];
  logic             [1:0] wr_data_valid;
  logic             [1:0] wr_data_ready;
  rvm_mem_wr_data_t       wr_data       [2];
  logic             [1:0] wr_rsp_valid;
  rvm_mem_wr_rsp_t        wr_rsp        [2];
  logic                   axi_aw_valid;
  logic                   axi_aw_ready;
  rvm_axi_aw_t            axi_aw;
  logic                   axi_w_valid;
  logic                   axi_w_ready;
  rvm_axi_w_t             axi_w;
  logic                   axi_b_valid;
  logic                   axi_b_ready;
  rvm_axi_b_t             axi_b;
  logic                   axi_ar_valid;
  logic                   axi_ar_ready;
  rvm_axi_ar_t            axi_ar;
  logic                   axi_r_valid;
  logic                   axi_r_ready;
  rvm_axi_r_t             axi_r;

  rvm_mem_port #(
      .CFG(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rd_rsp),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp       (wr_rsp),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw_ready (axi_aw_ready),
      .axi_aw       (axi_aw),
      .axi_w_valid  (axi_w_valid),
      .axi_w_ready  (axi_w_ready),
      .axi_w        (axi_w),
      .axi_b_valid  (axi_b_valid),
      .axi_b_ready  (axi_b_ready),
      .axi_b        (axi_b),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar_ready (axi_ar_ready),
      .axi_ar       (axi_ar),
      .axi_r_valid  (axi_r_valid),
      .axi_r_ready  (axi_r_ready),
      .axi_r        (axi_r)
  );

`ifdef FORMAL
  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end
`endif

  // watched slice taken in reset
  logic slice;

  always_ff @(posedge clk) begin
    if (!rst_n) slice <= watched_slice;
  end

  // read requests, held until accepted
  logic [1:0]       rd_take;
  logic             tag_now;
  logic             tracked;
  logic             tracked_done;
  logic [1:0]       tracked_first;
  logic [1:0]       tracked_beats;

  logic [1:0][1:0] rd_len;

  assign tag_now = pick && !tracked && !tracked_done && rd_send[slice] &&
      (!rd_req_valid[slice] || rd_take[slice]);

  for (genvar s = 0; s < 2; s++) begin : g_rd_slice
    assign rd_len[s]  = (3'(rd_first[s]) + 3'(rd_beats[s]) > 3'd3) ? 2'd3 - rd_first[s] : rd_beats[s];
    assign rd_take[s] = rd_req_valid[s] && rd_req_ready[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req_valid[s] <= 1'b0;
        rd_req[s]       <= '0;
      end else if (!rd_req_valid[s] || rd_take[s]) begin
        rd_req_valid[s]   <= rd_send[s];
        rd_req[s]         <= '0;
        rd_req[s].mshr    <= {1'(s), tag_now && slice == 1'(s), rd_tag[s]};
        rd_req[s].line[0] <= tag_now && slice == 1'(s);
        rd_req[s].first   <= rd_first[s];
        rd_req[s].beats   <= rd_len[s];
      end
    end
  end

  // write requests, one outstanding burst per write-back entry and WB_ENTRIES entries per slice
  logic [1:0][(1 << RVM_L2_WB_W)-1:0] entry_busy;
  logic [1:0]                         wr_take;

  for (genvar s = 0; s < 2; s++) begin : g_wr_slice
    logic [1:0]             beats;
    logic [RVM_L2_WB_W-1:0] entry;

    assign entry = RVM_L2_WB_W'(wr_entry[s] % WB_ENTRIES);

    assign beats      = (3'(wr_first[s]) + 3'(wr_beats[s]) > 3'd3) ? 2'd3 - wr_first[s] : wr_beats[s];
    assign wr_take[s] = wr_req_valid[s] && wr_req_ready[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_req_valid[s] <= 1'b0;
        wr_req[s]       <= '0;
        entry_busy[s]   <= '0;
      end else begin
        if (!wr_req_valid[s] || wr_take[s]) begin
          wr_req_valid[s]  <= wr_send[s] && !entry_busy[s][entry];
          wr_req[s]        <= '0;
          wr_req[s].entry  <= entry;
          wr_req[s].first  <= wr_first[s];
          wr_req[s].beats  <= beats;
          if (wr_send[s] && !entry_busy[s][entry]) entry_busy[s][entry] <= 1'b1;
        end
        if (wr_rsp_valid[s]) entry_busy[s][wr_rsp[s].entry] <= 1'b0;
      end
    end
  end

  // write data, beats of each slice carry the slice and a running count
  for (genvar s = 0; s < 2; s++) begin : g_wd_slice
    logic [WB_ENTRIES-1:0][1:0]      burst_len;
    logic [$clog2(WB_ENTRIES)-1:0]   head;
    logic [$clog2(WB_ENTRIES)-1:0]   tail;
    logic [$clog2(WB_ENTRIES+1)-1:0] bursts;
    logic [1:0]                    beat;
    logic [1:0]                    stamp;
    logic                          data_take;

    assign wr_data_valid[s]       = wd_send[s] && bursts != '0;
    assign data_take              = wr_data_valid[s] && wr_data_ready[s];
    assign wr_data[s].data        = RVM_SECTOR_BITS'({stamp, 1'(s)});
    assign wr_data[s].strb        = '1;
    assign wr_data[s].poison      = 1'b0;
    assign wr_data[s].last        = beat == burst_len[head];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_len <= '0;
        head      <= '0;
        tail      <= '0;
        bursts    <= '0;
        beat      <= '0;
        stamp  <= '0;
      end else begin
        if (wr_take[s]) begin
          burst_len[tail] <= wr_req[s].beats;
          tail            <= tail + 1'b1;
        end
        if (data_take) begin
          stamp <= stamp + 1'b1;
          beat     <= wr_data[s].last ? '0 : beat + 1'b1;
          if (wr_data[s].last) head <= head + 1'b1;
        end
        bursts <= bursts + ($clog2(WB_ENTRIES+1))'(wr_take[s])
            - ($clog2(WB_ENTRIES+1))'(data_take && wr_data[s].last);
      end
    end
  end

  // memory, reads
  logic [RD_IDS-1:0]       read_busy;
  logic [RD_IDS-1:0][1:0]  read_left;
  logic [RD_IDS-1:0][1:0]  read_len;
  logic                    ar_take;
  logic                    r_take;
  logic [SectorW-1:0]      sectors;
  logic                    ar_id_ok;
  logic                    tracked_ar;
  logic [IdW-1:0]          tracked_id;
  logic                    tracked_r_done;
  logic [1:0]              since_r_done;

  assign axi_ar_ready = ar_accept;
  assign ar_take      = axi_ar_valid && axi_ar_ready;
  assign ar_id_ok     = axi_ar.id < RVM_AXI_ID_W'(RD_IDS) && !read_busy[axi_ar.id[IdW-1:0]];
  assign axi_r_valid  = r_send && read_busy[r_id] && axi_r_ready;
  assign r_take       = axi_r_valid;

  // a read is outstanding from its AR transfer until its RLAST beat
  always_comb begin
    sectors = '0;
    for (int i = 0; i < RD_IDS; i++) begin
      if (read_busy[i]) sectors = sectors + SectorW'(read_len[i]) + 1'b1;
    end
  end

  always_comb begin
    axi_r      = '0;
    axi_r.id   = RVM_AXI_ID_W'(r_id);
    axi_r.resp = r_resp;
    axi_r.last = read_left[r_id] == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy      <= '0;
      read_left      <= '0;
      read_len       <= '0;
      tracked_ar     <= 1'b0;
      tracked_id     <= '0;
      tracked_r_done <= 1'b0;
      since_r_done   <= '0;
    end else begin
      if (r_take) begin
        read_left[r_id] <= read_left[r_id] - 1'b1;
        if (axi_r.last) read_busy[r_id] <= 1'b0;
        if (axi_r.last && tracked_ar && tracked_id == r_id) tracked_r_done <= 1'b1;
      end
      if (ar_take) begin
        read_busy[axi_ar.id[IdW-1:0]] <= 1'b1;
        read_left[axi_ar.id[IdW-1:0]] <= axi_ar.len[1:0];
        read_len[axi_ar.id[IdW-1:0]]  <= axi_ar.len[1:0];
        if (axi_ar.addr[RVM_LINE_OFFSET_W]) begin
          tracked_ar <= 1'b1;
          tracked_id <= axi_ar.id[IdW-1:0];
        end
      end
      if (tracked_r_done && since_r_done != '1) since_r_done <= since_r_done + 1'b1;
    end
  end

  // read responses of the tagged request
  logic [1:0] seen;
  logic [1:0] route_ok;
  logic       tag_ok;
  logic       tagged_rsp;

  assign tagged_rsp = rd_rsp_valid[slice] && rd_rsp[slice].mshr[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked       <= 1'b0;
      tracked_done  <= 1'b0;
      tracked_first <= '0;
      tracked_beats <= '0;
      seen          <= '0;
    end else begin
      if (tag_now) begin
        tracked       <= 1'b1;
        tracked_first <= rd_first[slice];
        tracked_beats <= rd_len[slice];
        seen          <= '0;
      end else if (tagged_rsp && tracked) begin
        seen <= seen + 1'b1;
        if (seen == tracked_beats) begin
          tracked      <= 1'b0;
          tracked_done <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      route_ok[s] = !rd_rsp_valid[s] || rd_rsp[s].mshr[4] == 1'(s);
      if (rd_rsp_valid[s] && rd_rsp[s].mshr[3] && slice != 1'(s)) route_ok[s] = 1'b0;
    end
    tag_ok = !tagged_rsp ||
        (tracked && seen <= tracked_beats && rd_rsp[slice].sector == tracked_first + seen);
  end

  // memory, writes
  logic [Slots-1:0]                    write_busy;
  logic [Slots-1:0]                    write_complete;
  logic [RefDepth-1:0][SlotW-1:0]      ref_id;
  logic [SlotW-1:0]                    aw_slot;
  logic [RefDepth-1:0][1:0]            ref_len;
  logic [$clog2(RefDepth)-1:0]         ref_head;
  logic [$clog2(RefDepth)-1:0]         ref_tail;
  logic [$clog2(RefDepth+1)-1:0]       ref_count;
  logic [1:0]                          w_beat;
  logic [1:0][1:0]                     w_stamp;
  logic                                aw_take;
  logic                                w_take;
  logic                                aw_id_ok;
  logic                                w_ok;
  logic                                w_stamp_ok;
  logic                                b_ok;

  assign axi_aw_ready = aw_accept && ref_count != ($clog2(RefDepth+1))'(RefDepth);
  assign aw_take      = axi_aw_valid && axi_aw_ready;
  assign axi_w_ready  = w_accept && ref_count != '0;
  assign w_take       = axi_w_valid && axi_w_ready;
  assign axi_b_valid  = b_send && write_complete[b_slot] && axi_b_ready;

  // AWID is {slice, entry}, with entries below WB_ENTRIES, so the tables keep one slot per pair
  assign aw_slot  = {axi_aw.id[RVM_L2_WB_W], axi_aw.id[EntryW-1:0]};
  assign aw_id_ok = axi_aw.id == RVM_AXI_ID_W'({aw_slot[EntryW], RVM_L2_WB_W'(aw_slot[EntryW-1:0])})
      && !write_busy[aw_slot];

  always_comb begin
    axi_b      = '0;
    axi_b.id   = RVM_AXI_ID_W'({b_slot[EntryW], RVM_L2_WB_W'(b_slot[EntryW-1:0])});
    axi_b.resp = b_resp;
  end

  // a w beat belongs to the oldest burst still owed and follows its slice's count
  assign w_ok = !w_take ||
      (axi_w.data[0] == ref_id[ref_head][EntryW] && axi_w.last == (w_beat == ref_len[ref_head]));
  assign w_stamp_ok = !w_take || axi_w.data[2:1] == w_stamp[axi_w.data[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy     <= '0;
      write_complete <= '0;
      ref_id         <= '0;
      ref_len        <= '0;
      ref_head       <= '0;
      ref_tail       <= '0;
      ref_count      <= '0;
      w_beat         <= '0;
      w_stamp     <= '0;
    end else begin
      if (aw_take) begin
        write_busy[aw_slot] <= 1'b1;
        ref_id[ref_tail]    <= aw_slot;
        ref_len[ref_tail]          <= axi_aw.len[1:0];
        ref_tail                   <= ref_tail + 1'b1;
      end
      if (w_take) begin
        w_stamp[axi_w.data[0]] <= w_stamp[axi_w.data[0]] + 1'b1;
        if (w_beat == ref_len[ref_head]) begin
          w_beat                           <= '0;
          ref_head                         <= ref_head + 1'b1;
          write_complete[ref_id[ref_head]] <= 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      if (axi_b_valid) begin
        write_busy[b_slot]     <= 1'b0;
        write_complete[b_slot] <= 1'b0;
      end
      ref_count <= ref_count + ($clog2(RefDepth+1))'(aw_take)
          - ($clog2(RefDepth+1))'(w_take && w_beat == ref_len[ref_head]);
    end
  end

  // a write response goes to the slice and entry that own the id
  always_comb begin
    b_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (wr_rsp_valid[s] && !entry_busy[s][wr_rsp[s].entry]) b_ok = 1'b0;
    end
  end

`ifdef FORMAL
  // CHECK picks one group per proof run, 0 keeps all of them
  if (CHECK == 0 || CHECK == 1) begin : g_read_id
    assert property (@(posedge clk) !rst_n || !ar_take || ar_id_ok);
    assert property (@(posedge clk) !rst_n || !ar_take || axi_ar.len < 8'd4);
  end

  // sectors of reads between AR and RLAST within the budget
  if (CHECK == 0 || CHECK == 7) begin : g_read_budget
    assert property (@(posedge clk) !rst_n || sectors <= SectorW'(RD_SECTORS));
  end

  // responses reach the slice that asked, every beat once and in order
  if (CHECK == 0 || CHECK == 2) begin : g_read_route
    assert property (@(posedge clk) !rst_n || &route_ok);
    assert property (@(posedge clk) !rst_n || tag_ok);
    assert property (@(posedge clk) !rst_n || !tracked || since_r_done < 2'd2);
  end

  // w beats of one burst together, in aw order
  if (CHECK == 0 || CHECK == 3) begin : g_write_burst
    assert property (@(posedge clk) !rst_n || w_ok);
  end

  if (CHECK == 0 || CHECK == 5) begin : g_write_data
    assert property (@(posedge clk) !rst_n || w_stamp_ok);
  end

  if (CHECK == 0 || CHECK == 4) begin : g_write_id
    assert property (@(posedge clk) !rst_n || !aw_take || aw_id_ok);
  end

  if (CHECK == 0 || CHECK == 6) begin : g_write_response
    assert property (@(posedge clk) !rst_n || b_ok);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> ar_id_ok && axi_ar.len < 8'd4);
  assert property (@(posedge clk) disable iff (!rst_n) sectors <= SectorW'(RD_SECTORS));
  assert property (@(posedge clk) disable iff (!rst_n) |rd_rsp_valid |-> &route_ok);
  assert property (@(posedge clk) disable iff (!rst_n) tagged_rsp |-> tag_ok);
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked && tracked_r_done && since_r_done == '0 |-> ##[1:2] !tracked);
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> aw_id_ok);
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> w_ok);
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> w_stamp_ok);
  assert property (@(posedge clk) disable iff (!rst_n) |wr_rsp_valid |-> b_ok);
`endif

endmodule
