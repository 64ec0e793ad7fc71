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

    // beats toward the response assembly
    output logic         beat_valid,
    input  logic         beat_ready,
    output rvm_l1_beat_t beat,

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

  // what a parity retry keeps of its load
  typedef struct packed {
    logic [RVM_PRT_W-1:0] prt;
    rvm_warp_t            warp;
    rvm_scope_e           scope;
    rvm_policy_e          policy;
    logic                 sys_shared;
    rvm_lane_mask_t       lanes;
    rvm_line_t            line;
    rvm_sector_mask_t     sectors;
  } retry_t;

  // admission
  logic                                                  admit;
  logic                                                  admit_retry;
  logic                                                  admit_replay;
  logic                                                  admit_shared;
  logic                                                  admit_lreq;
  logic                                                  lreq_global;
  logic                                                  room;
  logic                                                  slot_free;
  logic                                                  mshr_room;
  logic                                                  send_room;
  logic                                                  write_room;
  logic                                                  refetch_room;
  logic             [    SendFreeW-1:0]                  send_budget;
  logic             [        FreeW-1:0]                  loads_ahead;
  logic             [    SendFreeW-1:0]                  pushes_ahead;
  logic             [    SendFreeW-1:0]                  loads_undecided;
  logic             [    SendFreeW-1:0]                  spare_taken;
  logic             [   BeatCountW-1:0]                  beats_ahead;
  logic             [   BeatCountW-1:0]                  beat_count;
  logic             [   BeatCountW-1:0]                  retry_count;
  pass_t                                                 lreq_pass;
  pass_t                                                 replay_pass;
  pass_t                                                 shared_pass;
  pass_t                                                 next_pass;
  logic                                                  partial_word;

  // flits held behind a load hit that is not yet checked
  logic                                                  decided_valid;
  rvm_l1_send_t                                          decided;
  logic                                                  guarded;
  logic                                                  refetch;
  logic             [   HoldCountW-1:0]                  hold_count;
  logic                                                  refetch_owed;
  logic                                                  refetch_clear;
  logic                                                  retry_ahead;

  // retry queue
  logic                                                  retry_push;
  logic                                                  retry_valid;
  retry_t                                                retry_entry;
  retry_t                                                retry_head;
  pass_t                                                 retry_pass;

  // shared memory
  logic                                                  shared_accept;
  logic                                                  shared_ready;
  logic                                                  shared_busy;
  logic             [    RVM_PRT_W-1:0]                  shared_prt;
  rvm_lane_mask_t                                        shared_lanes;
  rvm_warp_t                                             shared_warp;
  logic                                                  shared_store;
  logic                                                  shared_pass_valid;
  rvm_lane_mask_t                                        shared_served;
  logic                                                  shared_last;
  logic                                                  shared_rmw;
  plan_t                                                 shared_plan;
  logic             [    RVM_LANES-1:0][           63:0] shared_data;
  rvm_err_e         [    RVM_LANES-1:0]                  shared_err;
  logic                                                  shared_parity;

  // stages
  logic                                                  t_valid;
  pass_t                                                 t_pass;
  logic                                                  c_valid;
  pass_t                                                 c_pass;
  logic                                                  h_valid;
  pass_t                                                 h_pass;
  logic                                                  d_valid;
  pass_t                                                 d_pass;
  logic             [RVM_LINE_BITS-1:0]                  d_data;
  logic                                                  d_hit;
  rvm_sector_mask_t                                      d_failed;
  plan_t                                                 d_plan;
  logic                                                  r_valid;
  pass_t                                                 r_pass;
  logic             [RVM_LINE_BITS-1:0]                  r_data;
  logic                                                  r_hit;
  rvm_sector_mask_t                                      r_failed;
  plan_t                                                 r_plan;

  // tags in H
  logic             [         SetW-1:0]                  h_set;
  logic             [         TagW-1:0]                  h_tag;
  logic             [         Ways-1:0]                  way_tag_equal;
  logic             [         Ways-1:0]                  way_tag_error;
  logic             [         Ways-1:0][RVM_SECTORS-1:0] way_valid;
  logic             [         Ways-1:0][RVM_SECTORS-1:0] new_valid;
  logic             [         WayW-1:0]                  victim;
  logic                                                  tags_used;
  logic                                                  valid_write;
  logic                                                  retry_room;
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
  pass_t                                                 h_out;
  logic             [RVM_LINE_BITS-1:0]                  h_out_data;
  plan_t                                                 h_plan;

  // banks
  logic             [        Banks-1:0][           31:0] bank_read_data;
  logic             [        Banks-1:0][            1:0] bank_read_error;
  logic                                                  sweeping;
  logic                                                  sweep_first;
  logic                                                  merge_pending;
  logic             [         Ways-1:0]                  tag_bad;
  logic                                                  parity_event;
  logic                                                  records_idle;

  function automatic logic takes_mshr(input logic valid, input rvm_l1_pass_e kind);
    return valid && kind == PASS_LOAD;
  endfunction

  function automatic logic takes_flit(input logic valid, input rvm_l1_pass_e kind);
    return valid && (kind == PASS_LOAD || kind == PASS_STORE || kind == PASS_ATOMIC);
  endfunction

  function automatic logic may_hit(input logic valid, input rvm_l1_pass_e kind, input logic retry);
    return valid && kind == PASS_LOAD && !retry;
  endfunction

  // line request to pass
  always_comb begin
    partial_word = 1'b0;
    for (int word = 0; word < Banks; word++) begin
      partial_word = partial_word || (|lreq.byte_mask[4*word+:4] && !(&lreq.byte_mask[4*word+:4]));
    end
  end

  always_comb begin
    lreq_pass = '0;
    case (lreq.op)
      RVM_OP_STORE:  lreq_pass.kind = PASS_STORE;
      RVM_OP_ATOMIC: lreq_pass.kind = PASS_ATOMIC;
      default:       lreq_pass.kind = PASS_LOAD;
    endcase
    lreq_pass.rmw = lreq.op == RVM_OP_STORE && partial_word;
    for (int slot = 0; slot < 2; slot++) begin
      lreq_pass.amo_word[slot] = lreq.shared_offset[lreq.amo_lane[slot]][4:2];
    end
    lreq_pass.req = lreq;
  end

  always_comb begin
    replay_pass = '0;
    replay_pass.kind = PASS_FILL;
    replay_pass.req.line = replay_line;
    replay_pass.mshr = replay_index;
    replay_pass.waiter = replay_waiter;
    replay_pass.first = replay_first;
    replay_pass.last = replay_last;
  end

  always_comb begin
    shared_pass = '0;
    shared_pass.kind = PASS_SHARED;
    shared_pass.rmw = shared_rmw;
    shared_pass.req.prt = shared_prt;
    shared_pass.req.warp = shared_warp;
    shared_pass.req.lanes = shared_served;
    shared_pass.last = shared_last;
  end

  // admission keeps room for every beat, miss and flit the passes ahead may need
  assign beats_ahead = BeatCountW'(t_valid) + BeatCountW'(c_valid) + BeatCountW'(h_valid)
      + BeatCountW'(d_valid) + BeatCountW'(r_valid) + beat_count + retry_count;
  assign loads_ahead = FreeW'(takes_mshr(
      t_valid, t_pass.kind
  )) + FreeW'(takes_mshr(
      c_valid, c_pass.kind
  )) + FreeW'(takes_mshr(
      h_valid, h_pass.kind
  )) + FreeW'(takes_mshr(
      d_valid, d_pass.kind
  ));
  assign pushes_ahead = SendFreeW'(takes_flit(
      t_valid, t_pass.kind
  )) + SendFreeW'(takes_flit(
      c_valid, c_pass.kind
  )) + SendFreeW'(takes_flit(
      h_valid, h_pass.kind
  ));
  assign mshr_room = mshr_free_count > loads_ahead;

  // Line requests count against SEND_DEPTH entries over the sender and the hold queue. A load in
  // T, C or H sends a flit only if it misses, so up to LOAD_SPARE such loads are counted against
  // entries of their own, and a store behind a load hit does not wait for the load to reach H.
  // The sender has one entry more than that. A refetch may take it, so it can pass held flits
  // even when they fill the count, as it must for them to move on.
  assign loads_undecided = SendFreeW'(may_hit(
      t_valid, t_pass.kind, t_pass.retry
  )) + SendFreeW'(may_hit(
      c_valid, c_pass.kind, c_pass.retry
  )) + SendFreeW'(may_hit(
      h_valid, h_pass.kind, h_pass.retry
  ));
  assign spare_taken = loads_undecided > SendFreeW'(LOAD_SPARE) ? SendFreeW'(LOAD_SPARE)
      : loads_undecided;
  assign send_budget = send_free - SendFreeW'(hold_count);
  assign send_room = send_budget > pushes_ahead + 1'b1;
  assign write_room = send_budget + spare_taken > pushes_ahead + SendFreeW'(LOAD_SPARE) + 1'b1;
  assign refetch_room = send_budget > pushes_ahead;

  // a read-modify-write pass writes its banks in the cycle after R, so the two slots behind it
  // stay empty. Shared passes wait for the zeroing sweep of the shared rows, and while one waits
  // nothing is admitted, so that the sweep gets every bank cycle.
  assign sweep_first = sweeping && shared_pass_valid;
  assign slot_free = !(t_valid && t_pass.rmw) && !(c_valid && c_pass.rmw) && !sweep_first;
  assign room = beats_ahead < BeatCountW'(BeatDepth) && slot_free;

  assign lreq_global = lreq.space == RVM_SPACE_GLOBAL;

  // one retry at a time goes from the queue to H, and only once no held flit older than its load
  // is left to pass
  assign retry_ahead = (t_valid && t_pass.retry) || (c_valid && c_pass.retry)
      || (h_valid && h_pass.retry);

  // a retry moves a counted pass back into T, so it needs no beat room, and a retry that waits
  // for a free MSHR lets the replays through, because only they free one
  always_comb begin
    admit_retry  = 1'b0;
    admit_replay = 1'b0;
    admit_shared = 1'b0;
    admit_lreq   = 1'b0;
    if (slot_free && retry_valid && mshr_room && refetch_room && refetch_clear && !retry_ahead) begin
      admit_retry = 1'b1;
    end else if (room) begin
      if (replay_valid) begin
        admit_replay = 1'b1;
      end else if (shared_pass_valid) begin
        admit_shared = 1'b1;
      end else if (lreq_valid && lreq_global) begin
        case (lreq_pass.kind)
          PASS_LOAD: admit_lreq = mshr_room && send_room && !retry_valid;
          default:   admit_lreq = write_room && !retry_valid;
        endcase
      end
    end
  end

  assign admit = admit_retry || admit_replay || admit_shared || admit_lreq;
  assign replay_ready = admit_replay;
  assign shared_accept = lreq_valid && !lreq_global && !retry_valid;
  assign lreq_ready = lreq_global ? admit_lreq : shared_accept && shared_ready;

  always_comb begin
    next_pass = lreq_pass;
    if (admit_retry) next_pass = retry_pass;
    else if (admit_replay) next_pass = replay_pass;
    else if (admit_shared) next_pass = shared_pass;
  end

  // stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
      c_valid <= 1'b0;
      h_valid <= 1'b0;
      d_valid <= 1'b0;
      r_valid <= 1'b0;
      t_pass <= '0;
      c_pass <= '0;
      h_pass <= '0;
      d_pass <= '0;
      r_pass <= '0;
      d_data <= '0;
      r_data <= '0;
      d_hit <= 1'b0;
      r_hit <= 1'b0;
      d_failed <= '0;
      r_failed <= '0;
      d_plan <= '0;
      r_plan <= '0;
    end else begin
      t_valid <= admit;
      c_valid <= t_valid;
      h_valid <= c_valid;
      d_valid <= h_valid;
      r_valid <= d_valid;
      if (admit) begin
        t_pass <= next_pass;
      end
      if (t_valid) begin
        c_pass <= t_pass;
      end
      if (c_valid) begin
        h_pass <= c_pass;
      end
      if (h_valid) begin
        d_pass <= h_out;
        d_data <= h_out_data;
        d_hit <= hit;
        d_failed <= fill_failed;
        d_plan <= h_plan;
      end
      if (d_valid) begin
        r_pass <= d_pass;
        r_data <= d_data;
        r_hit <= d_hit;
        r_failed <= d_failed;
        r_plan <= d_plan;
      end
    end
  end

  // t: tag read. c: tag compare, waiter and fill buffer reads, MSHR line compare. The MSHR unit
  // registers its compare for H, so it takes the line of C, the stage just ahead of H.
  assign tags_used = t_valid && t_pass.kind != PASS_SHARED;
  assign mshr_read_valid = c_valid && c_pass.kind == PASS_FILL;
  assign mshr_read_index = c_pass.mshr;
  assign mshr_read_waiter = c_pass.waiter;
  assign mshr_early_line = c_pass.req.line;

  rvm_l1_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (carve_ways),
      .invalidate      (invalidate),
      .read_valid      (tags_used),
      .read_set        (t_pass.req.line[SetW-1:0]),
      .compare_valid   (c_valid && c_pass.kind != PASS_SHARED),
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
      .shared_plan        (shared_plan),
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
      .h_out_data         (h_out_data),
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
      .send               (decided)
  );

  // a store or atomic decided while a load hit of its line waits for its parity check in D or R, or
  // while a failed load waits for its refetch, is held until that refetch has left, so the refetch
  // reads the line as it was before the write. Every later flit stays behind the held one.
  assign guarded = (h_pass.kind == PASS_STORE || h_pass.kind == PASS_ATOMIC)
      && ((d_valid && d_pass.kind == PASS_LOAD && d_hit && d_pass.req.line == h_pass.req.line)
          || (r_valid && r_pass.kind == PASS_LOAD && r_hit && r_pass.req.line == h_pass.req.line)
          || refetch_owed);
  assign refetch = h_valid && h_pass.kind == PASS_LOAD && h_pass.retry;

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
      .pipe_busy      (t_valid || c_valid || h_valid || d_valid || r_valid || merge_pending),
      .h_pass         (h_pass),
      .tag_bad        (tag_bad),
      .d_valid        (d_valid),
      .d_plan         (d_plan),
      .r_valid        (r_valid),
      .r_pass         (r_pass),
      .r_data         (r_data),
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
      .accept_store    (lreq.op == RVM_OP_STORE),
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
      .gather_valid    (r_valid && r_pass.kind == PASS_SHARED),
      .gather_served   (r_pass.req.lanes),
      .gather_data     (bank_read_data),
      .gather_error    (bank_read_error),
      .result_data     (shared_data),
      .result_err      (shared_err),
      .result_parity   (shared_parity),
      .retire          (r_valid && r_pass.kind == PASS_SHARED && r_pass.last)
  );

  always_comb begin
    shared_plan.enable = shared_enable;
    shared_plan.write = shared_store && !h_pass.rmw ? shared_enable : '0;
    shared_plan.row = shared_row;
    shared_plan.data = shared_write_data;
    shared_plan.byte_enable = shared_byte_enable;
  end

  // retry of a load hit that read a bad word
  assign retry_entry = '{
          prt: r_pass.req.prt,
          warp: r_pass.req.warp,
          scope: r_pass.req.scope,
          policy: r_pass.req.policy,
          sys_shared: r_pass.req.sys_shared,
          lanes: r_pass.req.lanes,
          line: r_pass.req.line,
          sectors: r_pass.req.sectors
      };

  rvm_fifo #(
      .T    (retry_t),
      .DEPTH(BeatDepth)
  ) u_retry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retry_push),
      .push_ready(retry_room),
      .push_data (retry_entry),
      .pop_valid (retry_valid),
      .pop_ready (admit_retry),
      .pop_data  (retry_head),
      .count     (retry_count)
  );

  always_comb begin
    retry_pass = '0;
    retry_pass.kind = PASS_LOAD;
    retry_pass.retry = 1'b1;
    retry_pass.req.op = RVM_OP_LOAD;
    retry_pass.req.space = RVM_SPACE_GLOBAL;
    retry_pass.req.prt = retry_head.prt;
    retry_pass.req.warp = retry_head.warp;
    retry_pass.req.scope = retry_head.scope;
    retry_pass.req.policy = retry_head.policy;
    retry_pass.req.sys_shared = retry_head.sys_shared;
    retry_pass.req.lanes = retry_head.lanes;
    retry_pass.req.line = retry_head.line;
    retry_pass.req.sectors = retry_head.sectors;
  end

  // events
  assign events.hit = hit;
  assign events.miss = h_valid && h_pass.kind == PASS_LOAD && cacheable && !h_pass.retry && !hit;
  assign events.parity = parity_event;

  assign idle = !t_valid && !c_valid && !h_valid && !d_valid && !r_valid && !merge_pending && beat_count == '0
      && retry_count == '0 && hold_count == '0 && !shared_busy && records_idle && !sweeping;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_room)
  else $error("rvm_l1_pipe: retry queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> mshr_free_valid)
  else $error("rvm_l1_pipe: miss without a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> send_free != '0)
  else $error("rvm_l1_pipe: flit queue overflow");

  // loads between T and H may take the loads' own entries, but every pass there that can still
  // send a flit must find an entry of the sender
  assert property (@(posedge clk) disable iff (!rst_n) pushes_ahead <= send_budget)
  else $error("rvm_l1_pipe: a pass between T and H has no sender entry left");
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid && !lreq_ready |=> lreq_valid)
  else $error("rvm_l1_pipe: line request withdrawn");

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
