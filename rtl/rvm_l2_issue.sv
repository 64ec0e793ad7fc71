module rvm_l2_issue
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter type         req_flit_t = rvm_req_flit_t,
    parameter int unsigned LOCK_W     = 3,
    parameter int unsigned JOBS       = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // request network, the crossbar holds credits for the input queue
    input  logic      req_valid,
    input  req_flit_t req,
    output logic      req_credit,

    // pass sources
    input logic                                          pipe_ready,
    input logic                                          lock_valid,
    input logic      [                       LOCK_W-1:0] lock_index,
    input logic      [          $clog2(CFG.l2_sets)-1:0] lock_set,
    input rvm_line_t                                     lock_line,
    input rvm_line_t                                     lock_pass_line,
    input logic                                          install_valid,
    input logic      [          $clog2(CFG.l2_sets)-1:0] install_set,
    input logic                                          sweep_valid,
    input logic      [          $clog2(CFG.l2_sets)-1:0] sweep_set,
    input logic                                          maint_valid,
    input logic      [          $clog2(CFG.l2_sets)-1:0] maint_set,
    input logic                                          hold_new,
    input logic                                          replay_valid,
    input req_flit_t                                     replay_flit,
    input logic      [$clog2(CFG.l2_replay_depth+1)-1:0] replay_count,
    input logic                                          replay_chain,
    input logic                                          amo_admit_ok,
    input logic                                          amo_admit_sys_ok,
    input logic                                          amo_bubble,
    input rvm_line_t                                     amo_bubble_line,
    input logic      [                              1:0] amo_bubble_sector,
    input logic                                          scrub_valid,
    input logic                                          scrub_urgent,
    input logic                                          scrub_request_hold,
    input logic      [          $clog2(CFG.l2_sets)-1:0] scrub_set,
    input logic                                          stage_urgent,

    // room in the response job queue and wake-up events for the replay head
    input logic [$clog2(JOBS+1)-1:0] job_count,
    input logic [               1:0] jobs_later,
    input logic                      mshr_released,
    input logic                      wb_released,
    input logic                      lock_released,
    input logic                      install_done,
    input logic                      replay_popped,

    // the pass chosen this cycle
    output logic                           a_lock,
    output logic                           a_install,
    output logic                           a_sweep,
    output logic                           a_maint,
    output logic                           a_scrub,
    output logic                           a_replay,
    output logic                           amo_issue,
    output logic                           amo_issue_pair,
    output logic                           amo_issue_sys,
    output logic                           replay_woken,
    output logic                           tag_read,
    output logic [$clog2(CFG.l2_sets)-1:0] tag_read_set,

    // update stage registers
    output logic                                   t_valid,
    output rvm_l2_pass_e                           t_kind,
    output logic                                   t_replay,
    output req_flit_t                              t_flit,
    output logic         [$clog2(CFG.l2_sets)-1:0] t_set,
    output logic         [             LOCK_W-1:0] t_lock,
    output rvm_line_t                              t_lock_line
);

  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned SliceBits = $clog2(CFG.num_slices);
  localparam int unsigned WakeTimeout = 63;
  localparam int unsigned AmoWindow = 6;
  localparam int unsigned BubbleWait = 32;
  localparam int unsigned BubbleWaitW = $clog2(BubbleWait + 1);

  logic                                    in_valid;
  req_flit_t                               in_flit;
  logic                                    in_push_ready;
  logic                                    job_room;
  logic                                    replay_room;
  logic                                    replay_inflight;
  logic                                    replay_wake;
  logic        [$clog2(WakeTimeout+1)-1:0] wake_timer;
  logic        [            AmoWindow-1:0] amo_recent;
  logic                                    install_inflight;
  int unsigned                             jobs_inflight;
  logic                                    amo_new_ok;
  logic                                    amo_replay_ok;
  logic                                    go;
  logic                                    go_any;
  logic                                    follow_replay;
  logic                                    follow_new;
  logic                                    a_new;
  logic                                    passes_waiting;
  logic        [          BubbleWaitW-1:0] bubble_waited;
  logic                                    bubble_yield;
  logic                                    hold_requests;

  /* verilator lint_off UNUSEDSIGNAL */  // the set is a slice of the line address
  function automatic logic [SetW-1:0] set_of(input rvm_line_t line);
    return line[SliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // input queue
  rvm_fifo #(
      .T    (req_flit_t),
      .DEPTH(CFG.l2_in_depth)
  ) u_input (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid),
      .push_ready(in_push_ready),
      .push_data (req),
      .pop_valid (in_valid),
      .pop_ready (a_new),
      .pop_data  (in_flit),
      /* verilator lint_off PINCONNECTEMPTY */  // the credits already bound the fill level
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit <= 1'b0;
    end else begin
      req_credit <= a_new;
    end
  end

  // arbiter: lock passes, installs, sweeps, replays, new requests, scrubs
  always_comb begin
    jobs_inflight = 32'(t_valid && t_kind == PASS_REQ) + 32'(jobs_later);
  end

  assign job_room = 32'(job_count) + jobs_inflight + 1 <= JOBS;
  assign replay_room = 32'(replay_count) + 32'(t_valid && t_kind == PASS_REQ && !t_replay)
                     < CFG.l2_replay_depth;
  assign replay_inflight = t_valid && t_kind == PASS_REQ && t_replay;

  assign amo_new_ok = in_flit.kind != RVM_REQ_ATOMIC
                    || (amo_admit_ok && (!in_flit.sys_shared || amo_admit_sys_ok));
  assign amo_replay_ok = replay_flit.kind != RVM_REQ_ATOMIC
                       || (amo_admit_ok && (!replay_flit.sys_shared || amo_admit_sys_ok));

  // the data stage slot of an atomic result is open only to an atomic that follows it
  assign follow_replay = replay_flit.kind == RVM_REQ_ATOMIC && !replay_flit.sys_shared
                       && replay_flit.line == amo_bubble_line
                       && replay_flit.sector == amo_bubble_sector;
  assign follow_new = in_flit.kind == RVM_REQ_ATOMIC && !in_flit.sys_shared
                    && in_flit.line == amo_bubble_line && in_flit.sector == amo_bubble_sector;

  // Every atomic closes the issue cycle five later to all but an atomic that follows it, so an
  // unbroken stream of following atomics would keep the other passes out for good. Once one of
  // them has waited BubbleWait such cycles, followers are held until a cycle without a bubble.
  assign passes_waiting = lock_valid || (install_valid && !install_inflight) || sweep_valid
                        || maint_valid || (replay_valid && !follow_replay
                        && (replay_chain || (!replay_inflight && replay_wake)));
  assign bubble_yield = bubble_waited == BubbleWaitW'(BubbleWait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bubble_waited <= '0;
    else if (!amo_bubble) bubble_waited <= '0;
    else if (passes_waiting && !bubble_yield) bubble_waited <= bubble_waited + 1'b1;
  end

  // replays and new requests wait for a stager read that merges have held off long, for a retried
  // urgent scrub read, and for the end of the bubbles once another pass has waited
  assign hold_requests = stage_urgent || scrub_request_hold || (amo_bubble && bubble_yield);

  // an urgent scrub read takes the slot ahead of locks, installs, replays and new requests
  assign go_any = init_done && pipe_ready && !scrub_urgent;
  assign go = go_any && !amo_bubble;
  assign a_lock = go && lock_valid;
  assign a_install = go && !a_lock && install_valid && !install_inflight;
  assign a_sweep = go && !a_lock && !a_install && sweep_valid;
  assign a_maint = go && !a_lock && !a_install && !a_sweep && maint_valid;
  assign a_replay = go_any && (!amo_bubble || follow_replay) && !a_lock && !a_install && !a_sweep
                  && !a_maint && replay_valid && amo_replay_ok && job_room && !hold_requests
                  && (replay_chain || (!replay_inflight && replay_wake));
  assign a_new = go_any && (!amo_bubble || follow_new) && !a_lock && !a_install && !a_sweep
               && !a_maint && !a_replay && in_valid && amo_new_ok && job_room && replay_room
               && !hold_new && !hold_requests;
  assign a_scrub = init_done && pipe_ready && !amo_bubble && !a_lock && !a_install && !a_sweep
                 && !a_maint && !a_replay && !a_new && scrub_valid;

  assign amo_issue = (a_replay && replay_flit.kind == RVM_REQ_ATOMIC)
                   || (a_new && in_flit.kind == RVM_REQ_ATOMIC);
  assign amo_issue_pair = (a_replay ? replay_flit.amo_valid : in_flit.amo_valid) == 2'b11;
  assign amo_issue_sys = a_replay ? replay_flit.sys_shared : in_flit.sys_shared;

  always_comb begin
    tag_read     = a_lock || a_install || a_sweep || a_maint || a_replay || a_new || a_scrub;
    tag_read_set = '0;
    if (a_lock) tag_read_set = lock_set;
    else if (a_install) tag_read_set = install_set;
    else if (a_sweep) tag_read_set = sweep_set;
    else if (a_maint) tag_read_set = maint_set;
    else if (a_replay) tag_read_set = set_of(replay_flit.line);
    else if (a_scrub) tag_read_set = scrub_set;
    else tag_read_set = set_of(in_flit.line);
  end

  // update stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid          <= 1'b0;
      t_kind           <= PASS_REQ;
      t_replay         <= 1'b0;
      t_set            <= '0;
      t_lock           <= '0;
      install_inflight <= 1'b0;
    end else begin
      t_valid  <= tag_read;
      t_replay <= a_replay;
      t_set    <= tag_read_set;
      t_lock   <= lock_index;
      if (a_lock) t_kind <= PASS_LOCK;
      else if (a_install) t_kind <= PASS_INSTALL;
      else if (a_sweep) t_kind <= PASS_SWEEP;
      else if (a_maint) t_kind <= PASS_MAINT;
      else if (a_scrub) t_kind <= PASS_SCRUB;
      else t_kind <= PASS_REQ;
      install_inflight <= a_install;
    end
  end

  always_ff @(posedge clk) begin
    if (a_replay) t_flit <= replay_flit;
    else if (a_new) t_flit <= in_flit;
  end

  // The line of a lock pass is taken at issue, so that the lookups of the update stage start at a
  // register and not at the lock table's select by t_lock. A picked lock keeps its line until its
  // pass is done.
  always_ff @(posedge clk) begin
    if (a_lock) t_lock_line <= lock_line;
  end

  assign replay_woken = replay_wake;

  // replay wake-up on any freed resource
  // A head that went back behind an atomic of its line must be woken when the atomic leaves the
  // line window of the update stage, six cycles after its own update, or it waits for the timer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wake <= 1'b1;
      wake_timer  <= '0;
      amo_recent  <= '0;
    end else begin
      wake_timer <= wake_timer + 1'b1;
      amo_recent <= {amo_recent[AmoWindow-2:0], amo_issue};
      if (a_replay) begin
        replay_wake <= 1'b0;
        wake_timer  <= '0;
      end
      if (mshr_released || wb_released || lock_released || install_done || replay_popped
          || amo_recent[AmoWindow-1] || wake_timer == ($clog2(
              WakeTimeout + 1
          ))'(WakeTimeout)) begin
        replay_wake <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> in_push_ready)
  else $error("rvm_l2_issue: flit arrived without a credit");
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !a_new && !tag_read);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {a_lock, a_install, a_sweep, a_maint, a_replay, a_new, a_scrub}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_urgent && init_done && pipe_ready && !amo_bubble |-> a_scrub)
  else $error("rvm_l2_issue: urgent scrub read not issued");
  assert property (@(posedge clk) disable iff (!rst_n) replay_popped |=> replay_wake)
  else $error("rvm_l2_issue: replay head left waiting after the replay ahead of it left");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_LOCK |-> t_lock_line == lock_pass_line)
  else $error("rvm_l2_issue: lock line taken at issue differs from the lock in the update stage");

  assert property (@(posedge clk) disable iff (!rst_n) amo_bubble && tag_read |-> amo_issue
      && !amo_issue_sys)
  else $error("rvm_l2_issue: a pass other than a following atomic took an atomic result slot");

  // a pass kept out by bubbles gets a free cycle once the followers already issued have passed
  int unsigned bubbles_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bubbles_passed <= 0;
    else if (!amo_bubble || !passes_waiting) bubbles_passed <= 0;
    else bubbles_passed <= bubbles_passed + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) bubbles_passed <= BubbleWait + 5)
  else $error("rvm_l2_issue: a pass waited behind atomic bubbles past the limit");
`endif

endmodule
