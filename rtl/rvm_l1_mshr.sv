module rvm_l1_mshr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned Mshrs = CFG.l1_mshrs,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters),
    localparam int unsigned CountW = $clog2(RVM_SECTORS * CFG.l1_waiters + 1),
    localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic invalidate,

    // line compare in T, lookup by line in H
    input  rvm_line_t                     early_line,
    input  rvm_line_t                     lookup_line,
    output logic                          open_valid,
    output logic             [IndexW-1:0] open_index,
    output logic                          open_full,
    output rvm_sector_mask_t              open_sectors,
    output logic                          free_valid,
    output logic             [IndexW-1:0] free_index,
    output logic             [ FreeW-1:0] free_count,

    // changes decided in H
    input logic                             alloc,
    input rvm_sector_mask_t                 alloc_sectors,
    input logic                             alloc_closed,
    input logic                             alloc_stream,
    input logic                             merge,
    input rvm_sector_mask_t                 merge_sectors,
    input logic             [RVM_PRT_W-1:0] waiter_prt,
    input rvm_lane_mask_t                   waiter_lanes,
    input rvm_sector_mask_t                 waiter_sectors,
    input logic                             close_line,
    input logic                             seal_open,
    input logic                             release_valid,
    input logic             [   IndexW-1:0] release_index,

    // state of a replaying entry in H
    input  logic             [IndexW-1:0] query_index,
    output logic                          query_closed,
    output logic                          query_stream,
    output rvm_sector_mask_t              query_sectors,
    output rvm_sector_mask_t              query_failed,

    // completed entries, one pass per waiter
    output logic                    replay_valid,
    input  logic                    replay_ready,
    output logic      [ IndexW-1:0] replay_index,
    output rvm_line_t               replay_line,
    output logic      [WaiterW-1:0] replay_waiter,
    output logic                    replay_first,
    output logic                    replay_last,

    // waiter and fill buffer read in T, data in H
    input  logic                                 read_valid,
    input  logic             [       IndexW-1:0] read_index,
    input  logic             [      WaiterW-1:0] read_waiter,
    output logic             [RVM_LINE_BITS-1:0] read_line,
    output logic             [    RVM_PRT_W-1:0] read_prt,
    output rvm_lane_mask_t                       read_lanes,
    output rvm_sector_mask_t                     read_sectors,

    // fills, one response port each
    input logic             [       1:0] fill_valid,
    input logic             [IndexW-1:0] fill_index [2],
    input logic             [       1:0] fill_sector[2],
    input logic             [       1:0] fill_error,
    input rvm_sector_data_t              fill_data  [2],

    output logic idle
);

  localparam int unsigned Waiters = CFG.l1_waiters;
  localparam int unsigned ListDepth = RVM_SECTORS * Waiters;
  localparam int unsigned SectorCountW = $clog2(Waiters + 1);
  localparam int unsigned HalfDepth = Mshrs / 2;
  localparam int unsigned HalfW = $clog2(HalfDepth);
  localparam int unsigned WaiterEntryW = RVM_PRT_W + RVM_LANES + RVM_SECTORS;

  typedef struct packed {
    logic [RVM_PRT_W-1:0] prt;
    rvm_lane_mask_t       lanes;
    rvm_sector_mask_t     sectors;
  } waiter_t;

  logic             [  Mshrs-1:0]                                       valid;
  logic             [  Mshrs-1:0]                                       closed;
  logic             [  Mshrs-1:0]                                       sealed;
  logic             [  Mshrs-1:0]                                       done;
  logic             [  Mshrs-1:0]                                       taken;
  logic             [  Mshrs-1:0]                                       stream;
  rvm_line_t        [  Mshrs-1:0]                                       line;
  rvm_sector_mask_t [  Mshrs-1:0]                                       requested;
  rvm_sector_mask_t [  Mshrs-1:0]                                       arrived;
  rvm_sector_mask_t [  Mshrs-1:0]                                       failed;
  logic             [  Mshrs-1:0][     CountW-1:0]                      waiters;
  logic             [  Mshrs-1:0][RVM_SECTORS-1:0][   SectorCountW-1:0] sector_waiters;
  rvm_sector_mask_t [  Mshrs-1:0]                                       sector_full;
  rvm_sector_mask_t                                                     open_sector_full;

  logic             [  Mshrs-1:0]                                       complete;
  logic             [  Mshrs-1:0]                                       line_hit;
  logic             [  Mshrs-1:0]                                       match;
  logic             [  Mshrs-1:0]                                       open_match;
  logic             [  Mshrs-1:0]                                       pending;
  logic                                                                 pending_any;
  logic             [ IndexW-1:0]                                       pending_index;

  logic                                                                 replay_busy;
  logic             [ IndexW-1:0]                                       replay_current;
  logic             [WaiterW-1:0]                                       replay_step;
  logic             [ CountW-1:0]                                       replay_count;

  logic             [ IndexW-1:0]                                       waiter_index;
  logic             [ IndexW-1:0]                                       alloc_index;
  logic                                                                 waiter_write;
  waiter_t                                                              waiter_in;
  waiter_t                                                              waiter_out;
  logic                                                                 read_half;
  logic             [        1:0][RVM_SECTORS-1:0][RVM_SECTOR_BITS-1:0] half_line;
  logic             [  Mshrs-1:0]                                       upper;
  logic             [ IndexW-1:0]                                       rotate;
  logic             [  FreeW-1:0]                                       free_now;

  // completion and lookup
  for (genvar entry = 0; entry < Mshrs; entry++) begin : g_entry
    assign complete[entry] = valid[entry] && !done[entry]
        && (requested[entry] & ~arrived[entry]) == '0;
    assign match[entry] = valid[entry] && line_hit[entry];
    assign open_match[entry] = match[entry] && !closed[entry] && !sealed[entry] && !done[entry]
        && !complete[entry];
    assign pending[entry] = done[entry] && !taken[entry];
    for (genvar sector = 0; sector < RVM_SECTORS; sector++) begin : g_sector
      assign sector_full[entry][sector] = sector_waiters[entry][sector] == SectorCountW'(Waiters);
    end
  end

  assign upper = {Mshrs{1'b1}} << rotate;

  // the line compare of the pass in T is registered for its lookup in H, and an entry that the pass
  // in H allocates now is compared with that pass's line instead of its old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_hit <= '0;
    end else begin
      for (int entry = 0; entry < Mshrs; entry++) begin
        if (alloc && alloc_index == IndexW'(entry)) line_hit[entry] <= lookup_line == early_line;
        else line_hit[entry] <= line[entry] == early_line;
      end
    end
  end

  // the free count is a cycle old, so the pipeline also counts the load that may have just allocated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= FreeW'(Mshrs);
    end else begin
      free_count <= free_now;
    end
  end

  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    free_now = '0;
    pending_any = 1'b0;
    pending_index = '0;
    for (int entry = Mshrs - 1; entry >= 0; entry--) begin
      if (pending[entry]) begin
        pending_any   = 1'b1;
        pending_index = IndexW'(entry);
      end
    end
    for (int entry = Mshrs - 1; entry >= 0; entry--) begin
      if (pending[entry] && upper[entry]) pending_index = IndexW'(entry);
    end
    for (int entry = Mshrs - 1; entry >= 0; entry--) begin
      if (!valid[entry]) begin
        free_valid = 1'b1;
        free_index = IndexW'(entry);
      end
      free_now = free_now + FreeW'(!valid[entry]);
    end
  end

  // The open entry is found by OR trees over the match flags. A priority search would ripple
  // through every entry ahead of the hit decision. At most one entry matches open (asserted).
  for (genvar bit_index = 0; bit_index < IndexW; bit_index++) begin : g_open_index
    logic [Mshrs-1:0] has_bit;
    for (genvar entry = 0; entry < Mshrs; entry++) begin : g_entry
      assign has_bit[entry] = 1'((entry >> bit_index) & 1);
    end
    assign open_index[bit_index] = |(open_match & has_bit);
  end

  for (genvar sector = 0; sector < RVM_SECTORS; sector++) begin : g_open_sector
    logic [Mshrs-1:0] full_column;
    logic [Mshrs-1:0] requested_column;
    for (genvar entry = 0; entry < Mshrs; entry++) begin : g_entry
      assign full_column[entry] = sector_full[entry][sector];
      assign requested_column[entry] = requested[entry][sector];
    end
    assign open_sector_full[sector] = |(open_match & full_column);
    assign open_sectors[sector] = |(open_match & requested_column);
  end

  assign open_valid = |open_match;

  // a request is refused by the open entry when any of its sectors already has its last waiter
  assign open_full = (open_sector_full & waiter_sectors) != '0;
  assign alloc_index = free_index;

  assign query_closed = closed[query_index];
  assign query_stream = stream[query_index];
  assign query_sectors = requested[query_index];
  assign query_failed = failed[query_index];

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid          <= '0;
      closed         <= '0;
      sealed         <= '0;
      done           <= '0;
      taken          <= '0;
      stream         <= '0;
      line           <= '0;
      requested      <= '0;
      arrived        <= '0;
      failed         <= '0;
      waiters        <= '0;
      sector_waiters <= '0;
    end else begin
      done <= done | complete;

      for (int port = 0; port < 2; port++) begin
        if (fill_valid[port]) begin
          arrived[fill_index[port]][fill_sector[port]] <= 1'b1;
          if (fill_error[port]) failed[fill_index[port]][fill_sector[port]] <= 1'b1;
        end
      end

      if (close_line) closed <= closed | match;
      // a sealed entry takes no more waiters and still installs its line
      if (seal_open) sealed[open_index] <= 1'b1;
      if (invalidate) closed <= closed | valid;

      if (merge) begin
        requested[open_index] <= requested[open_index] | merge_sectors;
        waiters[open_index]   <= waiters[open_index] + 1'b1;
        for (int sector = 0; sector < RVM_SECTORS; sector++) begin
          sector_waiters[open_index][sector] <= sector_waiters[open_index][sector]
              + SectorCountW'(waiter_sectors[sector]);
        end
      end

      if (release_valid) valid[release_index] <= 1'b0;

      if (alloc) begin
        valid[alloc_index]     <= 1'b1;
        closed[alloc_index]    <= alloc_closed;
        sealed[alloc_index]    <= 1'b0;
        done[alloc_index]      <= 1'b0;
        taken[alloc_index]     <= 1'b0;
        stream[alloc_index]    <= alloc_stream;
        line[alloc_index]      <= lookup_line;
        requested[alloc_index] <= alloc_sectors;
        arrived[alloc_index]   <= '0;
        failed[alloc_index]    <= '0;
        waiters[alloc_index]   <= CountW'(1);
        for (int sector = 0; sector < RVM_SECTORS; sector++) begin
          sector_waiters[alloc_index][sector] <= SectorCountW'(waiter_sectors[sector]);
        end
      end

      if (replay_valid && replay_ready && replay_first) taken[replay_index] <= 1'b1;
    end
  end

  // replay sequencer, one waiter per pass
  assign replay_valid = replay_busy || pending_any;
  assign replay_index = replay_busy ? replay_current : pending_index;
  assign replay_line = line[replay_index];
  assign replay_waiter = replay_busy ? replay_step : '0;
  assign replay_first = !replay_busy;
  assign replay_last = replay_busy ? CountW'(replay_step) + 1'b1 == replay_count
                                   : waiters[pending_index] == CountW'(1);

  // completed entries are taken round robin so none waits behind a busy low index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate <= '0;
    end else if (replay_valid && replay_ready && replay_first) begin
      rotate <= pending_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_busy    <= 1'b0;
      replay_current <= '0;
      replay_step    <= '0;
      replay_count   <= '0;
    end else if (replay_valid && replay_ready) begin
      if (replay_last) begin
        replay_busy <= 1'b0;
      end else begin
        replay_busy    <= 1'b1;
        replay_current <= replay_index;
        replay_step    <= replay_waiter + 1'b1;
        if (replay_first) replay_count <= waiters[pending_index];
      end
    end
  end

  // waiter lists
  assign waiter_write = alloc || merge;
  assign waiter_index = merge ? open_index : alloc_index;
  assign waiter_in = '{prt: waiter_prt, lanes: waiter_lanes, sectors: waiter_sectors};

  rvm_sram_1r1w #(
      .DEPTH(Mshrs * ListDepth),
      .WIDTH(WaiterEntryW)
  ) u_waiters (
      .clk         (clk),
      .read_enable (read_valid),
      .read_addr   ({read_index, read_waiter}),
      .read_data   (waiter_out),
      .write_enable(waiter_write),
      .write_addr  ({waiter_index, merge ? WaiterW'(waiters[open_index]) : WaiterW'(0)}),
      .write_data  (waiter_in)
  );

  assign read_prt = waiter_out.prt;
  assign read_lanes = waiter_out.lanes;
  assign read_sectors = waiter_out.sectors;

  // fill buffer, even entries in half 0 and odd in half 1 so both ports write each cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half <= 1'b0;
    end else if (read_valid) begin
      read_half <= read_index[0];
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar sector = 0; sector < RVM_SECTORS; sector++) begin : g_sector
      rvm_sram_1r1w #(
          .DEPTH(HalfDepth),
          .WIDTH(RVM_SECTOR_BITS)
      ) u_fill (
          .clk         (clk),
          .read_enable (read_valid),
          .read_addr   (read_index[IndexW-1:1]),
          .read_data   (half_line[half][sector]),
          .write_enable(fill_valid[half] && fill_sector[half] == 2'(sector)),
          .write_addr  (fill_index[half][IndexW-1:1]),
          .write_data  (fill_data[half])
      );
    end
  end

  assign read_line = half_line[read_half];

  assign idle = valid == '0;

`ifndef SYNTHESIS
  if (HalfW + 1 != IndexW) begin : g_size_check
    $error("rvm_l1_mshr: the entry count must be an even power of two");
  end
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_valid)
  else $error("rvm_l1_mshr: allocation without a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid[alloc_index])
  else $error("rvm_l1_mshr: entry allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> open_valid && !open_full)
  else $error("rvm_l1_mshr: merge without an open entry with room");
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge |-> waiters[open_index] < CountW'(ListDepth))
  else $error("rvm_l1_mshr: waiter list overflow");
  assert property (@(posedge clk) disable iff (!rst_n) alloc || merge |-> waiter_sectors != '0)
  else $error("rvm_l1_mshr: waiter without a sector");
  assert property (@(posedge clk) disable iff (!rst_n) seal_open |-> open_valid && open_full && alloc)
  else $error("rvm_l1_mshr: open entry sealed without a full sector and a new entry");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(open_match))
  else $error("rvm_l1_mshr: two open entries for one line");
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> valid[release_index])
  else $error("rvm_l1_mshr: release of a free entry");
  for (genvar port = 0; port < 2; port++) begin : g_fill_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     fill_valid[port] |-> valid[fill_index[port]] && !done[fill_index[port]])
    else $error("rvm_l1_mshr: fill to an entry that is not waiting");
    assert property (@(posedge clk) disable iff (!rst_n)
                     fill_valid[port] |-> requested[fill_index[port]][fill_sector[port]]
                                          && !arrived[fill_index[port]][fill_sector[port]])
    else $error("rvm_l1_mshr: fill of a sector not requested or already filled");
    assert property (@(posedge clk) disable iff (!rst_n)
                     fill_valid[port] |-> fill_index[port][0] == 1'(port))
    else $error("rvm_l1_mshr: fill on the wrong response port");
  end
`endif

endmodule
