module rvm_l2_update
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  type         req_flit_t = rvm_req_flit_t,
    parameter  int unsigned LOCK_W     = 3,
    parameter  int unsigned ENTRY_W    = 39,
    localparam int unsigned SetW       = $clog2(CFG.l2_sets),
    localparam int unsigned WayW       = $clog2(CFG.l2_ways),
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t
) (
    input logic clk,
    input logic rst_n,

    // issue and the update stage
    input  logic         [SetW-1:0] issue_set,
    input  logic                    issue_install,
    input  logic                    t_valid,
    input  rvm_l2_pass_e            t_kind,
    input  logic                    t_replay,
    /* verilator lint_off UNUSEDSIGNAL */  // the flit is passed whole, its routing fields are used elsewhere
    input  req_flit_t               t_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rvm_line_t               t_lock_line,
    output logic         [SetW-1:0] t_set_lock,
    output logic         [SetW-1:0] t_set_amo,
    output logic         [SetW-1:0] t_set_decide,
    output rvm_line_t               t_line,

    // staged install
    input  rvm_line_t                             install_line,
    input  logic                                  install_enable,
    input  logic             [          WayW-1:0] install_way,
    input  logic                                  install_sys,
    input  rvm_sector_mask_t                      install_sectors,
    input  rvm_sector_mask_t                      install_dirty,
    input  rvm_sector_mask_t                      install_poison,
    input  logic             [RVM_LINE_BYTES-1:0] install_failed_bytes,
    input  logic                                  close_sys,
    output logic                                  t_install_enable,
    output logic             [          WayW-1:0] t_install_way,
    output logic                                  t_install_sys,
    output rvm_sector_mask_t                      t_install_sectors,
    output rvm_sector_mask_t                      t_install_dirty,
    output rvm_sector_mask_t                      t_install_poison,
    output logic             [RVM_LINE_BYTES-1:0] t_install_failed_bytes,

    // tag read and write
    input  logic [CFG.l2_ways-1:0]              tag_single,
    input  logic [CFG.l2_ways-1:0]              tag_double,
    input  logic [CFG.l2_ways-1:0][ENTRY_W-1:0] tag_entry_late,
    output logic                                tag_error,
    output logic                                set_write,
    output logic                                set_sys_late,

    // decision
    input  logic                              do_replay,
    input  logic                              do_park,
    input  logic                              t_next_valid,
    input  rvm_l2_data_op_e                   t_next_op,
    input  logic                              t_next_write,
    input  logic                              lock_alloc,
    input  logic                              lock_merge,
    input  logic                              mshr_cmd,
    input  logic                              wb_cmd,
    input  logic                              install_done,
    input  logic                              install_retry,
    input  logic            [CFG.l2_ways-1:0] mshr_reserved,
    input  logic            [CFG.l2_ways-1:0] lock_ways,
    input  logic            [CFG.l2_ways-1:0] amo_ways,
    output logic                              decide_valid,
    output logic            [CFG.l2_ways-1:0] held_ways,
    output logic            [CFG.l2_ways-1:0] scrub_held_ways,

    // replay queue
    input  logic      replay_squash,
    input  logic      replay_behind,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind, system-shared bit and line of the head matter
    input  req_flit_t replay_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      replay_push,
    output logic      replay_pop,
    output logic      replay_chain,
    output logic      replay_head_issued,

    // free entries that the replay head waits for
    input  logic mshr_free,
    input  logic wb_free,
    input  logic lock_free_valid,
    output logic replay_wants_mshr,
    output logic replay_wants_wb,
    output logic replay_wants_lock,

    // lock table
    input  logic                   mshr_released,
    input  logic                   wb_released,
    input  logic             [1:0] lock_pass_sector,
    input  rvm_sector_be_t         lock_pass_mask,
    input  rvm_sector_data_t       lock_pass_data,
    output logic                   lock_pass_valid,
    output logic                   lock_pass_write,
    output logic                   lock_wake,
    output logic                   lock_alloc_valid,
    output logic                   lock_merge_valid,

    // miss handler and write-back buffer commands
    output logic                   mshr_cmd_valid,
    output logic                   mshr_cmd_sys,
    output logic             [1:0] mshr_cmd_write_sector,
    output rvm_sector_be_t         mshr_cmd_write_mask,
    output rvm_sector_data_t       mshr_cmd_write_data,
    output logic                   install_pass_done,
    output logic                   install_pass_retry,
    output logic                   wb_cmd_valid,

    // atomics, sweeps and the scrubber
    output logic amo_dropped,
    output logic amo_update_valid,
    output logic maint_pass,
    output logic scrub_pass,
    output logic scrub_pass_read
);

  localparam int unsigned Ways = CFG.l2_ways;

  rvm_line_t t_install_line;

  // The lock table, the atomic path and the decision compare the update stage's set with copies of
  // their own, because t_set drives many units and reached those compares late. Every copy takes
  // the issued set in every cycle, as t_set does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_set_lock   <= '0;
      t_set_amo    <= '0;
      t_set_decide <= '0;
    end else begin
      t_set_lock   <= issue_set;
      t_set_amo    <= issue_set;
      t_set_decide <= issue_set;
    end
  end

  // the staged install is taken at issue, because the miss handler selects it by a wide index late
  // in the cycle. it does not change while the install pass is in flight, except that a system
  // invalidation in the issue cycle closes a system-shared entry to installing
  always_ff @(posedge clk) begin
    if (issue_install) begin
      t_install_line         <= install_line;
      t_install_enable       <= install_enable && !(close_sys && install_sys);
      t_install_way          <= install_way;
      t_install_sys          <= install_sys;
      t_install_sectors      <= install_sectors;
      t_install_dirty        <= install_dirty;
      t_install_poison       <= install_poison;
      t_install_failed_bytes <= install_failed_bytes;
    end
  end

  // line of the pass
  always_comb begin
    t_line = t_flit.line;
    unique case (t_kind)
      PASS_LOCK:    t_line = t_lock_line;
      PASS_INSTALL: t_line = t_install_line;
      default:      t_line = t_flit.line;
    endcase
  end

  // the decision takes the entries as read, and the syndromes only void a failing pass
  assign tag_error = (tag_single | tag_double) != '0;
  assign set_write = t_valid && !tag_error;

  // the system-shared flag of a set comes from the entries that the tag unit holds for its write,
  // a cycle after the decision
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // only the system-shared and valid bits matter
    entry_t written;
    /* verilator lint_on UNUSEDSIGNAL */
    set_sys_late = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      written      = entry_t'(tag_entry_late[w]);
      set_sys_late = set_sys_late || (written.sys && written.valid != '0);
    end
  end

  // decision inputs
  assign decide_valid = t_valid && !replay_squash;
  assign held_ways = mshr_reserved | lock_ways | amo_ways;
  assign scrub_held_ways = lock_ways | amo_ways;

  // replay queue
  assign replay_push = t_valid && t_kind == PASS_REQ && (do_replay || do_park) && !t_replay;
  assign replay_pop  = t_valid && t_kind == PASS_REQ && !(do_replay || do_park) && t_replay
                     && !replay_squash;
  assign replay_head_issued = t_valid && t_kind == PASS_REQ && t_replay;

  // A head that went back for want of a free miss entry, write-back entry or lock keeps the next
  // one of that kind from new requests until it leaves the queue. A new request in the update stage
  // in the cycle after a release would otherwise take the entry ahead of the woken head every time.
  // The kinds add up over its passes, because a head that needs two kinds finds only one of them
  // free at the pass after either release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wants_mshr <= 1'b0;
      replay_wants_wb   <= 1'b0;
      replay_wants_lock <= 1'b0;
    end else if (replay_head_issued && !replay_squash) begin
      replay_wants_mshr <= do_replay && (replay_wants_mshr || !mshr_free);
      replay_wants_wb   <= do_replay && (replay_wants_wb || !wb_free);
      replay_wants_lock <= do_replay && (replay_wants_lock || !lock_free_valid);
    end
  end

  // an atomic behind the head issues right behind it when both are atomics of one line
  assign replay_chain = replay_behind && t_flit.kind == RVM_REQ_ATOMIC
                      && replay_head.kind == RVM_REQ_ATOMIC && !replay_head.sys_shared
                      && replay_head.line == t_flit.line;

  // lock table
  assign install_pass_done = t_valid && t_kind == PASS_INSTALL && install_done;
  assign install_pass_retry = t_valid && t_kind == PASS_INSTALL && install_retry;
  assign lock_pass_valid = t_valid && t_kind == PASS_LOCK;
  assign lock_pass_write = t_next_valid && t_next_write;
  assign lock_wake = mshr_released || wb_released || install_pass_done;
  assign lock_alloc_valid = t_valid && lock_alloc;
  assign lock_merge_valid = t_valid && lock_merge;

  // commands, a lock pass writes the data that its lock holds
  assign mshr_cmd_valid = t_valid && mshr_cmd;
  assign mshr_cmd_sys = t_kind != PASS_LOCK && t_flit.sys_shared;
  assign mshr_cmd_write_sector = t_kind == PASS_LOCK ? lock_pass_sector : t_flit.sector;
  assign mshr_cmd_write_mask = t_kind == PASS_LOCK ? lock_pass_mask : t_flit.byte_mask;
  assign mshr_cmd_write_data = t_kind == PASS_LOCK ? lock_pass_data : t_flit.data;
  assign wb_cmd_valid = t_valid && wb_cmd;

  // atomics, sweeps and the scrubber
  assign amo_dropped      = t_valid && t_kind == PASS_REQ && t_flit.kind == RVM_REQ_ATOMIC
                          && !(t_next_valid && t_next_op == DOP_ATOMIC);
  assign amo_update_valid = t_next_valid && t_next_op == DOP_ATOMIC;
  assign maint_pass = t_valid && t_kind == PASS_MAINT;
  assign scrub_pass = t_valid && t_kind == PASS_SCRUB;
  assign scrub_pass_read = t_next_valid && t_next_op == DOP_SCRUB;

`ifndef SYNTHESIS
  initial
    assert ($bits(entry_t) == ENTRY_W)
    else $fatal(1, "rvm_l2_update: tag entry width differs from the tag unit's");

  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_INSTALL |-> install_line == t_install_line
      && install_enable == t_install_enable && install_way == t_install_way
      && install_sys == t_install_sys && install_sectors == t_install_sectors
      && install_dirty == t_install_dirty && install_poison == t_install_poison
      && install_failed_bytes == t_install_failed_bytes)
  else $error("rvm_l2_update: staged install changed between its issue and its update stage");
`endif

endmodule
