module rvm_l1_mshr_block
  import rvm_pkg::*;
#(
    // a quarter of the MSHRs, so the fill sectors held in flops stay within one layout
    localparam rvm_cfg_t    CFG     = with_mshrs(8),
    localparam int unsigned IndexW  = $clog2(CFG.l1_mshrs),
    localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters),
    localparam int unsigned FreeW   = $clog2(CFG.l1_mshrs + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             invalidate,
    input  rvm_line_t                                        early_line,
    input  rvm_line_t                                        lookup_line,
    output logic                                             open_valid,
    output logic             [       IndexW-1:0]             open_index,
    output logic                                             open_full,
    output rvm_sector_mask_t                                 open_sectors,
    output logic                                             free_valid,
    output logic             [       IndexW-1:0]             free_index,
    output logic             [        FreeW-1:0]             free_count,
    input  logic                                             alloc,
    input  rvm_sector_mask_t                                 alloc_sectors,
    input  logic                                             alloc_closed,
    input  logic                                             alloc_stream,
    input  logic                                             merge,
    input  rvm_sector_mask_t                                 merge_sectors,
    input  logic             [    RVM_PRT_W-1:0]             waiter_prt,
    input  rvm_lane_mask_t                                   waiter_lanes,
    input  rvm_sector_mask_t                                 waiter_sectors,
    input  logic                                             close_line,
    input  logic                                             seal_open,
    input  logic                                             release_valid,
    input  logic             [       IndexW-1:0]             release_index,
    input  logic             [       IndexW-1:0]             query_index,
    output logic                                             query_closed,
    output logic                                             query_stream,
    output rvm_sector_mask_t                                 query_sectors,
    output rvm_sector_mask_t                                 query_failed,
    output logic                                             replay_valid,
    input  logic                                             replay_ready,
    output logic             [       IndexW-1:0]             replay_index,
    output rvm_line_t                                        replay_line,
    output logic             [      WaiterW-1:0]             replay_waiter,
    output logic                                             replay_first,
    output logic                                             replay_last,
    input  logic                                             read_valid,
    input  logic             [       IndexW-1:0]             read_index,
    input  logic             [      WaiterW-1:0]             read_waiter,
    output logic             [RVM_LINE_BITS-1:0]             read_line,
    output logic             [    RVM_PRT_W-1:0]             read_prt,
    output rvm_lane_mask_t                                   read_lanes,
    output rvm_sector_mask_t                                 read_sectors,
    input  logic             [              1:0]             fill_valid,
    input  logic             [              1:0][IndexW-1:0] fill_index,
    input  logic             [              1:0][       1:0] fill_sector,
    input  logic             [              1:0]             fill_error,
    input  rvm_sector_data_t [              1:0]             fill_data,
    output logic                                             idle
);

  function automatic rvm_cfg_t with_mshrs(int unsigned mshrs);
    rvm_cfg_t cfg = RVM_CFG_SMALL;
    cfg.l1_mshrs = mshrs;
    return cfg;
  endfunction

  logic             [IndexW-1:0] fill_index_array [2];
  logic             [       1:0] fill_sector_array[2];
  rvm_sector_data_t              fill_data_array  [2];

  for (genvar port = 0; port < 2; port++) begin : g_fill
    assign fill_index_array[port]  = fill_index[port];
    assign fill_sector_array[port] = fill_sector[port];
    assign fill_data_array[port]   = fill_data[port];
  end

  rvm_l1_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk           (clk),
      .rst_n         (rst_n),
      .invalidate    (invalidate),
      .early_line    (early_line),
      .lookup_line   (lookup_line),
      .open_valid    (open_valid),
      .open_index    (open_index),
      .open_full     (open_full),
      .open_sectors  (open_sectors),
      .free_valid    (free_valid),
      .free_index    (free_index),
      .free_count    (free_count),
      .alloc         (alloc),
      .alloc_sectors (alloc_sectors),
      .alloc_closed  (alloc_closed),
      .alloc_stream  (alloc_stream),
      .merge         (merge),
      .merge_sectors (merge_sectors),
      .waiter_prt    (waiter_prt),
      .waiter_lanes  (waiter_lanes),
      .waiter_sectors(waiter_sectors),
      .close_line    (close_line),
      .seal_open     (seal_open),
      .release_valid (release_valid),
      .release_index (release_index),
      .query_index   (query_index),
      .query_closed  (query_closed),
      .query_stream  (query_stream),
      .query_sectors (query_sectors),
      .query_failed  (query_failed),
      .replay_valid  (replay_valid),
      .replay_ready  (replay_ready),
      .replay_index  (replay_index),
      .replay_line   (replay_line),
      .replay_waiter (replay_waiter),
      .replay_first  (replay_first),
      .replay_last   (replay_last),
      .read_valid    (read_valid),
      .read_index    (read_index),
      .read_waiter   (read_waiter),
      .read_line     (read_line),
      .read_prt      (read_prt),
      .read_lanes    (read_lanes),
      .read_sectors  (read_sectors),
      .fill_valid    (fill_valid),
      .fill_index    (fill_index_array),
      .fill_sector   (fill_sector_array),
      .fill_error    (fill_error),
      .fill_data     (fill_data_array),
      .idle          (idle)
  );

endmodule
