module rvm_l1_admit
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned SEND_DEPTH = 4,
    parameter int unsigned LOAD_SPARE = 3,
    parameter int unsigned BEAT_DEPTH = 8,
    localparam type pass_t = rvm_l1_pipe_types#(CFG)::pass_t,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters),
    localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1),
    localparam int unsigned SendFreeW = $clog2(SEND_DEPTH + LOAD_SPARE + 2),
    localparam int unsigned BeatCountW = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned HoldCountW = $clog2(SEND_DEPTH + LOAD_SPARE + 1)
) (
    input logic clk,
    input logic rst_n,

    // line requests from the coalescer, and the word of each lane's offset within its sector
    input  logic                                  lreq_valid,
    output logic                                  lreq_ready,
    input  rvm_l1_line_req_t                      lreq,
    input  logic             [RVM_LANES-1:0][2:0] lane_word,

    // completed misses, one pass per waiter
    input  logic                    replay_valid,
    output logic                    replay_ready,
    input  logic      [ IndexW-1:0] replay_index,
    input  rvm_line_t               replay_line,
    input  logic      [WaiterW-1:0] replay_waiter,
    input  logic                    replay_first,
    input  logic                    replay_last,

    // shared memory passes
    input  logic                           shared_pass_valid,
    output logic                           admit_shared,
    output logic                           shared_accept,
    output logic                           shared_accept_store,
    input  logic                           shared_ready,
    input  logic                           shared_busy,
    input  logic                           shared_rmw,
    input  logic           [RVM_PRT_W-1:0] shared_prt,
    input  rvm_warp_t                      shared_warp,
    input  rvm_lane_mask_t                 shared_served,
    input  logic                           shared_last,
    output logic                           shared_gather,
    output logic                           shared_retire,

    // room downstream
    input logic [     FreeW-1:0] mshr_free_count,
    input logic [ SendFreeW-1:0] send_free,
    input logic [HoldCountW-1:0] hold_count,
    input logic                  refetch_owed,
    input logic                  refetch_clear,
    input logic [BeatCountW-1:0] beat_count,
    input logic                  sweeping,
    input logic                  merge_pending,
    input logic                  records_idle,

    // stages
    output logic              admit,
    output pass_t             next_pass,
    input  logic              t_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // heads and bank passes are shared with the access unit
    input  rvm_l1_pass_head_t t_head,
    input  logic              c_valid,
    input  rvm_l1_pass_head_t c_head,
    input  logic              h_valid,
    input  rvm_l1_pass_head_t h_head,
    input  logic              d_valid,
    input  rvm_l1_bank_pass_t d_pass,
    input  logic              d_hit,
    input  logic              r_valid,
    input  rvm_l1_bank_pass_t r_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              r_hit,
    output logic  tags_used,
    output logic  compare_valid,
    output logic  mshr_read_valid,
    output logic  pipe_busy,

    // outcome of H
    input  logic cacheable,
    input  logic hit,
    output logic guarded,
    output logic refetch,

    // parity retries
    input logic retry_push,

    input  logic           parity_event,
    output rvm_l1_events_t events,
    output logic           idle
);

  localparam int unsigned Banks = CFG.l1_banks;
  localparam int unsigned BeatDepth = BEAT_DEPTH;

  // a parity retry keeps the request of its load as R carries it
  typedef rvm_l1_bank_req_t retry_t;

  // admission
  logic                    admit_retry;
  logic                    admit_replay;
  logic                    admit_lreq;
  logic                    lreq_global;
  logic                    room;
  logic                    slot_free;
  logic                    mshr_room;
  logic                    send_room;
  logic                    write_room;
  logic                    refetch_room;
  logic   [ SendFreeW-1:0] send_budget;
  logic   [     FreeW-1:0] loads_ahead;
  logic   [ SendFreeW-1:0] pushes_ahead;
  logic   [ SendFreeW-1:0] loads_undecided;
  logic   [ SendFreeW-1:0] spare_taken;
  logic   [BeatCountW-1:0] beats_ahead;
  logic   [BeatCountW-1:0] retry_count;
  pass_t                   lreq_pass;
  pass_t                   replay_pass;
  pass_t                   shared_pass;
  logic                    partial_word;
  logic                    retry_ahead;
  logic                    sweep_first;

  // retry queue
  logic                    retry_valid;
  logic                    retry_room;
  retry_t                  retry_entry;
  retry_t                  retry_head;
  pass_t                   retry_pass;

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
      lreq_pass.amo_word[slot] = lane_word[lreq.amo_lane[slot]];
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
      t_valid, t_head.kind
  )) + FreeW'(takes_mshr(
      c_valid, c_head.kind
  )) + FreeW'(takes_mshr(
      h_valid, h_head.kind
  )) + FreeW'(takes_mshr(
      d_valid, d_pass.kind
  ));
  assign pushes_ahead = SendFreeW'(takes_flit(
      t_valid, t_head.kind
  )) + SendFreeW'(takes_flit(
      c_valid, c_head.kind
  )) + SendFreeW'(takes_flit(
      h_valid, h_head.kind
  ));
  assign mshr_room = mshr_free_count > loads_ahead;

  // Line requests count against SEND_DEPTH entries over the sender and the hold queue. A load in
  // T, C or H sends a flit only if it misses, so up to LOAD_SPARE such loads are counted against
  // entries of their own, and a store behind a load hit does not wait for the load to reach H.
  // The sender has one entry more than that. A refetch may take it, so it can pass held flits
  // even when they fill the count, as it must for them to move on.
  assign loads_undecided = SendFreeW'(may_hit(
      t_valid, t_head.kind, t_head.retry
  )) + SendFreeW'(may_hit(
      c_valid, c_head.kind, c_head.retry
  )) + SendFreeW'(may_hit(
      h_valid, h_head.kind, h_head.retry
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
  assign slot_free = !(t_valid && t_head.rmw) && !(c_valid && c_head.rmw) && !sweep_first;
  assign room = beats_ahead < BeatCountW'(BeatDepth) && slot_free;

  assign lreq_global = lreq.space == RVM_SPACE_GLOBAL;

  // one retry at a time goes from the queue to H, and only once no held flit older than its load
  // is left to pass
  assign retry_ahead = (t_valid && t_head.retry) || (c_valid && c_head.retry)
      || (h_valid && h_head.retry);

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
  assign shared_accept_store = lreq.op == RVM_OP_STORE;
  assign lreq_ready = lreq_global ? admit_lreq : shared_accept && shared_ready;

  always_comb begin
    next_pass = lreq_pass;
    if (admit_retry) next_pass = retry_pass;
    else if (admit_replay) next_pass = replay_pass;
    else if (admit_shared) next_pass = shared_pass;
  end

  // reads and compares of T and C
  assign tags_used = t_valid && t_head.kind != PASS_SHARED;
  assign compare_valid = c_valid && c_head.kind != PASS_SHARED;
  assign mshr_read_valid = c_valid && c_head.kind == PASS_FILL;
  assign pipe_busy = t_valid || c_valid || h_valid || d_valid || r_valid || merge_pending;

  // a store or atomic decided while a load hit of its line waits for its parity check in D or R, or
  // while a failed load waits for its refetch, is held until that refetch has left, so the refetch
  // reads the line as it was before the write. Every later flit stays behind the held one.
  assign guarded = (h_head.kind == PASS_STORE || h_head.kind == PASS_ATOMIC)
      && ((d_valid && d_pass.kind == PASS_LOAD && d_hit && d_pass.req.line == h_head.line)
          || (r_valid && r_pass.kind == PASS_LOAD && r_hit && r_pass.req.line == h_head.line)
          || refetch_owed);
  assign refetch = h_valid && h_head.kind == PASS_LOAD && h_head.retry;

  // shared memory gather
  assign shared_gather = r_valid && r_pass.kind == PASS_SHARED;
  assign shared_retire = r_valid && r_pass.kind == PASS_SHARED && r_pass.last;

  // retry of a load hit that read a bad word
  assign retry_entry = r_pass.req;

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
  assign events.miss = h_valid && h_head.kind == PASS_LOAD && cacheable && !h_head.retry && !hit;
  assign events.parity = parity_event;

  assign idle = !t_valid && !c_valid && !h_valid && !d_valid && !r_valid && !merge_pending && beat_count == '0
      && retry_count == '0 && hold_count == '0 && !shared_busy && records_idle && !sweeping;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_room)
  else $error("rvm_l1_admit: retry queue overflow");

  // loads between T and H may take the loads' own entries, but every pass there that can still
  // send a flit must find an entry of the sender
  assert property (@(posedge clk) disable iff (!rst_n) pushes_ahead <= send_budget)
  else $error("rvm_l1_admit: a pass between T and H has no sender entry left");
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid && !lreq_ready |=> lreq_valid)
  else $error("rvm_l1_admit: line request withdrawn");
`endif

endmodule
