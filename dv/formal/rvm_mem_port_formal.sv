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
  `include "rvm_formal_reset.svh"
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


  // Read-path state of the port next to the memory model and the tag, stated as invariants so
  // that induction closes in a few steps. They name the unit's own registers, so they must follow
  // the RTL.
  localparam int unsigned PortQueue = 2;

  typedef struct packed {
    logic                     slice;
    logic [RVM_L2_MSHR_W-1:0] mshr;
    logic [1:0]               first;
    logic [1:0]               len;
    logic [1:0]               beat;
  } read_row_t;

  read_row_t                   table_row   [RD_IDS];
  logic [RD_IDS-1:0]           id_busy;
  logic [RD_IDS-1:0]           in_ar;
  logic [RD_IDS-1:0]           hold_here;
  logic [RD_IDS-1:0]           hold_last;
  logic                        hold_valid;
  rvm_axi_r_t                  hold;
  logic                        rsp_pending;
  logic                        rsp_slice;
  rvm_mem_rd_rsp_t             rsp_hold;
  rvm_axi_ar_t                 ar_row      [PortQueue];
  logic [PortQueue-1:0]        ar_live;
  rvm_mem_rd_req_t             queue_row   [2][PortQueue];
  logic [1:0][PortQueue-1:0]   queue_live;
  logic [1:0][1:0]             queue_fill;
  logic [1:0]                  queue_read;
  logic [1:0]                  queue_write;
  int unsigned                 owed;
  logic                        read_ok;
  logic                        tag_state_ok;

  for (genvar i = 0; i < RD_IDS; i++) begin : g_table
    assign table_row[i] = read_row_t'(u_dut.read_table[i]);
  end

  assign id_busy     = u_dut.rd_id_busy;
  assign hold_valid  = u_dut.r_hold_valid;
  assign hold        = u_dut.r_hold;
  assign rsp_pending = u_dut.rd_rsp_any;
  assign rsp_slice   = u_dut.rd_rsp_slice;
  assign rsp_hold    = u_dut.rd_rsp_hold;

  for (genvar q = 0; q < 2; q++) begin : g_queue_state
    assign queue_fill[q]  = u_dut.g_slice_queue[q].u_rd_queue.fill;
    assign queue_read[q]  = u_dut.g_slice_queue[q].u_rd_queue.read_ptr;
    assign queue_write[q] = u_dut.g_slice_queue[q].u_rd_queue.write_ptr;
  end

  // live rows of the port's own queues, counted from the read pointer
  for (genvar k = 0; k < PortQueue; k++) begin : g_rows
    logic [$clog2(PortQueue)-1:0] ar_at;
    logic [$clog2(PortQueue)-1:0] queue_at [2];

    assign ar_at      = u_dut.u_ar_queue.read_ptr + 1'(k);
    assign ar_row[k]  = u_dut.u_ar_queue.storage[ar_at];
    assign ar_live[k] = int'(u_dut.u_ar_queue.fill) > k;

    for (genvar q = 0; q < 2; q++) begin : g_slice
      assign queue_at[q]      = u_dut.g_slice_queue[q].u_rd_queue.read_ptr + 1'(k);
      assign queue_row[q][k]  = u_dut.g_slice_queue[q].u_rd_queue.storage[queue_at[q]];
      assign queue_live[q][k] = int'(u_dut.g_slice_queue[q].u_rd_queue.fill) > k;
    end
  end

  always_comb begin
    read_ok = 1'b1;
    owed    = 0;
    in_ar   = '0;

    // every id is in the AR queue, at the memory or in its last beat's hold, exactly one of them
    for (int k = 0; k < PortQueue; k++) begin
      if (ar_live[k]) begin
        if (ar_row[k].id >= RVM_AXI_ID_W'(RD_IDS) || in_ar[ar_row[k].id[IdW-1:0]]) read_ok = 1'b0;
        in_ar[ar_row[k].id[IdW-1:0]] = 1'b1;
        if (ar_row[k].len[1:0] != table_row[ar_row[k].id[IdW-1:0]].len || ar_row[k].len[7:2] != '0
            || ar_row[k].addr[RVM_LINE_OFFSET_W] != table_row[ar_row[k].id[IdW-1:0]].mshr[3]) begin
          read_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < RD_IDS; i++) begin
      hold_here[i] = hold_valid && hold.id == RVM_AXI_ID_W'(i);
      hold_last[i] = hold_here[i] && hold.last;
      if (id_busy[i] != (in_ar[i] || read_busy[i] || hold_last[i])) read_ok = 1'b0;
      if (int'(in_ar[i]) + int'(read_busy[i]) + int'(hold_last[i]) > 1) read_ok = 1'b0;
      if (in_ar[i] && table_row[i].beat != '0) read_ok = 1'b0;
      if (hold_here[i] && !hold.last && !read_busy[i]) read_ok = 1'b0;
      if (read_busy[i] && (read_len[i] != table_row[i].len
          || read_len[i] - read_left[i] != table_row[i].beat + 2'(hold_here[i])
          || table_row[i].beat > read_len[i])) begin
        read_ok = 1'b0;
      end
      if (hold_last[i] && table_row[i].beat != table_row[i].len) read_ok = 1'b0;
      if (id_busy[i]) owed += int'(table_row[i].len) + 1;
      if (id_busy[i] && table_row[i].mshr[4] != table_row[i].slice) read_ok = 1'b0;
      if (id_busy[i] && table_row[i].mshr[3] && table_row[i].slice != slice) read_ok = 1'b0;
      if (id_busy[i] && 3'(table_row[i].first) + 3'(table_row[i].len) > 3'd3) read_ok = 1'b0;
    end
    if (hold_valid && (hold.id >= RVM_AXI_ID_W'(RD_IDS) || !id_busy[hold.id[IdW-1:0]])) read_ok = 1'b0;
    if (owed != int'(u_dut.rd_outstanding) || owed > RD_SECTORS) read_ok = 1'b0;
    if (rsp_pending && rsp_hold.mshr[4] != rsp_slice) read_ok = 1'b0;

    // queue pointers of depth two follow the fill level
    if (u_dut.u_ar_queue.fill > 2'd2
        || u_dut.u_ar_queue.write_ptr != u_dut.u_ar_queue.read_ptr + u_dut.u_ar_queue.fill[0]) begin
      read_ok = 1'b0;
    end
    for (int q = 0; q < 2; q++) begin
      if (queue_fill[q] > 2'd2 || queue_write[q] != queue_read[q] + queue_fill[q][0]) read_ok = 1'b0;
    end

    // requests of each slice carry the slice, and only the watched slice's carry the tag
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < PortQueue; k++) begin
        if (queue_live[q][k] && (queue_row[q][k].mshr[4] != 1'(q)
            || (queue_row[q][k].mshr[3] && 1'(q) != slice)
            || queue_row[q][k].mshr[3] != queue_row[q][k].line[0]
            || 3'(queue_row[q][k].first) + 3'(queue_row[q][k].beats) > 3'd3)) begin
          read_ok = 1'b0;
        end
      end
      if (rd_req_valid[q] && (rd_req[q].mshr[4] != 1'(q) || (rd_req[q].mshr[3] && 1'(q) != slice)
          || rd_req[q].mshr[3] != rd_req[q].line[0]
          || 3'(rd_req[q].first) + 3'(rd_req[q].beats) > 3'd3)) begin
        read_ok = 1'b0;
      end
    end
  end

  // the tagged request is in one place while it is tracked, with its own fields
  logic [2:0] tag_places;
  logic       tag_in_table;
  logic [IdW-1:0] tag_id;
  logic       final_pending;

  always_comb begin
    tag_places   = '0;
    tag_in_table = 1'b0;
    tag_id       = '0;
    tag_state_ok = 1'b1;
    if (rd_req_valid[slice] && rd_req[slice].mshr[3]) begin
      tag_places = tag_places + 1'b1;
      if (rd_req[slice].first != tracked_first || rd_req[slice].beats != tracked_beats) tag_state_ok = 1'b0;
    end
    for (int k = 0; k < PortQueue; k++) begin
      if (queue_live[slice][k] && queue_row[slice][k].mshr[3]) begin
        tag_places = tag_places + 1'b1;
        if (queue_row[slice][k].first != tracked_first || queue_row[slice][k].beats != tracked_beats) begin
          tag_state_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < RD_IDS; i++) begin
      if (id_busy[i] && table_row[i].mshr[3]) begin
        tag_places   = tag_places + 1'b1;
        tag_in_table = 1'b1;
        tag_id       = IdW'(i);
        if (table_row[i].first != tracked_first || table_row[i].len != tracked_beats
            || 3'(seen) + 3'(rsp_pending && rsp_hold.mshr[3]) != 3'(table_row[i].beat)) begin
          tag_state_ok = 1'b0;
        end
        if (read_busy[i] != (tracked_ar && tracked_id == IdW'(i) && !tracked_r_done)) tag_state_ok = 1'b0;
        if (hold_last[i] != (tracked_r_done && since_r_done == '0)) tag_state_ok = 1'b0;
        if (in_ar[i] && tracked_ar) tag_state_ok = 1'b0;
      end
    end
    final_pending = rsp_pending && rsp_hold.mshr[3] && !tag_in_table;
    if (tag_places > 3'd1) tag_state_ok = 1'b0;
    if (tracked != (tag_places != '0 || final_pending)) tag_state_ok = 1'b0;
    if (rsp_pending && rsp_hold.mshr[3] && (!tracked || rsp_slice != slice
        || rsp_hold.sector != tracked_first + seen || seen > tracked_beats)) begin
      tag_state_ok = 1'b0;
    end
    if (final_pending && (seen != tracked_beats || !tracked_r_done || since_r_done != 2'd1)) tag_state_ok = 1'b0;
    if (tracked && tracked_r_done && !final_pending && !(tag_in_table && hold_last[tag_id])) tag_state_ok = 1'b0;
    if (tracked_done && (tracked || tag_places != '0 || !tracked_r_done)) tag_state_ok = 1'b0;
    if (!tracked && !tracked_done && (tracked_ar || tracked_r_done)) tag_state_ok = 1'b0;
    if (tracked_r_done && !tracked_ar) tag_state_ok = 1'b0;
    if (!tracked_r_done && since_r_done != '0) tag_state_ok = 1'b0;
    if (tracked && tracked_ar && !tracked_r_done && !(tag_in_table && tag_id == tracked_id && read_busy[tag_id])) begin
      tag_state_ok = 1'b0;
    end
    if (tracked && !tracked_ar && tag_in_table && !in_ar[tag_id]) tag_state_ok = 1'b0;
    if (tracked && !tag_in_table && !final_pending && (seen != '0 || tracked_ar)) tag_state_ok = 1'b0;
    for (int i = 0; i < RD_IDS; i++) begin
      if (read_busy[i] && tracked_ar && !tracked_r_done && tracked_id == IdW'(i) && !(tracked && tag_in_table)) begin
        tag_state_ok = 1'b0;
      end
    end
  end


  // Write bursts owed to the memory in grant order: those whose AW the memory has taken, then
  // those still in the port's AW queue. The W queue holds the next beats of these bursts and the
  // order queue the bursts whose beats have not all been queued.
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned Owed = RefDepth + PortQueue;

  typedef struct packed {
    logic       slice;
    logic [1:0] len;
  } order_row_t;

  rvm_axi_aw_t                 aw_row      [PortQueue];
  logic [PortQueue-1:0]        aw_live;
  rvm_axi_w_t                  w_row       [PortQueue];
  logic [PortQueue-1:0]        w_live;
  order_row_t                  order_row   [OrderDepth];
  logic [OrderDepth-1:0]       order_live;
  logic [Owed-1:0]             owed_slice;
  logic [Owed-1:0][1:0]        owed_len;
  int unsigned                 owed_bursts;
  int unsigned                 queued;
  int unsigned                 queued_beat;
  logic                        write_ok;

  for (genvar k = 0; k < PortQueue; k++) begin : g_write_rows
    logic [$clog2(PortQueue)-1:0] aw_at;
    logic [$clog2(PortQueue)-1:0] w_at;

    assign aw_at      = u_dut.u_aw_queue.read_ptr + 1'(k);
    assign aw_row[k]  = u_dut.u_aw_queue.storage[aw_at];
    assign aw_live[k] = int'(u_dut.u_aw_queue.fill) > k;
    assign w_at       = u_dut.u_w_queue.read_ptr + 1'(k);
    assign w_row[k]   = u_dut.u_w_queue.storage[w_at];
    assign w_live[k]  = int'(u_dut.u_w_queue.fill) > k;
  end

  for (genvar k = 0; k < OrderDepth; k++) begin : g_order_rows
    logic [$clog2(OrderDepth)-1:0] order_at;

    assign order_at      = u_dut.u_order_queue.read_ptr + 2'(k);
    assign order_row[k]  = order_row_t'(u_dut.u_order_queue.storage[order_at]);
    assign order_live[k] = int'(u_dut.u_order_queue.fill) > k;
  end

  always_comb begin
    write_ok    = 1'b1;
    owed_slice  = '0;
    owed_len    = '0;
    owed_bursts = 0;

    // queue pointers follow their fill levels
    if (u_dut.u_aw_queue.fill > 2'd2
        || u_dut.u_aw_queue.write_ptr != u_dut.u_aw_queue.read_ptr + u_dut.u_aw_queue.fill[0]) begin
      write_ok = 1'b0;
    end
    if (u_dut.u_w_queue.fill > 2'd2
        || u_dut.u_w_queue.write_ptr != u_dut.u_w_queue.read_ptr + u_dut.u_w_queue.fill[0]) begin
      write_ok = 1'b0;
    end
    if (u_dut.u_order_queue.fill > 3'd4
        || u_dut.u_order_queue.write_ptr != u_dut.u_order_queue.read_ptr + u_dut.u_order_queue.fill[1:0]) begin
      write_ok = 1'b0;
    end
    if (int'(ref_count) > RefDepth || ref_tail != ref_head + ref_count[$clog2(RefDepth)-1:0]) write_ok = 1'b0;
    if (ref_count == '0 && w_beat != '0) write_ok = 1'b0;

    // bursts owed, oldest first
    for (int k = 0; k < RefDepth; k++) begin
      if (k < int'(ref_count)) begin
        owed_slice[owed_bursts] = ref_id[ref_head+($clog2(RefDepth))'(k)][EntryW];
        owed_len[owed_bursts]   = ref_len[ref_head+($clog2(RefDepth))'(k)];
        owed_bursts++;
      end
    end
    for (int k = 0; k < PortQueue; k++) begin
      if (aw_live[k]) begin
        owed_slice[owed_bursts] = aw_row[k].id[RVM_L2_WB_W];
        owed_len[owed_bursts]   = aw_row[k].len[1:0];
        if (aw_row[k].len[7:2] != '0) write_ok = 1'b0;
        owed_bursts++;
      end
    end
    if (w_beat > owed_len[0]) write_ok = 1'b0;

    // queued W beats continue from the memory's beat count
    queued      = 0;
    queued_beat = int'(w_beat);
    for (int k = 0; k < PortQueue; k++) begin
      if (w_live[k]) begin
        if (queued >= owed_bursts || w_row[k].data[0] != owed_slice[queued]
            || w_row[k].last != (queued_beat == int'(owed_len[queued]))) begin
          write_ok = 1'b0;
        end
        if (queued_beat == int'(owed_len[queued])) begin
          queued++;
          queued_beat = 0;
        end else begin
          queued_beat++;
        end
      end
    end

    // the order queue holds the rest, and the port's beat count is the next beat to queue
    if (int'(u_dut.u_order_queue.fill) + queued != owed_bursts) write_ok = 1'b0;
    if (int'(u_dut.w_count) != queued_beat) write_ok = 1'b0;
    for (int k = 0; k < OrderDepth; k++) begin
      if (order_live[k] && (queued + k >= Owed || order_row[k].slice != owed_slice[queued+k]
          || order_row[k].len != owed_len[queued+k] || (k == 0 && queued_beat > int'(order_row[k].len)))) begin
        write_ok = 1'b0;
      end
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
    assert property (@(posedge clk) !rst_n || read_ok);
    assert property (@(posedge clk) !rst_n || sectors <= SectorW'(RD_SECTORS));
  end

  // responses reach the slice that asked, every beat once and in order
  if (CHECK == 0 || CHECK == 2) begin : g_read_route
    assert property (@(posedge clk) !rst_n || read_ok);
    assert property (@(posedge clk) !rst_n || tag_state_ok);
    assert property (@(posedge clk) !rst_n || &route_ok);
    assert property (@(posedge clk) !rst_n || tag_ok);
    assert property (@(posedge clk) !rst_n || !tracked || since_r_done < 2'd2);
  end

  // w beats of one burst together, in aw order
  if (CHECK == 0 || CHECK == 3) begin : g_write_burst
    assert property (@(posedge clk) !rst_n || write_ok);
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
  assert property (@(posedge clk) disable iff (!rst_n) read_ok);
  assert property (@(posedge clk) disable iff (!rst_n) tag_state_ok);
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);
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
