module rvm_l1
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      sm_req_t   = rvm_sm_req_t,
    parameter type      sm_rsp_t   = rvm_sm_rsp_t,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,
    input logic                l2_ready,

    // sm port
    input  logic    sm_req_valid,
    output logic    sm_req_ready,
    input  sm_req_t sm_req,
    output logic    sm_rsp_valid,
    input  logic    sm_rsp_ready,
    output sm_rsp_t sm_rsp,

    // shadow modes and their apply handshake
    input  logic            mode_request,
    output logic            mode_applied,
    input  logic      [2:0] carve_ways_shadow,
    input  rvm_addr_t       aperture_base_shadow,
    input  rvm_addr_t       aperture_limit_shadow,

    // maintenance hold and the active slice hash, which changes only while held and drained
    input  logic maint_hold,
    output logic drained,
    input  logic hash_select,

    // request network
    output logic      net_req_valid,
    output req_flit_t net_req,
    input  logic      net_req_credit,

    // response network, two ports without ready
    input logic      [1:0] net_rsp_valid,
    input rsp_flit_t       net_rsp      [2],

    // error records
    output logic          err_valid,
    input  logic          err_ready,
    output rvm_err_rec_t  err,
    output rvm_err_drop_t err_dropped,

    output rvm_l1_events_t events,
    output logic           idle
);

  localparam int unsigned IndexW = $clog2(CFG.l1_mshrs);
  localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters);
  localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1);
  localparam int unsigned SlotW = $clog2(CFG.l1_amo_slots);
  localparam int unsigned SendDepth = 6;
  localparam int unsigned LoadSpare = 3;
  localparam int unsigned SendFreeW = $clog2(SendDepth + LoadSpare + 2);

  // modes and scope state
  logic                          [              2:0] carve_ways;
  rvm_addr_t                                         aperture_base;
  rvm_addr_t                                         aperture_limit;
  logic                                              hold;
  logic                                              port_hold;
  logic                                              writes_idle;
  logic                          [CFG.num_warps-1:0] fence_open;
  logic                                              invalidate;
  logic                                              l1_idle;

  // coalescer outputs
  logic                                              coalescer_req_valid;
  logic                                              coalescer_req_ready;
  logic                                              coalescer_idle;
  logic                                              prt_alloc_valid;
  logic                                              prt_alloc_ready;
  logic                          [    RVM_PRT_W-1:0] prt_alloc_index;
  rvm_prt_entry_t                                    prt_alloc_entry;
  logic                                              prt_line_valid;
  logic                          [    RVM_PRT_W-1:0] prt_line_index;
  logic                                              prt_line_last;
  logic                                              err_beat_valid;
  logic                                              err_beat_ready;
  rvm_l1_beat_t                                      err_beat;
  logic                                              lreq_valid;
  logic                                              lreq_ready;
  rvm_l1_lreq_t                                      lreq;
  logic                                              count_valid;
  rvm_warp_t                                         count_warp;
  logic                          [              5:0] count_writes;
  logic                                              count_read;
  logic                                              fence_valid;
  rvm_warp_t                                         fence_warp;
  rvm_scope_e                                        fence_scope;
  rvm_sem_e                                          fence_sem;
  logic                          [CFG.num_warps-1:0] unsent;
  logic                                              coalescer_err_valid;
  logic                                              coalescer_err_ready;
  rvm_err_rec_t                                      coalescer_err;

  // response assembly
  logic                                              beat_valid;
  logic                                              beat_ready;
  rvm_l1_beat_t                                      beat;
  logic                          [CFG.num_warps-1:0] fence_done;
  logic                          [CFG.num_warps-1:0] fence_error;
  logic                          [CFG.num_warps-1:0] fence_taken;
  logic                                              read_done_valid;
  rvm_warp_t                                         read_done_warp;
  logic                                              rsp_idle;

  // pipeline and miss handling
  logic                                              store_beat_valid;
  logic                                              store_beat_ready;
  rvm_l1_pipe_pkg::rvm_l1_store_beat_t               store_beat;
  logic                                              amo_beat_valid;
  logic                                              amo_beat_ready;
  rvm_l1_pipe_pkg::rvm_l1_amo_beat_t                 amo_beat;
  logic                                              beat_offered;
  logic                                              beat_locked;
  rvm_line_t                                         mshr_early_line;
  rvm_line_t                                         mshr_lookup_line;
  logic                                              mshr_open_valid;
  logic                          [       IndexW-1:0] mshr_open_index;
  logic                                              mshr_open_full;
  rvm_sector_mask_t                                  mshr_open_sectors;
  logic                                              mshr_free_valid;
  logic                          [       IndexW-1:0] mshr_free_index;
  logic                          [        FreeW-1:0] mshr_free_count;
  logic                                              mshr_alloc;
  rvm_sector_mask_t                                  mshr_alloc_sectors;
  logic                                              mshr_alloc_closed;
  logic                                              mshr_alloc_stream;
  logic                                              mshr_merge;
  rvm_sector_mask_t                                  mshr_merge_sectors;
  logic                          [    RVM_PRT_W-1:0] mshr_waiter_prt;
  rvm_lane_mask_t                                    mshr_waiter_lanes;
  rvm_sector_mask_t                                  mshr_waiter_sectors;
  logic                                              mshr_close_line;
  logic                                              mshr_seal_open;
  logic                                              mshr_release;
  logic                          [       IndexW-1:0] mshr_release_index;
  logic                          [       IndexW-1:0] mshr_query_index;
  logic                                              mshr_query_closed;
  logic                                              mshr_query_stream;
  rvm_sector_mask_t                                  mshr_query_sectors;
  rvm_sector_mask_t                                  mshr_query_failed;
  logic                                              replay_valid;
  logic                                              replay_ready;
  logic                          [       IndexW-1:0] replay_index;
  rvm_line_t                                         replay_line;
  logic                          [      WaiterW-1:0] replay_waiter;
  logic                                              replay_first;
  logic                                              replay_last;
  logic                                              mshr_read_valid;
  logic                          [       IndexW-1:0] mshr_read_index;
  logic                          [      WaiterW-1:0] mshr_read_waiter;
  logic                          [RVM_LINE_BITS-1:0] mshr_read_line;
  logic                          [    RVM_PRT_W-1:0] mshr_read_prt;
  rvm_lane_mask_t                                    mshr_read_lanes;
  rvm_sector_mask_t                                  mshr_read_sectors;
  logic                                              pipe_err_valid;
  logic                                              pipe_err_ready;
  rvm_err_rec_t                                      pipe_err;
  logic                                              pipe_idle;
  logic                                              mshr_idle;

  // sender
  logic                                              send_valid;
  logic                          [    SendFreeW-1:0] send_free;
  rvm_l1_pipe_pkg::rvm_l1_send_t                     send_flit;
  logic                                              sysinv_valid;
  logic                                              sysinv_ready;
  logic                          [  RVM_SLICE_W-1:0] sysinv_slice;
  rvm_req_flit_t                                     flit;
  logic                                              sender_idle;

  // response ports
  logic                          [              1:0] fill_valid;
  logic                          [       IndexW-1:0] fill_index          [2];
  logic                          [              1:0] fill_sector         [2];
  logic                          [              1:0] fill_error;
  rvm_sector_data_t                                  fill_data           [2];
  logic                          [              1:0] ack_valid;
  rvm_warp_t                                         ack_warp            [2];
  logic                          [              1:0] ack_error;
  logic                          [              1:0] amo_rsp_valid;
  logic                          [        SlotW-1:0] amo_rsp_slot        [2];
  rvm_err_e                                          amo_rsp_status      [2];
  logic                          [            127:0] amo_rsp_data        [2];
  rvm_warp_t                                         amo_rsp_warp        [2];
  logic                          [              1:0] sysinv_ack;

  rvm_coalescer #(
      .CFG     (CFG),
      .sm_req_t(sm_req_t)
  ) u_coalescer (
      .clk            (clk),
      .rst_n          (rst_n),
      .sm_id          (sm_id),
      .req_valid      (coalescer_req_valid),
      .req_ready      (coalescer_req_ready),
      .req            (sm_req),
      .carve_ways     (carve_ways),
      .aperture_base  (aperture_base),
      .aperture_limit (aperture_limit),
      .hold           (port_hold),
      .fence_open     (fence_open),
      .unsent         (unsent),
      .prt_alloc_valid(prt_alloc_valid),
      .prt_alloc_ready(prt_alloc_ready),
      .prt_alloc_index(prt_alloc_index),
      .prt_alloc_entry(prt_alloc_entry),
      .prt_line_valid (prt_line_valid),
      .prt_line_index (prt_line_index),
      .prt_line_last  (prt_line_last),
      .err_beat_valid (err_beat_valid),
      .err_beat_ready (err_beat_ready),
      .err_beat       (err_beat),
      .lreq_valid     (lreq_valid),
      .lreq_ready     (lreq_ready),
      .lreq           (lreq),
      .count_valid    (count_valid),
      .count_warp     (count_warp),
      .count_writes   (count_writes),
      .count_read     (count_read),
      .fence_valid    (fence_valid),
      .fence_warp     (fence_warp),
      .fence_scope    (fence_scope),
      .fence_sem      (fence_sem),
      .err_valid      (coalescer_err_valid),
      .err_ready      (coalescer_err_ready),
      .err            (coalescer_err),
      .idle           (coalescer_idle)
  );

  rvm_l1_pipe #(
      .CFG       (CFG),
      .SEND_DEPTH(SendDepth),
      .LOAD_SPARE(LoadSpare)
  ) u_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .sm_id              (sm_id),
      .carve_ways         (carve_ways),
      .invalidate         (invalidate),
      .lreq_valid         (lreq_valid),
      .lreq_ready         (lreq_ready),
      .lreq               (lreq),
      .beat_valid         (beat_valid),
      .beat_ready         (beat_ready),
      .beat               (beat),
      .store_beat_valid   (store_beat_valid),
      .store_beat_ready   (store_beat_ready),
      .store_beat         (store_beat),
      .amo_beat_valid     (amo_beat_valid),
      .amo_beat_ready     (amo_beat_ready),
      .amo_beat           (amo_beat),
      .beat_offered       (beat_offered),
      .beat_locked        (beat_locked),
      .mshr_early_line    (mshr_early_line),
      .mshr_lookup_line   (mshr_lookup_line),
      .mshr_open_valid    (mshr_open_valid),
      .mshr_open_index    (mshr_open_index),
      .mshr_open_full     (mshr_open_full),
      .mshr_open_sectors  (mshr_open_sectors),
      .mshr_free_valid    (mshr_free_valid),
      .mshr_free_index    (mshr_free_index),
      .mshr_free_count    (mshr_free_count),
      .mshr_alloc         (mshr_alloc),
      .mshr_alloc_sectors (mshr_alloc_sectors),
      .mshr_alloc_closed  (mshr_alloc_closed),
      .mshr_alloc_stream  (mshr_alloc_stream),
      .mshr_merge         (mshr_merge),
      .mshr_merge_sectors (mshr_merge_sectors),
      .mshr_waiter_prt    (mshr_waiter_prt),
      .mshr_waiter_lanes  (mshr_waiter_lanes),
      .mshr_waiter_sectors(mshr_waiter_sectors),
      .mshr_close_line    (mshr_close_line),
      .mshr_seal_open     (mshr_seal_open),
      .mshr_release       (mshr_release),
      .mshr_release_index (mshr_release_index),
      .mshr_query_index   (mshr_query_index),
      .mshr_query_closed  (mshr_query_closed),
      .mshr_query_stream  (mshr_query_stream),
      .mshr_query_sectors (mshr_query_sectors),
      .mshr_query_failed  (mshr_query_failed),
      .replay_valid       (replay_valid),
      .replay_ready       (replay_ready),
      .replay_index       (replay_index),
      .replay_line        (replay_line),
      .replay_waiter      (replay_waiter),
      .replay_first       (replay_first),
      .replay_last        (replay_last),
      .mshr_read_valid    (mshr_read_valid),
      .mshr_read_index    (mshr_read_index),
      .mshr_read_waiter   (mshr_read_waiter),
      .mshr_read_line     (mshr_read_line),
      .mshr_read_prt      (mshr_read_prt),
      .mshr_read_lanes    (mshr_read_lanes),
      .mshr_read_sectors  (mshr_read_sectors),
      .send_valid         (send_valid),
      .send_free          (send_free),
      .send_flit          (send_flit),
      .err_valid          (pipe_err_valid),
      .err_ready          (pipe_err_ready),
      .err                (pipe_err),
      .events             (events),
      .err_dropped        (err_dropped),
      .idle               (pipe_idle)
  );

  rvm_l1_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk           (clk),
      .rst_n         (rst_n),
      .invalidate    (invalidate),
      .early_line    (mshr_early_line),
      .lookup_line   (mshr_lookup_line),
      .open_valid    (mshr_open_valid),
      .open_index    (mshr_open_index),
      .open_full     (mshr_open_full),
      .open_sectors  (mshr_open_sectors),
      .free_valid    (mshr_free_valid),
      .free_index    (mshr_free_index),
      .free_count    (mshr_free_count),
      .alloc         (mshr_alloc),
      .alloc_sectors (mshr_alloc_sectors),
      .alloc_closed  (mshr_alloc_closed),
      .alloc_stream  (mshr_alloc_stream),
      .merge         (mshr_merge),
      .merge_sectors (mshr_merge_sectors),
      .waiter_prt    (mshr_waiter_prt),
      .waiter_lanes  (mshr_waiter_lanes),
      .waiter_sectors(mshr_waiter_sectors),
      .close_line    (mshr_close_line),
      .seal_open     (mshr_seal_open),
      .release_valid (mshr_release),
      .release_index (mshr_release_index),
      .query_index   (mshr_query_index),
      .query_closed  (mshr_query_closed),
      .query_stream  (mshr_query_stream),
      .query_sectors (mshr_query_sectors),
      .query_failed  (mshr_query_failed),
      .replay_valid  (replay_valid),
      .replay_ready  (replay_ready),
      .replay_index  (replay_index),
      .replay_line   (replay_line),
      .replay_waiter (replay_waiter),
      .replay_first  (replay_first),
      .replay_last   (replay_last),
      .read_valid    (mshr_read_valid),
      .read_index    (mshr_read_index),
      .read_waiter   (mshr_read_waiter),
      .read_line     (mshr_read_line),
      .read_prt      (mshr_read_prt),
      .read_lanes    (mshr_read_lanes),
      .read_sectors  (mshr_read_sectors),
      .fill_valid    (fill_valid),
      .fill_index    (fill_index),
      .fill_sector   (fill_sector),
      .fill_error    (fill_error),
      .fill_data     (fill_data),
      .idle          (mshr_idle)
  );

  rvm_l1_sender #(
      .CFG  (CFG),
      .DEPTH(SendDepth + LoadSpare + 1)
  ) u_sender (
      .clk            (clk),
      .rst_n          (rst_n),
      .sm_id          (sm_id),
      .hash_select    (hash_select),
      .push_valid     (send_valid),
      .free_count     (send_free),
      .push_flit      (send_flit),
      .sysinv_valid   (sysinv_valid),
      .sysinv_ready   (sysinv_ready),
      .sysinv_slice   (sysinv_slice),
      .net_req_valid  (net_req_valid),
      .net_req        (flit),
      .net_req_credit (net_req_credit),
      .amo_rsp_valid  (amo_rsp_valid),
      .amo_rsp_slot   (amo_rsp_slot),
      .amo_rsp_status (amo_rsp_status),
      .amo_rsp_data   (amo_rsp_data),
      .amo_rsp_warp   (amo_rsp_warp),
      .store_beat_valid(store_beat_valid),
      .store_beat_ready(store_beat_ready),
      .store_beat     (store_beat),
      .amo_beat_valid (amo_beat_valid),
      .amo_beat_ready (amo_beat_ready),
      .amo_beat       (amo_beat),
      .beat_offered   (beat_offered),
      .beat_locked    (beat_locked),
      .idle           (sender_idle)
  );

  assign net_req = flit;

  rvm_l1_scope #(
      .CFG(CFG)
  ) u_scope (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l2_ready             (l2_ready),
      .count_valid          (count_valid),
      .count_warp           (count_warp),
      .count_writes         (count_writes),
      .count_read           (count_read),
      .fence_valid          (fence_valid),
      .fence_warp           (fence_warp),
      .fence_scope_in       (fence_scope),
      .fence_sem_in         (fence_sem),
      .unsent               (unsent),
      .fence_open           (fence_open),
      .ack_valid            (ack_valid),
      .ack_warp             (ack_warp),
      .ack_error            (ack_error),
      .read_done_valid      (read_done_valid),
      .read_done_warp       (read_done_warp),
      .fence_done           (fence_done),
      .fence_error          (fence_error),
      .fence_taken          (fence_taken),
      .invalidate           (invalidate),
      .sysinv_valid         (sysinv_valid),
      .sysinv_ready         (sysinv_ready),
      .sysinv_slice         (sysinv_slice),
      .sysinv_ack           (sysinv_ack),
      .mode_request         (mode_request),
      .mode_applied         (mode_applied),
      .carve_ways_shadow    (carve_ways_shadow),
      .aperture_base_shadow (aperture_base_shadow),
      .aperture_limit_shadow(aperture_limit_shadow),
      .carve_ways           (carve_ways),
      .aperture_base        (aperture_base),
      .aperture_limit       (aperture_limit),
      .hold                 (hold),
      .writes_idle          (writes_idle),
      .l1_idle              (l1_idle)
  );

  rvm_l1_rsp #(
      .CFG     (CFG),
      .sm_rsp_t(sm_rsp_t)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .prt_alloc_valid(prt_alloc_valid),
      .prt_alloc_ready(prt_alloc_ready),
      .prt_alloc_index(prt_alloc_index),
      .prt_alloc_entry(prt_alloc_entry),
      .prt_line_valid (prt_line_valid),
      .prt_line_index (prt_line_index),
      .prt_line_last  (prt_line_last),
      .err_beat_valid (err_beat_valid),
      .err_beat_ready (err_beat_ready),
      .err_beat       (err_beat),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat           (beat),
      .fence_done     (fence_done),
      .fence_error    (fence_error),
      .fence_taken    (fence_taken),
      .read_done_valid(read_done_valid),
      .read_done_warp (read_done_warp),
      .rsp_valid      (sm_rsp_valid),
      .rsp_ready      (sm_rsp_ready),
      .rsp            (sm_rsp),
      .idle           (rsp_idle)
  );

  // sm port, response ports, drain and error records
  rvm_l1_ports #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t)
  ) u_ports (
      .clk                (clk),
      .rst_n              (rst_n),
      .l2_ready           (l2_ready),
      .sm_req_valid       (sm_req_valid),
      .sm_req_ready       (sm_req_ready),
      .coalescer_req_valid(coalescer_req_valid),
      .coalescer_req_ready(coalescer_req_ready),
      .hold               (hold),
      .maint_hold         (maint_hold),
      .port_hold          (port_hold),
      .net_rsp_valid      (net_rsp_valid),
      .net_rsp            (net_rsp),
      .fill_valid         (fill_valid),
      .fill_index         (fill_index),
      .fill_sector        (fill_sector),
      .fill_error         (fill_error),
      .fill_data          (fill_data),
      .amo_rsp_valid      (amo_rsp_valid),
      .amo_rsp_slot       (amo_rsp_slot),
      .amo_rsp_status     (amo_rsp_status),
      .amo_rsp_data       (amo_rsp_data),
      .amo_rsp_warp       (amo_rsp_warp),
      .ack_valid          (ack_valid),
      .ack_warp           (ack_warp),
      .ack_error          (ack_error),
      .sysinv_ack         (sysinv_ack),
      .coalescer_idle     (coalescer_idle),
      .pipe_idle          (pipe_idle),
      .mshr_idle          (mshr_idle),
      .sender_idle        (sender_idle),
      .rsp_idle           (rsp_idle),
      .writes_idle        (writes_idle),
      .l1_idle            (l1_idle),
      .drained            (drained),
      .idle               (idle),
      .coalescer_err_valid(coalescer_err_valid),
      .coalescer_err_ready(coalescer_err_ready),
      .coalescer_err      (coalescer_err),
      .pipe_err_valid     (pipe_err_valid),
      .pipe_err_ready     (pipe_err_ready),
      .pipe_err           (pipe_err),
      .err_valid          (err_valid),
      .err_ready          (err_ready),
      .err                (err)
  );

`ifndef SYNTHESIS
  // rvm_csr keeps the request until the scope engine has taken every shadow write
  assert property (@(posedge clk) disable iff (!rst_n) !mode_request |->
      carve_ways == carve_ways_shadow && aperture_base == aperture_base_shadow
      && aperture_limit == aperture_limit_shadow)
  else $error("rvm_l1: no apply requested while the applied modes differ from the shadows");
`endif

endmodule
