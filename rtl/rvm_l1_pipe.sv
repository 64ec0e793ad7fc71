module rvm_l1_pipe
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned SEND_DEPTH = 4,
    parameter int unsigned LOAD_SPARE = 3,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters),
    localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1),
    localparam int unsigned SendFreeW = $clog2(SEND_DEPTH + LOAD_SPARE + 2)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,
    input logic [         2:0] carve_ways,
    input logic                invalidate,

    // line requests from the coalescer
    input  logic         lreq_valid,
    output logic         lreq_ready,
    input  rvm_l1_lreq_t lreq,

    // beats toward the response assembly, with the sender's stores and atomics among them
    output logic               beat_valid,
    input  logic               beat_ready,
    output rvm_l1_beat_t       beat,
    input  logic               store_beat_valid,
    output logic               store_beat_ready,
    input  rvm_l1_store_beat_t store_beat,
    input  logic               amo_beat_valid,
    output logic               amo_beat_ready,
    input  rvm_l1_amo_beat_t   amo_beat,
    output logic               beat_offered,
    output logic               beat_locked,

    // miss handling, line compare in T, lookup and changes in H
    output rvm_line_t                        mshr_early_line,
    output rvm_line_t                        mshr_lookup_line,
    input  logic                             mshr_open_valid,
    input  logic             [   IndexW-1:0] mshr_open_index,
    input  logic                             mshr_open_full,
    input  rvm_sector_mask_t                 mshr_open_sectors,
    input  logic                             mshr_free_valid,
    input  logic             [   IndexW-1:0] mshr_free_index,
    input  logic             [    FreeW-1:0] mshr_free_count,
    output logic                             mshr_alloc,
    output rvm_sector_mask_t                 mshr_alloc_sectors,
    output logic                             mshr_alloc_closed,
    output logic                             mshr_alloc_stream,
    output logic                             mshr_merge,
    output rvm_sector_mask_t                 mshr_merge_sectors,
    output logic             [RVM_PRT_W-1:0] mshr_waiter_prt,
    output rvm_lane_mask_t                   mshr_waiter_lanes,
    output rvm_sector_mask_t                 mshr_waiter_sectors,
    output logic                             mshr_close_line,
    output logic                             mshr_seal_open,
    output logic                             mshr_release,
    output logic             [   IndexW-1:0] mshr_release_index,
    output logic             [   IndexW-1:0] mshr_query_index,
    input  logic                             mshr_query_closed,
    input  logic                             mshr_query_stream,
    input  rvm_sector_mask_t                 mshr_query_sectors,
    input  rvm_sector_mask_t                 mshr_query_failed,

    // completed misses, one pass per waiter
    input  logic                    replay_valid,
    output logic                    replay_ready,
    input  logic      [ IndexW-1:0] replay_index,
    input  rvm_line_t               replay_line,
    input  logic      [WaiterW-1:0] replay_waiter,
    input  logic                    replay_first,
    input  logic                    replay_last,

    // waiter and fill buffer read in T
    output logic                                 mshr_read_valid,
    output logic             [       IndexW-1:0] mshr_read_index,
    output logic             [      WaiterW-1:0] mshr_read_waiter,
    input  logic             [RVM_LINE_BITS-1:0] mshr_read_line,
    input  logic             [    RVM_PRT_W-1:0] mshr_read_prt,
    input  rvm_lane_mask_t                       mshr_read_lanes,
    input  rvm_sector_mask_t                     mshr_read_sectors,

    // request flits toward the sender
    output logic                         send_valid,
    input  logic         [SendFreeW-1:0] send_free,
    output rvm_l1_send_t                 send_flit,

    // parity records
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err,

    output rvm_l1_events_t events,
    output rvm_err_drop_t  err_dropped,
    output logic           idle
);

  localparam int unsigned Ways = CFG.l1_ways;
  localparam int unsigned SetW = $clog2(CFG.l1_sets);
  localparam int unsigned TagW = RVM_LINE_W - SetW;
  localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets);
  localparam int unsigned Banks = CFG.l1_banks;
  localparam int unsigned WayW = $clog2(CFG.l1_ways);
  // a stream of hits is admitted every cycle from seven entries on, as the five stages and the beat
  // handed over in this cycle are counted; eight are used because rvm_fifo's fill check is
  // constant at seven
  localparam int unsigned BeatDepth = 8;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned HoldDepth = SEND_DEPTH + LOAD_SPARE;
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  typedef rvm_l1_pipe_types#(CFG)::pass_t pass_t;
  typedef rvm_l1_pipe_types#(CFG)::plan_t plan_t;

  // stages
  logic                                                  admit;
  pass_t                                                 next_pass;
  logic                                                  t_valid;
  pass_t                                                 t_pass;
  logic                                                  c_valid;
  pass_t                                                 c_pass;
  logic                                                  h_valid;
  pass_t                                                 h_pass;
  rvm_l1_pass_head_t                                     t_head;
  rvm_l1_pass_head_t                                     c_head;
  rvm_l1_pass_head_t                                     h_head;
  logic                                                  d_valid;
  rvm_l1_bank_pass_t                                     d_pass;
  logic                                                  d_hit;
  rvm_sector_mask_t                                      d_failed;
  plan_t                                                 d_plan;
  logic                                                  r_valid;
  rvm_l1_bank_pass_t                                     r_pass;
  logic                                                  r_hit;
  rvm_sector_mask_t                                      r_failed;
  plan_t                                                 r_plan;
  logic                                                  tags_used;
  logic                                                  compare_valid;
  logic                                                  pipe_busy;
  logic             [   BeatCountW-1:0]                  beat_count;
  logic                                                  retry_push;

  // flits held behind a load hit that is not yet checked
  logic                                                  decided_valid;
  rvm_req_kind_e                                         decided_kind;
  logic             [RVM_FLIT_ID_W-1:0]                  decided_id;
  rvm_sector_mask_t                                      decided_sectors;
  logic                                                  decided_wide;
  rvm_l1_send_t                                          decided;
  logic                                                  guarded;
  logic                                                  refetch;
  logic             [   HoldCountW-1:0]                  hold_count;
  logic                                                  refetch_owed;
  logic                                                  refetch_clear;

  // shared memory
  logic                                                  shared_accept;
  logic                                                  shared_accept_store;
  logic                                                  shared_ready;
  logic                                                  shared_busy;
  logic             [    RVM_PRT_W-1:0]                  shared_prt;
  rvm_lane_mask_t                                        shared_lanes;
  rvm_warp_t                                             shared_warp;
  logic                                                  shared_store;
  logic                                                  shared_pass_valid;
  logic                                                  admit_shared;
  rvm_lane_mask_t                                        shared_served;
  logic                                                  shared_last;
  logic                                                  shared_rmw;
  logic             [    RVM_LANES-1:0][           63:0] shared_data;
  rvm_err_e         [    RVM_LANES-1:0]                  shared_err;
  logic                                                  shared_parity;
  logic                                                  shared_gather;
  logic                                                  shared_retire;

  // line request as the stages carry it
  rvm_l1_line_req_t                                      lreq_line;
  logic             [    RVM_LANES-1:0][            2:0] lane_word;

  // tags in H
  logic             [         SetW-1:0]                  h_set;
  logic             [         TagW-1:0]                  h_tag;
  logic             [         Ways-1:0]                  way_tag_equal;
  logic             [         Ways-1:0]                  way_tag_error;
  logic             [         Ways-1:0][RVM_SECTORS-1:0] way_valid;
  logic             [         Ways-1:0][RVM_SECTORS-1:0] new_valid;
  logic             [         WayW-1:0]                  victim;
  logic                                                  valid_write;
  logic             [        Banks-1:0]                  shared_enable;
  logic             [        Banks-1:0][       RowW-1:0] shared_row;
  logic             [        Banks-1:0][           31:0] shared_write_data;
  logic             [        Banks-1:0][            3:0] shared_byte_enable;
  logic                                                  tag_write;
  logic             [         WayW-1:0]                  tag_write_way;
  logic                                                  touch;
  logic             [         WayW-1:0]                  touch_way;
  logic                                                  touch_last;

  // decisions in H
  logic                                                  cacheable;
  logic                                                  hit;
  rvm_sector_mask_t                                      fill_failed;
  rvm_l1_bank_pass_t                                     h_out;
  plan_t                                                 h_plan;

  // banks
  logic             [        Banks-1:0][           31:0] bank_read_data;
  logic             [        Banks-1:0][            1:0] bank_read_error;
  logic                                                  sweeping;
  logic                                                  merge_pending;
  logic             [         Ways-1:0]                  tag_bad;
  logic                                                  parity_event;
  logic                                                  records_idle;

  // the shared-memory unit takes the offsets and store data from the request itself
  assign lreq_line = rvm_l1_line_req(lreq);

  for (genvar lane = 0; lane < RVM_LANES; lane++) begin : g_lane_word
    assign lane_word[lane] = lreq.shared_offset[lane][4:2];
  end

  // admission and the stage registers
  rvm_l1_admit #(
      .CFG       (CFG),
      .SEND_DEPTH(SEND_DEPTH),
      .LOAD_SPARE(LOAD_SPARE),
      .BEAT_DEPTH(BeatDepth)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .lreq_valid         (lreq_valid),
      .lreq_ready         (lreq_ready),
      .lreq               (lreq_line),
      .lane_word          (lane_word),
      .replay_valid       (replay_valid),
      .replay_ready       (replay_ready),
      .replay_index       (replay_index),
      .replay_line        (replay_line),
      .replay_waiter      (replay_waiter),
      .replay_first       (replay_first),
      .replay_last        (replay_last),
      .shared_pass_valid  (shared_pass_valid),
      .admit_shared       (admit_shared),
      .shared_accept      (shared_accept),
      .shared_accept_store(shared_accept_store),
      .shared_ready       (shared_ready),
      .shared_busy        (shared_busy),
      .shared_rmw         (shared_rmw),
      .shared_prt         (shared_prt),
      .shared_warp        (shared_warp),
      .shared_served      (shared_served),
      .shared_last        (shared_last),
      .shared_gather      (shared_gather),
      .shared_retire      (shared_retire),
      .mshr_free_count    (mshr_free_count),
      .send_free          (send_free),
      .hold_count         (hold_count),
      .refetch_owed       (refetch_owed),
      .refetch_clear      (refetch_clear),
      .beat_count         (beat_count),
      .sweeping           (sweeping),
      .merge_pending      (merge_pending),
      .records_idle       (records_idle),
      .admit              (admit),
      .next_pass          (next_pass),
      .t_valid            (t_valid),
      .t_head             (t_head),
      .c_valid            (c_valid),
      .c_head             (c_head),
      .h_valid            (h_valid),
      .h_head             (h_head),
      .d_valid            (d_valid),
      .d_pass             (d_pass),
      .d_hit              (d_hit),
      .r_valid            (r_valid),
      .r_pass             (r_pass),
      .r_hit              (r_hit),
      .tags_used          (tags_used),
      .compare_valid      (compare_valid),
      .mshr_read_valid    (mshr_read_valid),
      .pipe_busy          (pipe_busy),
      .cacheable          (cacheable),
      .hit                (hit),
      .guarded            (guarded),
      .refetch            (refetch),
      .retry_push         (retry_push),
      .parity_event       (parity_event),
      .events             (events),
      .idle               (idle)
  );

  rvm_l1_pass_stage #(
      .CFG(CFG)
  ) u_t (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admit),
      .in_pass  (next_pass),
      .out_valid(t_valid),
      .out_pass (t_pass)
  );

  rvm_l1_pass_stage #(
      .CFG(CFG)
  ) u_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t_valid),
      .in_pass  (t_pass),
      .out_valid(c_valid),
      .out_pass (c_pass)
  );

  rvm_l1_pass_stage #(
      .CFG(CFG)
  ) u_h (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_valid),
      .in_pass  (c_pass),
      .out_valid(h_valid),
      .out_pass (h_pass)
  );

  rvm_l1_bank_stage #(
      .CFG(CFG)
  ) u_d (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (h_valid),
      .in_pass   (h_out),
      .in_hit    (hit),
      .in_failed (fill_failed),
      .in_plan   (h_plan),
      .out_valid (d_valid),
      .out_pass  (d_pass),
      .out_hit   (d_hit),
      .out_failed(d_failed),
      .out_plan  (d_plan)
  );

  rvm_l1_bank_stage #(
      .CFG(CFG)
  ) u_r (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (d_valid),
      .in_pass   (d_pass),
      .in_hit    (d_hit),
      .in_failed (d_failed),
      .in_plan   (d_plan),
      .out_valid (r_valid),
      .out_pass  (r_pass),
      .out_hit   (r_hit),
      .out_failed(r_failed),
      .out_plan  (r_plan)
  );

  // t: tag read. c: tag compare, waiter and fill buffer reads, MSHR line compare. The MSHR unit
  // registers its compare for H, so it takes the line of C, the stage just ahead of H.
  assign mshr_read_index  = c_pass.mshr;
  assign mshr_read_waiter = c_pass.waiter;
  assign mshr_early_line  = c_pass.req.line;

  // the fields of T, C and H that admission and the access unit read
  assign t_head = '{
          kind: t_pass.kind,
          retry: t_pass.retry,
          rmw: t_pass.rmw,
          warp: t_pass.req.warp,
          line: t_pass.req.line
      };
  assign c_head = '{
          kind: c_pass.kind,
          retry: c_pass.retry,
          rmw: c_pass.rmw,
          warp: c_pass.req.warp,
          line: c_pass.req.line
      };
  assign h_head = '{
          kind: h_pass.kind,
          retry: h_pass.retry,
          rmw: h_pass.rmw,
          warp: h_pass.req.warp,
          line: h_pass.req.line
      };

  rvm_l1_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (carve_ways),
      .invalidate      (invalidate),
      .read_valid      (tags_used),
      .read_set        (t_pass.req.line[SetW-1:0]),
      .compare_valid   (compare_valid),
      .compare_line    (c_pass.req.line),
      .tag_equal       (way_tag_equal),
      .tag_error       (way_tag_error),
      .set             (h_set),
      .valid           (way_valid),
      .victim          (victim),
      .tag_write       (tag_write),
      .tag_write_way   (tag_write_way),
      .tag_write_tag   (h_tag),
      .valid_write     (valid_write),
      .valid_write_data(new_valid),
      .touch           (touch),
      .touch_way       (touch_way),
      .touch_last      (touch_last)
  );

  // h: compare, decide and plan the bank access
  rvm_l1_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .carve_ways         (carve_ways),
      .h_valid            (h_valid),
      .h_pass             (h_pass),
      .shared_store       (shared_store),
      .shared_enable      (shared_enable),
      .shared_row         (shared_row),
      .shared_write_data  (shared_write_data),
      .shared_byte_enable (shared_byte_enable),
      .way_tag_equal      (way_tag_equal),
      .way_tag_error      (way_tag_error),
      .way_valid          (way_valid),
      .victim             (victim),
      .tag_write          (tag_write),
      .tag_write_way      (tag_write_way),
      .valid_write        (valid_write),
      .new_valid          (new_valid),
      .touch              (touch),
      .touch_way          (touch_way),
      .touch_last         (touch_last),
      .cacheable          (cacheable),
      .hit                (hit),
      .tag_bad            (tag_bad),
      .fill_failed        (fill_failed),
      .h_out              (h_out),
      .h_plan             (h_plan),
      .mshr_lookup_line   (mshr_lookup_line),
      .mshr_open_valid    (mshr_open_valid),
      .mshr_open_index    (mshr_open_index),
      .mshr_open_full     (mshr_open_full),
      .mshr_open_sectors  (mshr_open_sectors),
      .mshr_free_index    (mshr_free_index),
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
      .mshr_read_line     (mshr_read_line),
      .mshr_read_prt      (mshr_read_prt),
      .mshr_read_lanes    (mshr_read_lanes),
      .mshr_read_sectors  (mshr_read_sectors),
      .send_valid         (decided_valid),
      .send_kind          (decided_kind),
      .send_id            (decided_id),
      .send_sectors       (decided_sectors),
      .send_wide          (decided_wide)
  );

  // the flit takes the rest of its fields from the pass in H
  assign decided = '{
          kind: decided_kind,
          id: decided_id,
          sectors: decided_sectors,
          line: h_pass.req.line,
          warp: h_pass.req.warp,
          scope: h_pass.req.scope,
          policy: h_pass.req.policy,
          sys_shared: h_pass.req.sys_shared,
          amo: h_pass.req.amo,
          wide: decided_wide,
          amo_valid: h_pass.req.amo_valid,
          amo_word: h_pass.amo_word,
          amo_lane: h_pass.req.amo_lane,
          prt: h_pass.req.prt,
          lanes: h_pass.req.lanes,
          byte_mask: h_pass.req.byte_mask,
          data: h_pass.req.data[RVM_LINE_BITS-1:0]
      };

  rvm_l1_hold #(
      .T    (rvm_l1_send_t),
      .DEPTH(HoldDepth)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (decided_valid),
      .in_guarded   (guarded),
      .in_refetch   (refetch),
      .in_flit      (decided),
      .fail         (retry_push),
      .out_valid    (send_valid),
      .out_flit     (send_flit),
      .count        (hold_count),
      .owed         (refetch_owed),
      .refetch_clear(refetch_clear)
  );

  assign h_set = h_pass.req.line[SetW-1:0];
  assign h_tag = h_pass.req.line[RVM_LINE_W-1:SetW];

  // d and r: banks, beats and parity records
  rvm_l1_access #(
      .CFG       (CFG),
      .BEAT_DEPTH(BeatDepth)
  ) u_access (
      .clk            (clk),
      .rst_n          (rst_n),
      .sm_id          (sm_id),
      .carve_ways     (carve_ways),
      .pipe_busy      (pipe_busy),
      .h_head         (h_head),
      .tag_bad        (tag_bad),
      .d_valid        (d_valid),
      .d_plan         (d_plan),
      .r_valid        (r_valid),
      .r_pass         (r_pass),
      .r_hit          (r_hit),
      .r_failed       (r_failed),
      .r_plan         (r_plan),
      .shared_prt     (shared_prt),
      .shared_lanes   (shared_lanes),
      .shared_err     (shared_err),
      .shared_data    (shared_data),
      .shared_parity  (shared_parity),
      .bank_read_data (bank_read_data),
      .bank_read_error(bank_read_error),
      .sweeping       (sweeping),
      .merge_pending  (merge_pending),
      .retry_push     (retry_push),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat           (beat),
      .beat_count     (beat_count),
      .store_beat_valid(store_beat_valid),
      .store_beat_ready(store_beat_ready),
      .store_beat     (store_beat),
      .amo_beat_valid (amo_beat_valid),
      .amo_beat_ready (amo_beat_ready),
      .amo_beat       (amo_beat),
      .beat_offered   (beat_offered),
      .beat_locked    (beat_locked),
      .err_valid      (err_valid),
      .err_ready      (err_ready),
      .err            (err),
      .parity_event   (parity_event),
      .err_dropped    (err_dropped),
      .records_idle   (records_idle)
  );

  // shared memory passes
  rvm_l1_shared #(
      .CFG(CFG)
  ) u_shared (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (carve_ways),
      .accept_valid    (shared_accept),
      .accept_ready    (shared_ready),
      .accept_prt      (lreq.prt),
      .accept_lanes    (lreq.lanes),
      .accept_warp     (lreq.warp),
      .accept_store    (shared_accept_store),
      .accept_size     (lreq.size),
      .accept_offset   (lreq.shared_offset),
      .accept_data     (lreq.data),
      .busy            (shared_busy),
      .held_prt        (shared_prt),
      .held_lanes      (shared_lanes),
      .held_warp       (shared_warp),
      .held_store      (shared_store),
      .pass_valid      (shared_pass_valid),
      .pass_ready      (admit_shared),
      .pass_served     (shared_served),
      .pass_last       (shared_last),
      .pass_rmw        (shared_rmw),
      .plan_served     (h_pass.req.lanes),
      .plan_enable     (shared_enable),
      .plan_row        (shared_row),
      .plan_data       (shared_write_data),
      .plan_byte_enable(shared_byte_enable),
      .gather_valid    (shared_gather),
      .gather_served   (r_pass.req.lanes),
      .gather_data     (bank_read_data),
      .gather_error    (bank_read_error),
      .result_data     (shared_data),
      .result_err      (shared_err),
      .result_parity   (shared_parity),
      .retire          (shared_retire)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> mshr_free_valid)
  else $error("rvm_l1_pipe: miss without a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> send_free != '0)
  else $error("rvm_l1_pipe: flit queue overflow");

  // a failed load hit's refetch must reach the L2 ahead of every later write to its line, so no
  // write of that line may have gone straight to the sender in the two cycles since the load left H
  logic      direct_write;
  logic      last_direct_write;
  rvm_line_t last_direct_line;
  assign direct_write = decided_valid && decided.kind != RVM_REQ_READ && hold_count == '0 && !guarded;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_direct_write <= 1'b0;
      last_direct_line  <= '0;
    end else begin
      last_direct_write <= direct_write;
      last_direct_line  <= decided.line;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   retry_push |-> !(direct_write && decided.line == r_pass.req.line)
                                  && !(last_direct_write && last_direct_line == r_pass.req.line))
  else $error("rvm_l1_pipe: a write of a line passed the parity refetch of an older load");
`endif

endmodule
