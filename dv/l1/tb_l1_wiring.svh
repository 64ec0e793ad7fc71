  // pipeline and miss handling
  rvm_l1_events_t           events;
  rvm_err_drop_t            err_dropped;
  rvm_line_t                mshr_early_line;
  rvm_line_t                mshr_lookup_line;
  logic                     mshr_open_valid;
  logic [IndexW-1:0]        mshr_open_index;
  logic                     mshr_open_full;
  rvm_sector_mask_t         mshr_open_sectors;
  logic                     mshr_free_valid;
  logic [IndexW-1:0]        mshr_free_index;
  logic [FreeW-1:0]         mshr_free_count;
  logic                     mshr_alloc;
  rvm_sector_mask_t         mshr_alloc_sectors;
  logic                     mshr_alloc_closed;
  logic                     mshr_alloc_stream;
  logic                     mshr_merge;
  rvm_sector_mask_t         mshr_merge_sectors;
  logic [RVM_PRT_W-1:0]     mshr_waiter_prt;
  rvm_lane_mask_t           mshr_waiter_lanes;
  rvm_sector_mask_t         mshr_waiter_sectors;
  logic                     mshr_close_line;
  logic                     mshr_seal_open;
  logic                     mshr_release;
  logic [IndexW-1:0]        mshr_release_index;
  logic [IndexW-1:0]        mshr_query_index;
  logic                     mshr_query_closed;
  logic                     mshr_query_stream;
  rvm_sector_mask_t         mshr_query_sectors;
  rvm_sector_mask_t         mshr_query_failed;
  logic                     replay_valid;
  logic                     replay_ready;
  logic [IndexW-1:0]        replay_index;
  rvm_line_t                replay_line;
  logic [WaiterW-1:0]       replay_waiter;
  logic                     replay_first;
  logic                     replay_last;
  logic                     mshr_read_valid;
  logic [IndexW-1:0]        mshr_read_index;
  logic [WaiterW-1:0]       mshr_read_waiter;
  logic [RVM_LINE_BITS-1:0] mshr_read_line;
  logic [RVM_PRT_W-1:0]     mshr_read_prt;
  rvm_lane_mask_t           mshr_read_lanes;
  rvm_sector_mask_t         mshr_read_sectors;

  // sender
  logic                     send_valid;
  logic [SendFreeW-1:0]     send_free;
  rvm_l1_pipe_pkg::rvm_l1_send_t send_flit;
  rvm_req_flit_t            flit;

  // response ports
  logic [1:0]               fill_valid;
  logic [IndexW-1:0]        fill_index      [2];
  logic [1:0]               fill_sector     [2];
  logic [1:0]               fill_error;
  rvm_sector_data_t         fill_data       [2];
  logic [1:0]               ack_valid;
  rvm_warp_t                ack_warp        [2];
  logic [1:0]               ack_error;
  logic [1:0]               amo_rsp_valid;
  logic [SlotW-1:0]         amo_rsp_slot    [2];
  rvm_err_e                 amo_rsp_status  [2];
  logic [127:0]             amo_rsp_data    [2];
  rvm_warp_t                amo_rsp_warp    [2];
  logic [1:0]               sysinv_ack;

  logic [3:0] ack_unused;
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
      .mshr_seal_open    (mshr_seal_open),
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
      .err_valid          (err_valid),
      .err_ready          (err_ready),
      .err                (err),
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
  assign ack_unused = {ack_valid, ack_error};

  // response ports, each sinks one flit every cycle
  for (genvar port = 0; port < 2; port++) begin : g_port
    rvm_rsp_kind_e kind;
    assign kind = net_rsp[port].kind;

    assign fill_valid[port] = net_rsp_valid[port] && kind == RVM_RSP_FILL;
    assign fill_index[port] = net_rsp[port].id[IndexW-1:0];
    assign fill_sector[port] = net_rsp[port].sector;
    assign fill_error[port] = net_rsp[port].status != RVM_ERR_NONE;
    assign fill_data[port] = net_rsp[port].data;

    assign amo_rsp_valid[port] = net_rsp_valid[port] && kind == RVM_RSP_ATOMIC;
    assign amo_rsp_slot[port] = net_rsp[port].id[SlotW-1:0];
    assign amo_rsp_status[port] = net_rsp[port].status;
    assign amo_rsp_data[port] = net_rsp[port].data[127:0];

    // an atomic response also retires the write the coalescer counted for it
    assign ack_valid[port] = net_rsp_valid[port] && (kind == RVM_RSP_ACK || kind == RVM_RSP_ATOMIC);
    assign ack_warp[port] = kind == RVM_RSP_ACK ? net_rsp[port].warp : amo_rsp_warp[port];
    assign ack_error[port] = kind == RVM_RSP_ACK && net_rsp[port].status != RVM_ERR_NONE;

    assign sysinv_ack[port] = net_rsp_valid[port] && kind == RVM_RSP_SYSINV;
  end

