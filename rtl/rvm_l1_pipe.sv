module rvm_l1_pipe
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned SEND_DEPTH = 4,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned WaiterW = $clog2(CFG.l1_waiters),
    localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1),
    localparam int unsigned SendFreeW = $clog2(SEND_DEPTH + 1)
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

    // miss handling, lookup and changes in H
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
    output logic                             mshr_close_open,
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
    output logic                                       send_valid,
    input  logic             [     SendFreeW-1:0]      send_free,
    output rvm_req_kind_e                              send_kind,
    output logic             [ RVM_FLIT_ID_W-1:0]      send_id,
    output rvm_sector_mask_t                           send_sectors,
    output rvm_line_t                                  send_line,
    output rvm_warp_t                                  send_warp,
    output rvm_scope_e                                 send_scope,
    output rvm_policy_e                                send_policy,
    output logic                                       send_sys_shared,
    output rvm_amo_e                                   send_amo,
    output logic                                       send_wide,
    output logic             [               1:0]      send_amo_valid,
    output logic             [               1:0][2:0] send_amo_word,
    output logic             [               1:0][4:0] send_amo_lane,
    output logic             [     RVM_PRT_W-1:0]      send_prt,
    output rvm_lane_mask_t                             send_lanes,
    output logic             [RVM_LINE_BYTES-1:0]      send_byte_mask,
    output logic             [ RVM_LINE_BITS-1:0]      send_data,

    // parity records
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err,

    output logic idle
);

  localparam int unsigned Ways = CFG.l1_ways;
  localparam int unsigned WayW = $clog2(CFG.l1_ways);
  localparam int unsigned SetW = $clog2(CFG.l1_sets);
  localparam int unsigned TagW = RVM_LINE_W - SetW;
  localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets);
  localparam int unsigned Banks = CFG.l1_banks;
  localparam int unsigned WordsPerSector = Banks / RVM_SECTORS;
  localparam int unsigned BeatDepth = 6;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);

  typedef enum logic [2:0] {
    PASS_LOAD,
    PASS_STORE,
    PASS_ATOMIC,
    PASS_FILL,
    PASS_SHARED
  } pass_e;

  typedef struct packed {
    pass_e                kind;
    logic                 retry;
    logic                 rmw;
    logic [RVM_PRT_W-1:0] prt;
    rvm_warp_t            warp;
    rvm_size_e            size;
    rvm_scope_e           scope;
    rvm_policy_e          policy;
    logic                 sys_shared;
    rvm_amo_e             amo;
    rvm_lane_mask_t       lanes;
    rvm_line_t            line;
    rvm_sector_mask_t     sectors;
    logic [1:0][4:0]      amo_lane;
    logic [1:0]           amo_valid;
    logic [1:0][2:0]      amo_word;
    logic [IndexW-1:0]    mshr;
    logic [WaiterW-1:0]   waiter;
    logic                 first;
    logic                 last;
  } pass_t;

  typedef struct packed {
    logic [Banks-1:0]           enable;
    logic [Banks-1:0]           write;
    logic [Banks-1:0][RowW-1:0] row;
    logic [Banks-1:0][31:0]     data;
    logic [Banks-1:0][3:0]      byte_enable;
  } plan_t;

  // admission
  logic                                                   admit;
  logic                                                   admit_retry;
  logic                                                   admit_replay;
  logic                                                   admit_shared;
  logic                                                   admit_lreq;
  logic                                                   lreq_global;
  logic                                                   room;
  logic                                                   mshr_room;
  logic                                                   send_room;
  logic             [         FreeW-1:0]                  loads_ahead;
  logic             [     SendFreeW-1:0]                  pushes_ahead;
  logic             [    BeatCountW-1:0]                  beats_ahead;
  logic             [    BeatCountW-1:0]                  beat_count;
  logic             [    BeatCountW-1:0]                  retry_count;
  pass_t                                                  lreq_pass;
  pass_t                                                  replay_pass;
  pass_t                                                  shared_pass;
  pass_t                                                  next_pass;
  logic             [ RVM_LINE_BITS-1:0]                  next_data;
  logic             [RVM_LINE_BYTES-1:0]                  next_mask;
  logic                                                   partial_word;

  // retry queue
  logic                                                   retry_push;
  logic                                                   retry_valid;
  pass_t                                                  retry_head;
  pass_t                                                  retry_pass;

  // shared memory
  logic                                                   shared_accept;
  logic                                                   shared_ready;
  logic                                                   shared_busy;
  logic             [     RVM_PRT_W-1:0]                  shared_prt;
  rvm_lane_mask_t                                         shared_lanes;
  rvm_warp_t                                              shared_warp;
  logic                                                   shared_store;
  logic                                                   shared_pass_valid;
  rvm_lane_mask_t                                         shared_served;
  logic                                                   shared_last;
  logic                                                   shared_rmw;
  plan_t                                                  shared_plan;
  logic             [     RVM_LANES-1:0][           63:0] shared_data;
  rvm_err_e         [     RVM_LANES-1:0]                  shared_err;
  logic                                                   shared_parity;

  // stages
  logic                                                   t_valid;
  pass_t                                                  t_pass;
  logic             [ RVM_LINE_BITS-1:0]                  t_data;
  logic             [RVM_LINE_BYTES-1:0]                  t_mask;
  logic                                                   h_valid;
  pass_t                                                  h_pass;
  logic             [ RVM_LINE_BITS-1:0]                  h_data;
  logic             [RVM_LINE_BYTES-1:0]                  h_mask;
  logic                                                   d_valid;
  pass_t                                                  d_pass;
  logic             [ RVM_LINE_BITS-1:0]                  d_data;
  logic                                                   d_hit;
  rvm_sector_mask_t                                       d_failed;
  plan_t                                                  d_plan;
  logic                                                   r_valid;
  pass_t                                                  r_pass;
  logic             [ RVM_LINE_BITS-1:0]                  r_data;
  logic                                                   r_hit;
  rvm_sector_mask_t                                       r_failed;
  plan_t                                                  r_plan;

  // tags in H
  logic             [          SetW-1:0]                  h_set;
  logic             [          TagW-1:0]                  h_tag;
  logic             [          Ways-1:0][       TagW-1:0] way_tag;
  logic             [          Ways-1:0]                  way_tag_error;
  logic             [          Ways-1:0][RVM_SECTORS-1:0] way_valid;
  logic             [          Ways-1:0][RVM_SECTORS-1:0] new_valid;
  logic             [          WayW-1:0]                  victim;
  logic             [          Ways-1:0]                  usable;
  logic             [          Ways-1:0]                  present;
  logic             [          Ways-1:0]                  bad;
  logic             [          Ways-1:0]                  match;
  logic                                                   matched;
  logic             [          WayW-1:0]                  match_way;
  rvm_sector_mask_t                                       match_valid;
  logic                                                   tags_used;
  logic                                                   h_tags;
  logic                                                   valid_write;
  logic                                                   retry_room;
  logic             [               1:0]                  tag_err_count;
  logic             [               1:0]                  data_err_count;
  logic             [         Banks-1:0]                  shared_enable;
  logic             [         Banks-1:0][       RowW-1:0] shared_row;
  logic             [         Banks-1:0][           31:0] shared_write_data;
  logic             [         Banks-1:0][            3:0] shared_byte_enable;
  logic                                                   tag_write;
  logic             [          WayW-1:0]                  tag_write_way;
  logic                                                   touch;
  logic             [          WayW-1:0]                  touch_way;
  logic                                                   touch_last;

  // decisions in H
  logic                                                   cacheable;
  logic                                                   hit;
  logic                                                   install;
  logic             [          WayW-1:0]                  install_way;
  rvm_sector_mask_t                                       resident;
  rvm_sector_mask_t                                       extend;
  rvm_sector_mask_t                                       fill_failed;
  pass_t                                                  h_out;
  logic             [ RVM_LINE_BITS-1:0]                  h_out_data;
  plan_t                                                  h_plan;

  // banks
  logic             [         Banks-1:0]                  bank_enable;
  logic             [         Banks-1:0]                  bank_write;
  logic             [         Banks-1:0][       RowW-1:0] bank_row;
  logic             [         Banks-1:0][           31:0] bank_write_data;
  logic             [         Banks-1:0][            1:0] bank_poison;
  logic             [         Banks-1:0][           31:0] bank_read_data;
  logic             [         Banks-1:0][            1:0] bank_read_error;
  logic                                                   merge_write;
  logic             [               2:0]                  carve_seen;
  logic                                                   sweeping;
  logic             [          RowW-1:0]                  sweep_row;
  logic             [         Banks-1:0][           31:0] merge_data;
  logic             [         Banks-1:0][            1:0] merge_poison;

  // r stage results
  logic                                                   r_beat;
  rvm_l1_beat_t                                           r_beat_data;
  logic                                                   r_parity;
  logic                                                   beat_push;
  logic                                                   beat_push_ready;

  // error records
  logic                                                   tag_err_push;
  rvm_err_rec_t                                           tag_err;
  logic                                                   data_err_push;
  rvm_err_rec_t                                           data_err;
  logic                                                   tag_err_valid;
  logic                                                   tag_err_ready;
  rvm_err_rec_t                                           tag_err_head;
  logic                                                   data_err_valid;
  logic                                                   data_err_ready;
  rvm_err_rec_t                                           data_err_head;
  logic                                                   tag_err_room;
  logic                                                   data_err_room;

  function automatic logic takes_mshr(input logic valid, input pass_e kind);
    return valid && kind == PASS_LOAD;
  endfunction

  function automatic logic takes_flit(input logic valid, input pass_e kind);
    return valid && (kind == PASS_LOAD || kind == PASS_STORE || kind == PASS_ATOMIC);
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
    lreq_pass.prt = lreq.prt;
    lreq_pass.warp = lreq.warp;
    lreq_pass.size = lreq.size;
    lreq_pass.scope = lreq.scope;
    lreq_pass.policy = lreq.policy;
    lreq_pass.sys_shared = lreq.sys_shared;
    lreq_pass.amo = lreq.amo;
    lreq_pass.lanes = lreq.lanes;
    lreq_pass.line = lreq.line;
    lreq_pass.sectors = lreq.sectors;
    lreq_pass.amo_lane = lreq.amo_lane;
    lreq_pass.amo_valid = lreq.amo_valid;
    for (int slot = 0; slot < 2; slot++) begin
      lreq_pass.amo_word[slot] = lreq.shared_offset[lreq.amo_lane[slot]][4:2];
    end
  end

  always_comb begin
    replay_pass = '0;
    replay_pass.kind = PASS_FILL;
    replay_pass.line = replay_line;
    replay_pass.mshr = replay_index;
    replay_pass.waiter = replay_waiter;
    replay_pass.first = replay_first;
    replay_pass.last = replay_last;
  end

  always_comb begin
    shared_pass = '0;
    shared_pass.kind = PASS_SHARED;
    shared_pass.rmw = shared_rmw;
    shared_pass.prt = shared_prt;
    shared_pass.warp = shared_warp;
    shared_pass.lanes = shared_served;
    shared_pass.last = shared_last;
  end

  // admission keeps room for every beat, miss and flit the passes ahead may need
  assign beats_ahead = BeatCountW'(t_valid) + BeatCountW'(h_valid) + BeatCountW'(d_valid)
      + BeatCountW'(r_valid) + beat_count + retry_count;
  assign loads_ahead = FreeW'(takes_mshr(
      t_valid, t_pass.kind
  )) + FreeW'(takes_mshr(
      h_valid, h_pass.kind
  )) + FreeW'(takes_mshr(
      d_valid, d_pass.kind
  ));
  assign pushes_ahead = SendFreeW'(takes_flit(
      t_valid, t_pass.kind
  )) + SendFreeW'(takes_flit(
      h_valid, h_pass.kind
  ));
  assign mshr_room = mshr_free_count > loads_ahead;
  assign send_room = send_free > pushes_ahead;

  // a read-modify-write pass writes its banks from R, so the slot behind it stays empty
  assign room = beats_ahead < BeatCountW'(BeatDepth) && !(t_valid && t_pass.rmw) && !sweeping;

  assign lreq_global = lreq.space == RVM_SPACE_GLOBAL;

  always_comb begin
    admit_retry  = 1'b0;
    admit_replay = 1'b0;
    admit_shared = 1'b0;
    admit_lreq   = 1'b0;
    if (room) begin
      if (retry_valid) begin
        admit_retry = mshr_room && send_room;
      end else if (replay_valid) begin
        admit_replay = 1'b1;
      end else if (shared_pass_valid) begin
        admit_shared = 1'b1;
      end else if (lreq_valid && lreq_global) begin
        case (lreq_pass.kind)
          PASS_LOAD: admit_lreq = mshr_room && send_room;
          default:   admit_lreq = send_room;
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
    if (admit_retry) next_pass = retry_head;
    else if (admit_replay) next_pass = replay_pass;
    else if (admit_shared) next_pass = shared_pass;
  end

  assign next_data = admit_lreq ? lreq.data[RVM_LINE_BITS-1:0] : '0;
  assign next_mask = admit_lreq ? lreq.byte_mask : '0;

  // stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
      h_valid <= 1'b0;
      d_valid <= 1'b0;
      r_valid <= 1'b0;
      t_pass <= '0;
      h_pass <= '0;
      d_pass <= '0;
      r_pass <= '0;
      t_data <= '0;
      t_mask <= '0;
      h_data <= '0;
      h_mask <= '0;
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
      h_valid <= t_valid;
      d_valid <= h_valid;
      r_valid <= d_valid;
      if (admit) begin
        t_pass <= next_pass;
        t_data <= next_data;
        t_mask <= next_mask;
      end
      if (t_valid) begin
        h_pass <= t_pass;
        h_data <= t_data;
        h_mask <= t_mask;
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

  // t: tag, waiter and fill buffer reads
  assign tags_used = t_valid && t_pass.kind != PASS_SHARED;
  assign mshr_read_valid = t_valid && t_pass.kind == PASS_FILL;
  assign mshr_read_index = t_pass.mshr;
  assign mshr_read_waiter = t_pass.waiter;

  rvm_l1_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (carve_ways),
      .invalidate      (invalidate),
      .read_valid      (tags_used),
      .read_set        (t_pass.line[SetW-1:0]),
      .set             (h_set),
      .tag             (way_tag),
      .tag_error       (way_tag_error),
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

  // h: compare
  assign h_tags = h_pass.kind != PASS_SHARED;
  assign valid_write = h_valid && h_tags && new_valid != way_valid;
  assign h_set = h_pass.line[SetW-1:0];
  assign h_tag = h_pass.line[RVM_LINE_W-1:SetW];

  for (genvar way = 0; way < Ways; way++) begin : g_way
    assign usable[way] = 3'(way) < carve_ways;
    assign present[way] = usable[way] && way_valid[way] != '0;
    assign bad[way] = present[way] && way_tag_error[way];
    assign match[way] = present[way] && !way_tag_error[way] && way_tag[way] == h_tag;
  end

  always_comb begin
    match_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (match[way]) match_way = WayW'(way);
    end
  end

  assign matched = match != '0;
  assign match_valid = matched ? way_valid[match_way] : '0;
  assign cacheable = carve_ways != '0 && h_pass.scope == RVM_SCOPE_WG
      && h_pass.policy != RVM_POL_UNCACHED;
  assign hit = h_valid && h_pass.kind == PASS_LOAD && cacheable && !h_pass.retry && matched
      && (match_valid & h_pass.sectors) == h_pass.sectors;
  assign resident = match_valid & h_pass.sectors;
  assign extend = h_pass.sectors & ~mshr_open_sectors;

  // h: fill install
  assign install = h_valid && h_pass.kind == PASS_FILL && h_pass.first && !mshr_query_closed
      && mshr_query_failed == '0;
  assign install_way = matched ? match_way : victim;
  assign fill_failed = h_pass.kind == PASS_FILL ? mshr_read_sectors & mshr_query_failed : '0;
  assign mshr_query_index = h_pass.mshr;

  always_comb begin
    new_valid = way_valid;
    for (int way = 0; way < Ways; way++) begin
      if (bad[way]) new_valid[way] = '0;
    end
    case (h_pass.kind)
      PASS_LOAD: if (h_pass.retry && matched) new_valid[match_way] = '0;
      PASS_ATOMIC: if (matched) new_valid[match_way] = match_valid & ~h_pass.sectors;
      PASS_FILL: if (install) new_valid[install_way] = match_valid | mshr_query_sectors;
      default: ;
    endcase
  end

  assign tag_write = install && !matched;
  assign tag_write_way = install_way;
  assign touch = install || (hit && h_pass.policy == RVM_POL_NORMAL);
  assign touch_way = install ? install_way : match_way;
  assign touch_last = install && mshr_query_stream;

  // h: miss handling
  always_comb begin
    mshr_alloc = 1'b0;
    mshr_alloc_closed = !cacheable;
    mshr_alloc_stream = h_pass.policy == RVM_POL_STREAM;
    mshr_alloc_sectors = h_pass.sectors;
    mshr_merge = 1'b0;
    mshr_merge_sectors = extend;
    mshr_close_line = 1'b0;
    mshr_close_open = 1'b0;
    mshr_release = 1'b0;
    send_valid = 1'b0;
    send_kind = RVM_REQ_READ;
    send_id = RVM_FLIT_ID_W'(mshr_free_index);
    send_sectors = h_pass.sectors;
    if (h_valid) begin
      case (h_pass.kind)
        PASS_LOAD: begin
          if (!hit) begin
            if (cacheable && mshr_open_valid && !mshr_open_full) begin
              mshr_merge = 1'b1;
              send_valid = extend != '0;
              send_id = RVM_FLIT_ID_W'(mshr_open_index);
              send_sectors = extend;
            end else begin
              mshr_close_open = cacheable && mshr_open_valid;
              mshr_alloc = 1'b1;
              send_valid = 1'b1;
            end
          end
        end
        PASS_STORE: begin
          mshr_close_line = 1'b1;
          send_valid = 1'b1;
          send_kind = RVM_REQ_WRITE;
        end
        PASS_ATOMIC: begin
          mshr_close_line = 1'b1;
          send_valid = 1'b1;
          send_kind = RVM_REQ_ATOMIC;
        end
        PASS_FILL: mshr_release = h_pass.last;
        default:   ;
      endcase
    end
  end

  assign mshr_lookup_line = h_pass.line;
  assign mshr_release_index = h_pass.mshr;
  assign mshr_waiter_prt = h_pass.prt;
  assign mshr_waiter_lanes = h_pass.lanes;
  assign mshr_waiter_sectors = h_pass.sectors;

  assign send_line = h_pass.line;
  assign send_warp = h_pass.warp;
  assign send_scope = h_pass.scope;
  assign send_policy = h_pass.policy;
  assign send_sys_shared = h_pass.sys_shared;
  assign send_amo = h_pass.amo;
  assign send_wide = h_pass.size == RVM_SIZE_8;
  assign send_amo_valid = h_pass.amo_valid;
  assign send_amo_word = h_pass.amo_word;
  assign send_amo_lane = h_pass.amo_lane;
  assign send_prt = h_pass.prt;
  assign send_lanes = h_pass.lanes;
  assign send_byte_mask = h_mask;
  assign send_data = h_data;

  // h: bank plan for D
  always_comb begin
    h_out = h_pass;
    h_out_data = h_data;
    if (h_pass.kind == PASS_FILL) begin
      h_out.prt = mshr_read_prt;
      h_out.lanes = mshr_read_lanes;
      h_out.sectors = mshr_read_sectors;
      h_out_data = mshr_read_line;
    end
  end

  always_comb begin
    h_plan = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      h_plan.row[bank] = {(hit || h_pass.kind == PASS_STORE) ? match_way : install_way, h_set};
      h_plan.data[bank] = h_out_data[32*bank+:32];
      h_plan.byte_enable[bank] = 4'hf;
    end
    if (h_valid) begin
      case (h_pass.kind)
        PASS_LOAD: h_plan.enable = hit ? '1 : '0;
        PASS_STORE: begin
          for (int bank = 0; bank < Banks; bank++) begin
            h_plan.byte_enable[bank] = h_mask[4*bank+:4];
            h_plan.enable[bank] = resident[bank/WordsPerSector] && h_mask[4*bank+:4] != '0;
            h_plan.write[bank] = h_plan.enable[bank] && !h_pass.rmw;
          end
        end
        PASS_FILL: begin
          for (int bank = 0; bank < Banks; bank++) begin
            h_plan.enable[bank] = install && mshr_query_sectors[bank/WordsPerSector];
            h_plan.write[bank]  = h_plan.enable[bank];
          end
        end
        PASS_SHARED: h_plan = shared_plan;
        default: ;
      endcase
    end
  end

  // shared rows are zeroed after a carve-out change, because a partial store merging into a word
  // with random parity would poison the bytes it wrote
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carve_seen <= 3'(Ways);
      sweeping   <= 1'b0;
      sweep_row  <= '0;
    end else if (carve_ways != carve_seen) begin
      carve_seen <= carve_ways;
      sweeping   <= carve_ways < 3'(Ways);
      sweep_row  <= RowW'(carve_ways) << SetW;
    end else if (sweeping) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == RowW'(Ways * CFG.l1_sets - 1)) sweeping <= 1'b0;
    end
  end

  // d: bank access, and the merge write of a read-modify-write pass from R
  assign merge_write = r_valid && r_pass.rmw;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int half = 0; half < 2; half++) begin
        logic [1:0] bytes;
        bytes = r_plan.byte_enable[bank][2*half+:2];
        merge_poison[bank][half] = bank_read_error[bank][half] && bytes != 2'b11;
      end
      for (int index = 0; index < 4; index++) begin
        merge_data[bank][8*index+:8] = r_plan.byte_enable[bank][index]
            ? r_plan.data[bank][8*index+:8] : bank_read_data[bank][8*index+:8];
      end
    end
  end

  always_comb begin
    if (merge_write) begin
      bank_enable = r_plan.enable;
      bank_write = r_plan.enable;
      bank_row = r_plan.row;
      bank_write_data = merge_data;
      bank_poison = merge_poison;
    end else if (sweeping) begin
      bank_enable = '1;
      bank_write = '1;
      bank_row = {Banks{sweep_row}};
      bank_write_data = '0;
      bank_poison = '0;
    end else begin
      bank_enable = d_valid ? d_plan.enable : '0;
      bank_write = d_plan.write;
      bank_row = d_plan.row;
      bank_write_data = d_plan.data;
      bank_poison = '0;
    end
  end

  rvm_l1_banks #(
      .CFG(CFG)
  ) u_banks (
      .clk         (clk),
      .enable      (bank_enable),
      .write       (bank_write),
      .row         (bank_row),
      .write_data  (bank_write_data),
      .write_poison(bank_poison),
      .read_data   (bank_read_data),
      .read_error  (bank_read_error)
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
      .plan_served     (h_pass.lanes),
      .plan_enable     (shared_enable),
      .plan_row        (shared_row),
      .plan_data       (shared_write_data),
      .plan_byte_enable(shared_byte_enable),
      .gather_valid    (r_valid && r_pass.kind == PASS_SHARED),
      .gather_served   (r_pass.lanes),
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

  // r: parity check, beat out, retry of a hit that read a bad word
  always_comb begin
    r_parity = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (r_pass.sectors[bank/WordsPerSector] && bank_read_error[bank] != '0) r_parity = 1'b1;
    end
  end

  always_comb begin
    r_beat = 1'b0;
    r_beat_data = '0;
    r_beat_data.prt = r_pass.prt;
    r_beat_data.lanes = r_pass.lanes;
    r_beat_data.kind = RVM_BEAT_LINE;
    if (r_valid) begin
      case (r_pass.kind)
        PASS_LOAD: begin
          r_beat = r_hit && !r_parity;
          r_beat_data.data[RVM_LINE_BITS-1:0] = bank_read_data;
        end
        PASS_FILL: begin
          r_beat = 1'b1;
          r_beat_data.data[RVM_LINE_BITS-1:0] = r_data;
          r_beat_data.sector_err = r_failed;
        end
        PASS_SHARED: begin
          r_beat = r_pass.last;
          r_beat_data.kind = RVM_BEAT_SHARED;
          r_beat_data.prt = shared_prt;
          r_beat_data.lanes = shared_lanes;
          r_beat_data.lane_err = shared_err;
          r_beat_data.data = shared_data;
        end
        default: ;
      endcase
    end
  end

  assign beat_push = r_beat;

  rvm_fifo #(
      .T    (rvm_l1_beat_t),
      .DEPTH(BeatDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_push),
      .push_ready(beat_push_ready),
      .push_data (r_beat_data),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .pop_data  (beat),
      .count     (beat_count)
  );

  assign retry_push = r_valid && r_pass.kind == PASS_LOAD && r_hit && r_parity;

  always_comb begin
    retry_pass = r_pass;
    retry_pass.retry = 1'b1;
  end

  rvm_fifo #(
      .T    (pass_t),
      .DEPTH(BeatDepth)
  ) u_retry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retry_push),
      .push_ready(retry_room),
      .push_data (retry_pass),
      .pop_valid (retry_valid),
      .pop_ready (admit_retry),
      .pop_data  (retry_head),
      .count     (retry_count)
  );

  // error records
  assign tag_err_push = h_valid && h_tags && bad != '0;

  always_comb begin
    tag_err = '0;
    tag_err.event_type = RVM_EV_L1_PARITY;
    tag_err.unit = RVM_UNIT_L1;
    tag_err.index = sm_id;
    tag_err.warp_valid = h_pass.kind != PASS_FILL;
    tag_err.warp = h_pass.warp;
    tag_err.addr = {h_pass.line, 7'd0};
    tag_err.syndrome = 8'(bad);
  end

  assign data_err_push = retry_push
      || (r_valid && r_pass.kind == PASS_SHARED && r_pass.last && shared_parity);

  always_comb begin
    data_err = '0;
    data_err.unit = RVM_UNIT_L1;
    data_err.index = sm_id;
    data_err.warp_valid = 1'b1;
    data_err.warp = r_pass.warp;
    if (r_pass.kind == PASS_SHARED) begin
      data_err.event_type = RVM_EV_SHM_PARITY;
      data_err.addr = '0;
      data_err.syndrome = 8'(r_plan.row[0]);
    end else begin
      data_err.event_type = RVM_EV_L1_PARITY;
      data_err.addr = {r_pass.line, 7'd0};
      data_err.syndrome = 8'(r_plan.row[0] >> SetW) | 8'h80;
    end
  end

  // a parity record that finds its queue full is dropped and not counted
  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(2)
  ) u_tag_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tag_err_push && tag_err_room),
      .push_ready(tag_err_room),
      .push_data (tag_err),
      .pop_valid (tag_err_valid),
      .pop_ready (tag_err_ready),
      .pop_data  (tag_err_head),
      .count     (tag_err_count)
  );

  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(2)
  ) u_data_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_err_push && data_err_room),
      .push_ready(data_err_room),
      .push_data (data_err),
      .pop_valid (data_err_valid),
      .pop_ready (data_err_ready),
      .pop_data  (data_err_head),
      .count     (data_err_count)
  );

  assign err_valid = tag_err_valid || data_err_valid;
  assign err = data_err_valid ? data_err_head : tag_err_head;
  assign data_err_ready = err_ready && data_err_valid;
  assign tag_err_ready = err_ready && !data_err_valid;

  assign idle = !t_valid && !h_valid && !d_valid && !r_valid && beat_count == '0
      && retry_count == '0 && !shared_busy && tag_err_count == '0 && data_err_count == '0
      && !sweeping;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready)
  else $error("rvm_l1_pipe: beat queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_room)
  else $error("rvm_l1_pipe: retry queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> mshr_free_valid)
  else $error("rvm_l1_pipe: miss without a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> send_free != '0)
  else $error("rvm_l1_pipe: flit queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) merge_write |-> r_plan.write == '0)
  else $error("rvm_l1_pipe: read-modify-write pass wrote in D");
  assert property (@(posedge clk) disable iff (!rst_n)
                   carve_ways != carve_seen |-> !t_valid && !h_valid && !d_valid && !r_valid)
  else $error("rvm_l1_pipe: carve-out changed under traffic");
  assert property (@(posedge clk) disable iff (!rst_n) merge_write |-> !d_valid)
  else $error("rvm_l1_pipe: bank access under a merge write");
  assert property (@(posedge clk) disable iff (!rst_n) h_valid && h_tags |-> $onehot0(match))
  else $error("rvm_l1_pipe: line resident in two ways");
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid && !lreq_ready |=> lreq_valid)
  else $error("rvm_l1_pipe: line request withdrawn");
`endif

endmodule
