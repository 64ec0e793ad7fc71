module rvm_l2_slice
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [RVM_SLICE_W-1:0] slice_id,
    output logic                   init_done,

    // request network side, the crossbar holds credits for the input queue
    input  logic      req_valid,
    input  req_flit_t req,
    output logic      req_credit,

    // response network side, the slice holds credits for the crossbar input buffer
    output logic      rsp_valid,
    output rsp_flit_t rsp,
    input  logic      rsp_credit,

    // memory port
    output logic             rd_req_valid,
    input  logic             rd_req_ready,
    output rvm_mem_rd_req_t  rd_req,
    input  logic             rd_rsp_valid,
    input  rvm_mem_rd_rsp_t  rd_rsp,
    output logic             wr_req_valid,
    input  logic             wr_req_ready,
    output rvm_mem_wr_req_t  wr_req,
    output logic             wr_data_valid,
    input  logic             wr_data_ready,
    output rvm_mem_wr_data_t wr_data,
    input  logic             wr_rsp_valid,
    input  rvm_mem_wr_rsp_t  wr_rsp,

    // error records
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SliceBits = $clog2(CFG.num_slices);
  localparam int unsigned TagW = RVM_LINE_W - SetW;
  localparam int unsigned Locks = 8;
  localparam int unsigned LockW = $clog2(Locks);
  localparam int unsigned Jobs = 8;
  localparam int unsigned JobCountW = $clog2(Jobs + 1);
  localparam int unsigned ReplayCountW = $clog2(CFG.l2_replay_depth + 1);
  localparam int unsigned WakeTimeout = 63;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic             sys;
    rvm_sector_mask_t poison;
    rvm_sector_mask_t dirty;
    rvm_sector_mask_t valid;
  } tag_entry_t;

  localparam int unsigned EntryW = $bits(tag_entry_t);

  // everything a pass carries past the update stage
  typedef struct packed {
    rvm_l2_data_op_e            op;
    logic access;
    logic                       write;
    logic [SetW-1:0]            set;
    logic [WayW-1:0]            way;
    rvm_sector_mask_t           sectors;
    rvm_line_t                  line;
    rvm_sector_mask_t           poison;
    logic [LockW-1:0]           lock;
    logic [1:0]                 sector;
    rvm_sector_be_t             byte_mask;
    logic                       job;
    rvm_rsp_kind_e              job_kind;
    logic [RVM_SM_W-1:0]        job_dst;
    logic [RVM_FLIT_ID_W-1:0]   job_id;
    rvm_warp_t                  job_warp;
    rvm_sector_mask_t           job_sectors;
    rvm_err_e [RVM_SECTORS-1:0] job_status;
    logic                       wb_line;
    logic                       wb_from_install;
    logic [RVM_L2_WB_W-1:0]     wb_index;
    rvm_sector_mask_t           wb_sectors;
    logic                       forward;
    logic [RVM_L2_WB_W-1:0]     forward_wb;
    logic [RVM_L2_MSHR_W-1:0]   forward_mshr;
    rvm_amo_e                   amo;
    logic                       amo_wide;
    logic [1:0]                 amo_valid;
    logic [1:0][2:0]            amo_word;
  } stage_t;

  // address split
  /* verilator lint_off UNUSEDSIGNAL */  // the set is a slice of the line address
  function automatic logic [SetW-1:0] set_of(input rvm_line_t line);
    return line[SliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */





  // input queue
  logic      in_valid;
  req_flit_t in_flit;
  logic      in_pop;
  logic      in_push_ready;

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
      .pop_ready (in_pop),
      .pop_data  (in_flit),
      /* verilator lint_off PINCONNECTEMPTY */  // the credits already bound the fill level
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit <= 1'b0;
    end else begin
      req_credit <= in_pop;
    end
  end

  // pipeline registers
  logic                                           t_valid;
  rvm_l2_pass_e                                   t_kind;
  logic                                           t_replay;
  req_flit_t                                      t_flit;
  logic             [       SetW-1:0]             t_set;
  logic             [      LockW-1:0]             t_lock;
  stage_t                                         t_next;
  logic                                           t_next_valid;
  rvm_sector_data_t [RVM_SECTORS-1:0]             t_write_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the array access fields are used one stage earlier
  stage_t                                         r_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           r_valid;

  // units
  logic                                           tag_read;
  logic             [       SetW-1:0]             tag_read_set;
  logic             [       Ways-1:0][EntryW-1:0] tag_entry_raw;
  logic             [       Ways-1:0]             tag_single;
  logic             [       Ways-1:0]             tag_double;
  logic             [       Ways-1:0][       7:0] tag_syndrome;
  logic             [       Ways-2:0]             tag_lru;
  logic                                           tag_write;
  logic             [       Ways-1:0][EntryW-1:0] tag_write_entry;
  logic                                           lru_write;
  logic             [       Ways-2:0]             lru_new;

  rvm_l2_tag #(
      .CFG    (CFG),
      .ENTRY_W(EntryW)
  ) u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .read_valid     (tag_read),
      .read_set       (tag_read_set),
      .entry          (tag_entry_raw),
      .single_error   (tag_single),
      .double_error   (tag_double),
      .syndrome       (tag_syndrome),
      .lru            (tag_lru),
      .write_valid    (tag_write),
      .write_set      (t_set),
      .write_entry    (tag_write_entry),
      .lru_write_valid(lru_write),
      .lru_write      (lru_new)
  );

  stage_t                                  d_stage;
  logic                                    d_valid;
  rvm_sector_data_t [RVM_SECTORS-1:0]      d_write_data;
  rvm_sector_data_t [RVM_SECTORS-1:0]      array_read;
  logic             [RVM_SECTORS-1:0]      array_single;
  logic             [RVM_SECTORS-1:0]      array_double;
  logic             [RVM_SECTORS-1:0][7:0] array_syndrome;

  logic                                    array_valid;
  logic                                    array_write;
  logic             [       SetW-1:0]      array_set;
  logic             [       WayW-1:0]      array_way;
  rvm_sector_mask_t                        array_sectors;
  rvm_sector_data_t [RVM_SECTORS-1:0]      array_write_data;

  rvm_l2_data #(
      .CFG(CFG)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .access_valid  (array_valid),
      .access_write  (array_write),
      .access_set    (array_set),
      .access_way    (array_way),
      .access_sectors(array_sectors),
      .write_data    (array_write_data),
      .read_data     (array_read),
      .single_error  (array_single),
      .double_error  (array_double),
      .syndrome      (array_syndrome)
  );

  // miss handler
  logic                                              mshr_match;
  logic               [ RVM_L2_MSHR_W-1:0]           mshr_match_index;
  logic                                              mshr_match_open;
  logic                                              mshr_match_install;
  logic                                              mshr_match_sys;
  logic                                              mshr_match_full;
  rvm_sector_mask_t                                  mshr_match_readers;
  logic                                              mshr_free;
  logic               [ RVM_L2_MSHR_W-1:0]           mshr_free_index;
  logic               [          Ways-1:0]           mshr_reserved;
  logic                                              mshr_sys_pending;
  logic                                              mshr_cmd;
  logic                                              mshr_cmd_alloc;
  logic               [ RVM_L2_MSHR_W-1:0]           mshr_cmd_index;
  logic               [          WayW-1:0]           mshr_cmd_way;
  logic                                              mshr_cmd_install;
  rvm_sector_mask_t                                  mshr_cmd_need;
  logic                                              mshr_cmd_waiter;
  rvm_sector_mask_t                                  mshr_cmd_waiter_sectors;
  logic                                              mshr_cmd_write;
  logic                                              mshr_close_sys;
  logic                                              install_valid;
  logic                                              install_issue;
  logic                                              install_done;
  logic                                              install_retry;
  rvm_line_t                                         install_line;
  logic               [          SetW-1:0]           install_set;
  logic               [          WayW-1:0]           install_way;
  logic                                              install_enable;
  logic                                              install_sys;
  rvm_sector_mask_t                                  install_sectors;
  rvm_sector_mask_t                                  install_dirty;
  rvm_sector_mask_t                                  install_poison;
  logic               [RVM_LINE_BYTES-1:0]           install_failed_bytes;
  rvm_sector_data_t   [   RVM_SECTORS-1:0]           install_data;
  logic                                              fill_valid;
  logic                                              fill_ready;
  logic               [      RVM_SM_W-1:0]           fill_dst;
  logic               [ RVM_FLIT_ID_W-1:0]           fill_id;
  logic               [               1:0]           fill_sector;
  rvm_err_e                                          fill_status;
  rvm_sector_data_t                                  fill_data;
  logic                                              mshr_err_valid;
  rvm_err_rec_t                                      mshr_err;
  logic                                              mshr_released;

  // write-back buffer
  logic                                              wb_match;
  logic               [   RVM_L2_WB_W-1:0]           wb_match_index;
  logic                                              wb_match_open;
  rvm_line_t                                         victim_line;
  logic                                              wb_victim_match;
  logic               [RVM_LINE_BYTES-1:0]           wb_match_mask;
  rvm_sector_mask_t                                  wb_match_poison;
  rvm_sector_data_t   [   RVM_SECTORS-1:0]           wb_forward_data;
  logic                                              mshr_cmd_forward;
  logic                                              wb_free;
  logic               [   RVM_L2_WB_W-1:0]           wb_free_index;
  logic                                              wb_cmd;
  logic                                              wb_cmd_alloc;
  logic               [   RVM_L2_WB_W-1:0]           wb_cmd_index;
  rvm_line_t                                         wb_cmd_line;
  logic               [RVM_LINE_BYTES-1:0]           wb_cmd_line_mask;
  logic                                              wb_cmd_write;
  logic                                              wb_cmd_poison;
  logic                                              wb_cmd_ack;
  logic                                              wb_cmd_ack_error;
  logic                                              wb_line_valid;
  logic               [   RVM_L2_WB_W-1:0]           wb_line_index;
  rvm_sector_data_t   [   RVM_SECTORS-1:0]           wb_line_data;
  rvm_sector_mask_t                                  wb_line_poison;
  logic                                              ack_valid;
  logic                                              ack_ready;
  logic               [      RVM_SM_W-1:0]           ack_dst;
  rvm_warp_t                                         ack_warp;
  rvm_err_e                                          ack_status;
  logic                                              wb_err_valid;
  rvm_err_rec_t                                      wb_err;
  logic                                              wb_released;

  // replay queue and response sender
  logic                                              replay_push;
  logic                                              replay_pop;
  logic                                              replay_head_valid;
  req_flit_t                                         replay_head;
  logic               [  ReplayCountW-1:0]           replay_count;
  logic                                              replay_hit;
  logic                                              job_valid;
  rvm_err_e           [   RVM_SECTORS-1:0]           job_status;
  logic               [     JobCountW-1:0]           job_count;
  logic               [   CFG.num_sms-1:0]           sysinv_pending;
  logic               [   CFG.num_sms-1:0]           sysinv_sent;

  // lock table for read-modify-writes and corrections
  rvm_l2_lock_state_e [         Locks-1:0]           lock_state;
  rvm_line_t          [         Locks-1:0]           lock_line;
  logic               [         Locks-1:0][SetW-1:0] lock_set;
  logic               [         Locks-1:0][WayW-1:0] lock_way;
  logic               [         Locks-1:0][     1:0] lock_sector;
  rvm_sector_data_t   [         Locks-1:0]           lock_data;
  logic               [         Locks-1:0]           lock_poison;
  logic               [         Locks-1:0]           lock_dirty;
  logic               [         Locks-1:0]           lock_allocate;
  logic               [         Locks-1:0]           lock_fix;
  logic                                              lock_free_valid;
  logic               [         LockW-1:0]           lock_free_index;
  logic                                              lock_pick_valid;
  logic               [         LockW-1:0]           lock_pick;
  logic                                              lock_line_hit;
  logic               [          Ways-1:0]           lock_ways;
  logic                                              lock_released;

  always_comb begin
    lock_free_valid = 1'b0;
    lock_free_index = '0;
    lock_pick_valid = 1'b0;
    lock_pick       = '0;
    lock_line_hit   = 1'b0;
    lock_ways       = '0;
    for (int i = Locks - 1; i >= 0; i--) begin
      if (lock_state[i] == LOCK_FREE) begin
        lock_free_valid = 1'b1;
        lock_free_index = LockW'(i);
      end
      if (lock_state[i] == LOCK_ISSUE_READ || lock_state[i] == LOCK_WRITE_READY) begin
        lock_pick_valid = 1'b1;
        lock_pick       = LockW'(i);
      end
    end
    for (int i = 0; i < Locks; i++) begin
      if (lock_state[i] != LOCK_FREE && lock_line[i] == t_flit.line) lock_line_hit = 1'b1;
      if (lock_state[i] != LOCK_FREE && lock_set[i] == t_set) lock_ways[lock_way[i]] = 1'b1;
    end
  end

  // atomics: an op reads its sector in the data stage and is presented to the unit one cycle
  // later, so the unit forwards over a window of one cycle
  localparam int unsigned AmoWindow = 1;
  localparam int unsigned AmoSlots = 8;
  localparam int unsigned AmoHistory = 6;
  localparam int unsigned AmoCountW = $clog2(AmoSlots + 1);

  typedef struct packed {
    logic [RVM_SM_W-1:0]      src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_warp_t                warp;
    logic [1:0][63:0]         old_value;
    logic                     poison;
  } amo_response_t;

  logic                                                     amo_op_valid;
  rvm_l2_amo_op_t                                           amo_op;
  logic                                                     amo_result_valid;
  rvm_l2_amo_result_t                                       amo_result;
  logic               [                      3:0]           amo_busy_valid;
  rvm_l2_amo_key_t                                          amo_busy_key     [4];
  logic               [           AmoHistory-1:0]           amo_recent;
  rvm_line_t          [           AmoHistory-1:0]           amo_recent_line;
  logic               [           AmoHistory-1:0][SetW-1:0] amo_recent_set;
  logic               [           AmoHistory-1:0][WayW-1:0] amo_recent_way;
  logic                                                     amo_line_hit;
  logic               [                 Ways-1:0]           amo_ways;
  logic               [                      4:0]           amo_bubble;
  logic                                                     amo_pair_block;
  logic               [            AmoCountW-1:0]           amo_outstanding;
  logic                                                     amo_issue;
  logic                                                     amo_dropped;
  logic                                                     amo_rsp_valid;
  logic                                                     amo_rsp_ready;
  amo_response_t                                            amo_rsp;
  logic                                                     amo_push_ready;
  logic                                                     amo_new_ok;
  logic                                                     amo_replay_ok;

  // system invalidation sweep
  logic                                                     sweep_active;
  logic               [                 SetW-1:0]           sweep_issue_set;
  logic                                                     sweep_issue_done;
  logic               [          CFG.num_sms-1:0]           sweep_current;
  logic               [          CFG.num_sms-1:0]           sweep_next;
  logic               [                 Sets-1:0]           set_has_sys;

  // arbiter: lock passes, installs, sweeps, replays, new requests
  logic                                                     a_lock;
  logic                                                     pipe_go;
  logic               [                      3:0]           record_room;
  logic                                                     a_install;
  logic                                                     a_sweep;
  logic                                                     a_replay;
  logic                                                     a_new;
  logic                                                     job_room;
  logic                                                     replay_room;
  logic                                                     replay_inflight;
  logic                                                     replay_wake;
  logic               [$clog2(WakeTimeout+1)-1:0]           wake_timer;
  logic                                                     install_inflight;
  int unsigned                                              jobs_inflight;

  always_comb begin
    jobs_inflight = 32'(t_valid && t_kind == PASS_REQ) + 32'(d_valid && d_stage.job)
                  + 32'(r_valid && r_stage.job);
  end

  assign job_room = 32'(job_count) + jobs_inflight + 1 <= Jobs;
  assign replay_room = 32'(replay_count) + 32'(t_valid && t_kind == PASS_REQ && !t_replay)
                     < CFG.l2_replay_depth;
  assign replay_inflight = t_valid && t_kind == PASS_REQ && t_replay;

  // the result of an atomic takes the data stage of the pass issued five cycles after it
  assign pipe_go = init_done && record_room[0] && record_room[1] && !amo_bubble[0];
  assign amo_new_ok = in_flit.kind != RVM_REQ_ATOMIC
                    || (!amo_pair_block && 32'(amo_outstanding) < AmoSlots);
  assign amo_replay_ok = replay_head.kind != RVM_REQ_ATOMIC
                       || (!amo_pair_block && 32'(amo_outstanding) < AmoSlots);
  assign a_lock = pipe_go && lock_pick_valid;
  assign a_install = pipe_go && !a_lock && install_valid && !install_inflight;
  assign a_sweep = pipe_go && !a_lock && !a_install && sweep_active && !sweep_issue_done;
  assign a_replay = pipe_go && !a_lock && !a_install && !a_sweep && replay_head_valid && amo_replay_ok
                  && !replay_inflight && replay_wake && job_room;
  assign a_new = pipe_go && !a_lock && !a_install && !a_sweep && !a_replay && in_valid && amo_new_ok
               && job_room && replay_room;
  assign in_pop = a_new;
  assign install_issue = a_install;

  always_comb begin
    tag_read     = a_lock || a_install || a_sweep || a_replay || a_new;
    tag_read_set = '0;
    if (a_lock) tag_read_set = lock_set[lock_pick];
    else if (a_install) tag_read_set = install_set;
    else if (a_sweep) tag_read_set = sweep_issue_set;
    else if (a_replay) tag_read_set = set_of(replay_head.line);
    else tag_read_set = set_of(in_flit.line);
  end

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
      t_lock   <= lock_pick;
      if (a_lock) t_kind <= PASS_LOCK;
      else if (a_install) t_kind <= PASS_INSTALL;
      else if (a_sweep) t_kind <= PASS_SWEEP;
      else t_kind <= PASS_REQ;
      install_inflight <= a_install;
    end
  end

  always_ff @(posedge clk) begin
    if (a_replay) t_flit <= replay_head;
    else if (a_new) t_flit <= in_flit;
  end

  // update stage
  tag_entry_t [Ways-1:0] entry;
  tag_entry_t [Ways-1:0] next_entry;
  rvm_line_t             t_line;
  logic                  tag_error;
  logic                  do_replay;
  logic                  do_park;
  logic                  lock_retry;
  logic                  lock_alloc;
  logic                  lock_alloc_fix;
  logic                  lock_alloc_allocate;
  logic                  lock_alloc_dirty;
  logic                  lock_alloc_ready;
  logic       [     1:0] lock_alloc_sector;
  logic       [WayW-1:0] lock_alloc_way;
  logic                  lock_done;
  logic                  sysinv_start;
  logic                  sysinv_queue;
  logic                  sysinv_now;
  logic                  sweep_finish;

  always_comb begin
    t_line = t_flit.line;
    unique case (t_kind)
      PASS_LOCK:    t_line = lock_line[t_lock];
      PASS_INSTALL: t_line = install_line;
      default:      t_line = t_flit.line;
    endcase
  end

  always_comb begin
    // an entry with an uncorrectable error is dropped and the access proceeds as a miss
    for (int w = 0; w < Ways; w++) begin
      entry[w] = tag_double[w] ? '0 : tag_entry_t'(tag_entry_raw[w]);
    end
    tag_error = (tag_single | tag_double) != '0;
  end

  // a line stays busy from the update stage of its atomic until the result is in the array
  always_comb begin
    amo_line_hit = 1'b0;
    amo_ways     = '0;
    for (int i = 0; i < AmoHistory; i++) begin
      if (amo_recent[i] && amo_recent_line[i] == t_line) amo_line_hit = 1'b1;
      if (amo_recent[i] && amo_recent_set[i] == t_set) amo_ways[amo_recent_way[i]] = 1'b1;
    end
  end

  // decisions of the update stage
  rvm_l2_decide #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .entry_t   (tag_entry_t),
      .stage_t   (stage_t),
      .LOCK_W    (LockW)
  ) u_decide (
      .t_valid                (t_valid),
      .t_kind                 (t_kind),
      .t_replay               (t_replay),
      .t_flit                 (t_flit),
      .t_set                  (t_set),
      .t_line                 (t_line),
      .t_lock                 (t_lock),
      .entry                  (entry),
      .lru                    (tag_lru),
      .lock_line_hit          (lock_line_hit),
      .amo_line_hit           (amo_line_hit),
      .replay_hit             (replay_hit),
      .held_ways              (mshr_reserved | lock_ways | amo_ways),
      .mshr_match             (mshr_match),
      .mshr_match_index       (mshr_match_index),
      .mshr_match_open        (mshr_match_open),
      .mshr_match_install     (mshr_match_install),
      .mshr_match_sys         (mshr_match_sys),
      .mshr_match_full        (mshr_match_full),
      .mshr_match_readers     (mshr_match_readers),
      .mshr_free              (mshr_free),
      .mshr_free_index        (mshr_free_index),
      .wb_match               (wb_match),
      .wb_match_index         (wb_match_index),
      .wb_match_open          (wb_match_open),
      .wb_free                (wb_free),
      .wb_free_index          (wb_free_index),
      .wb_match_mask          (wb_match_mask),
      .wb_victim_match        (wb_victim_match),
      .victim_line            (victim_line),
      .lock_free_valid        (lock_free_valid),
      .lock_free_index        (lock_free_index),
      .lock_reading           (lock_state[t_lock] == LOCK_READING),
      .lock_way               (lock_way[t_lock]),
      .lock_sector            (lock_sector[t_lock]),
      .lock_allocate          (lock_allocate[t_lock]),
      .lock_fix               (lock_fix[t_lock]),
      .lock_dirty             (lock_dirty[t_lock]),
      .lock_poison            (lock_poison[t_lock]),
      .lock_data              (lock_data[t_lock]),
      .install_enable         (install_enable),
      .install_failed_bytes   (install_failed_bytes),
      .install_way            (install_way),
      .install_sys            (install_sys),
      .install_sectors        (install_sectors),
      .install_dirty          (install_dirty),
      .install_poison         (install_poison),
      .install_data           (install_data),
      .sweep_active           (sweep_active),
      .sys_present            (set_has_sys != '0),
      .mshr_sys_pending       (mshr_sys_pending),
      .next_entry             (next_entry),
      .lru_new                (lru_new),
      .lru_write              (lru_write),
      .do_replay              (do_replay),
      .do_park                (do_park),
      .t_next_valid           (t_next_valid),
      .t_next                 (t_next),
      .t_write_data           (t_write_data),
      .mshr_cmd               (mshr_cmd),
      .mshr_cmd_alloc         (mshr_cmd_alloc),
      .mshr_cmd_index         (mshr_cmd_index),
      .mshr_cmd_way           (mshr_cmd_way),
      .mshr_cmd_install       (mshr_cmd_install),
      .mshr_cmd_need          (mshr_cmd_need),
      .mshr_cmd_waiter        (mshr_cmd_waiter),
      .mshr_cmd_waiter_sectors(mshr_cmd_waiter_sectors),
      .mshr_cmd_write         (mshr_cmd_write),
      .mshr_cmd_forward       (mshr_cmd_forward),
      .wb_cmd                 (wb_cmd),
      .wb_cmd_alloc           (wb_cmd_alloc),
      .wb_cmd_index           (wb_cmd_index),
      .wb_cmd_line            (wb_cmd_line),
      .wb_cmd_line_mask       (wb_cmd_line_mask),
      .wb_cmd_write           (wb_cmd_write),
      .wb_cmd_poison          (wb_cmd_poison),
      .wb_cmd_ack             (wb_cmd_ack),
      .wb_cmd_ack_error       (wb_cmd_ack_error),
      .lock_alloc             (lock_alloc),
      .lock_alloc_fix         (lock_alloc_fix),
      .lock_alloc_allocate    (lock_alloc_allocate),
      .lock_alloc_dirty       (lock_alloc_dirty),
      .lock_alloc_ready       (lock_alloc_ready),
      .lock_alloc_sector      (lock_alloc_sector),
      .lock_alloc_way         (lock_alloc_way),
      .lock_done              (lock_done),
      .lock_retry             (lock_retry),
      .install_done           (install_done),
      .install_retry          (install_retry),
      .sysinv_start           (sysinv_start),
      .sysinv_queue           (sysinv_queue),
      .sysinv_now             (sysinv_now),
      .sweep_finish           (sweep_finish)
  );

  assign tag_write = t_valid && (tag_error || next_entry != entry);
  always_comb begin
    for (int w = 0; w < Ways; w++) tag_write_entry[w] = next_entry[w];
  end

  assign replay_push = t_valid && t_kind == PASS_REQ && (do_replay || do_park) && !t_replay;
  assign replay_pop = t_valid && t_kind == PASS_REQ && !(do_replay || do_park) && t_replay;
  assign mshr_close_sys = t_valid && (sysinv_start || (sweep_finish && sweep_next != '0));

  // data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      d_valid <= t_next_valid;
      r_valid <= d_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (t_next_valid) begin
      d_stage      <= t_next;
      d_write_data <= t_write_data;
    end
    if (d_valid) r_stage <= d_stage;
  end

  // result stage
  rvm_sector_data_t       r_write_data;
  rvm_sector_data_t       merged;
  rvm_sector_mask_t       checked;
  logic                   read_single;
  logic                   read_double;
  logic             [1:0] error_sector;
  logic                   fresh_double;
  logic                   r_lock_alloc;
  logic                   r_lock_fix;
  logic                   r_lock_hit;

  always_comb begin
    for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
      merged[8*b+:8] = r_stage.byte_mask[b] ? r_write_data[8*b+:8] : array_read[r_stage.sector][8*b+:8];
    end
    // a victim is read whole, but only its dirty sectors count
    checked      = r_stage.op == DOP_EVICT ? r_stage.wb_sectors : r_stage.sectors;
    read_single  = 1'b0;
    read_double  = 1'b0;
    error_sector = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (checked[s] && (array_single[s] || array_double[s])) error_sector = 2'(s);
      if (checked[s] && array_single[s]) read_single = 1'b1;
      if (checked[s] && array_double[s]) read_double = 1'b1;
    end
    fresh_double = read_double && !r_stage.poison[error_sector];
    r_lock_hit   = 1'b0;
    for (int i = 0; i < Locks; i++) begin
      if (lock_state[i] != LOCK_FREE && lock_line[i] == r_stage.line) r_lock_hit = 1'b1;
    end
    r_lock_alloc = r_valid && (r_stage.op == DOP_READ || r_stage.op == DOP_ATOMIC)
                 && (read_single || fresh_double)
                 && !r_lock_hit && lock_free_valid && !(t_valid && lock_alloc);
    r_lock_fix = array_double[error_sector];
  end

  always_ff @(posedge clk) begin
    if (d_valid) r_write_data <= d_write_data[d_stage.sector];
  end

  assign job_valid = r_valid && r_stage.job;

  always_comb begin
    for (int s = 0; s < RVM_SECTORS; s++) begin
      job_status[s] = r_stage.job_status[s];
      if (r_stage.op == DOP_READ && array_double[s]) job_status[s] = RVM_ERR_DATA;
    end
    if (r_stage.op == DOP_RMW && (r_stage.poison[r_stage.sector] || array_double[r_stage.sector])) begin
      job_status[0] = RVM_ERR_WRITE;
    end
  end

  assign wb_line_valid = r_valid && r_stage.wb_line;
  assign wb_line_index = r_stage.wb_index;
  assign wb_line_data = r_stage.wb_from_install ? install_data : array_read;
  assign wb_line_poison = r_stage.wb_from_install ? '0
                        : (r_stage.poison | array_double) & r_stage.wb_sectors;

  // lock table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state    <= '{default: LOCK_FREE};
      lock_line     <= '0;
      lock_set      <= '0;
      lock_way      <= '0;
      lock_sector   <= '0;
      lock_poison   <= '0;
      lock_dirty    <= '0;
      lock_allocate <= '0;
      lock_fix      <= '0;
    end else begin
      if (a_lock) begin
        lock_state[lock_pick] <= lock_state[lock_pick] == LOCK_ISSUE_READ ? LOCK_READING : LOCK_WRITING;
      end
      if (t_valid && t_kind == PASS_LOCK && lock_done) lock_state[t_lock] <= LOCK_FREE;
      if (t_valid && t_kind == PASS_LOCK && lock_retry) begin
        lock_state[t_lock] <= lock_state[t_lock] == LOCK_READING ? LOCK_ISSUE_READ : LOCK_WRITE_READY;
      end
      if (t_valid && lock_alloc) begin
        lock_state[lock_free_index]    <= lock_alloc_ready ? LOCK_WRITE_READY : LOCK_READING;
        lock_line[lock_free_index]     <= t_line;
        lock_set[lock_free_index]      <= t_set;
        lock_way[lock_free_index]      <= lock_alloc_way;
        lock_sector[lock_free_index]   <= lock_alloc_sector;
        lock_poison[lock_free_index]   <= 1'b0;
        lock_dirty[lock_free_index]    <= lock_alloc_dirty;
        lock_allocate[lock_free_index] <= lock_alloc_allocate;
        lock_fix[lock_free_index]      <= lock_alloc_fix;
      end
      if (r_valid && r_stage.op == DOP_RMW) begin
        lock_state[r_stage.lock] <= LOCK_WRITE_READY;
        lock_poison[r_stage.lock] <= r_stage.poison[r_stage.sector] || array_double[r_stage.sector];
      end
      if (r_valid && r_stage.op == DOP_FIX_READ) begin
        if (array_single[r_stage.sector] || array_double[r_stage.sector]) begin
          lock_state[r_stage.lock]  <= LOCK_WRITE_READY;
          lock_fix[r_stage.lock]    <= array_double[r_stage.sector];
          lock_poison[r_stage.lock] <= r_stage.poison[r_stage.sector];
        end else begin
          lock_state[r_stage.lock] <= LOCK_FREE;
        end
      end
      if (r_lock_alloc) begin
        lock_state[lock_free_index]    <= r_lock_fix ? LOCK_WRITE_READY : LOCK_ISSUE_READ;
        lock_line[lock_free_index]     <= r_stage.line;
        lock_set[lock_free_index]      <= r_stage.set;
        lock_way[lock_free_index]      <= r_stage.way;
        lock_sector[lock_free_index]   <= error_sector;
        lock_poison[lock_free_index]   <= r_stage.poison[error_sector];
        lock_dirty[lock_free_index]    <= 1'b0;
        lock_allocate[lock_free_index] <= 1'b0;
        lock_fix[lock_free_index]      <= r_lock_fix;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid && lock_alloc) lock_data[lock_free_index] <= t_flit.data;
    if (r_valid && r_stage.op == DOP_RMW) lock_data[r_stage.lock] <= merged;
    if (r_valid && r_stage.op == DOP_FIX_READ)
      lock_data[r_stage.lock] <= array_read[r_stage.sector];
  end

  assign lock_released = (t_valid && t_kind == PASS_LOCK && lock_done)
                       || (r_valid && r_stage.op == DOP_FIX_READ
                           && !(array_single[r_stage.sector] || array_double[r_stage.sector]));

  // atomic unit
  assign amo_op_valid = r_valid && r_stage.op == DOP_ATOMIC;

  always_comb begin
    amo_op            = '0;
    amo_op.key.set    = 7'(r_stage.set);
    amo_op.key.way    = 4'(r_stage.way);
    amo_op.key.sector = r_stage.sector;
    amo_op.amo        = r_stage.amo;
    amo_op.wide       = r_stage.amo_wide;
    amo_op.lane_valid = r_stage.amo_valid;
    amo_op.word       = r_stage.amo_word;
    for (int k = 0; k < 2; k++) begin
      amo_op.operand[k] = r_write_data[128*k+:64];
      amo_op.compare[k] = r_write_data[128*k+64+:64];
    end
    amo_op.sector_data = array_read[r_stage.sector];
    amo_op.poison      = r_stage.poison[r_stage.sector] || array_double[r_stage.sector];
    amo_op.src         = r_stage.job_dst;
    amo_op.id          = r_stage.job_id;
    amo_op.warp        = r_stage.job_warp;
  end

  rvm_l2_atomic #(
      .CFG       (CFG),
      .FWD_WINDOW(AmoWindow)
  ) u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (amo_op_valid),
      .op          (amo_op),
      .result_valid(amo_result_valid),
      .result      (amo_result),
      .busy_valid  (amo_busy_valid),
      .busy_key    (amo_busy_key)
  );

  // results are written in the data stage slot left empty for them
  always_comb begin
    array_valid      = d_valid && d_stage.access;
    array_write      = d_stage.write;
    array_set        = d_stage.set;
    array_way        = d_stage.way;
    array_sectors    = d_stage.sectors;
    array_write_data = d_write_data;
    if (amo_result_valid) begin
      array_valid   = 1'b1;
      array_write   = 1'b1;
      array_set     = SetW'(amo_result.key.set);
      array_way     = WayW'(amo_result.key.way);
      array_sectors = RVM_SECTORS'(1) << amo_result.key.sector;
      for (int s = 0; s < RVM_SECTORS; s++) array_write_data[s] = amo_result.sector_data;
    end
  end

  assign amo_issue = (a_replay && replay_head.kind == RVM_REQ_ATOMIC)
                   || (a_new && in_flit.kind == RVM_REQ_ATOMIC);
  assign amo_dropped = t_valid && t_kind == PASS_REQ && t_flit.kind == RVM_REQ_ATOMIC
                     && !(t_next_valid && t_next.op == DOP_ATOMIC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_recent      <= '0;
      amo_recent_line <= '0;
      amo_recent_set  <= '0;
      amo_recent_way  <= '0;
      amo_bubble      <= '0;
      amo_pair_block  <= 1'b0;
      amo_outstanding <= '0;
    end else begin
      amo_recent <= {amo_recent[AmoHistory-2:0], t_next_valid && t_next.op == DOP_ATOMIC};
      amo_recent_line <= {amo_recent_line[AmoHistory-2:0], t_line};
      amo_recent_set <= {amo_recent_set[AmoHistory-2:0], t_set};
      amo_recent_way <= {amo_recent_way[AmoHistory-2:0], t_next.way};
      amo_bubble <= {amo_issue, amo_bubble[4:1]};
      amo_pair_block  <= amo_issue && (a_replay ? replay_head.amo_valid : in_flit.amo_valid) == 2'b11;
      amo_outstanding <= amo_outstanding + AmoCountW'(amo_issue) - AmoCountW'(amo_dropped)
                       - AmoCountW'(amo_rsp_valid && amo_rsp_ready);
    end
  end

  rvm_fifo #(
      .T    (amo_response_t),
      .DEPTH(AmoSlots)
  ) u_amo_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(amo_result_valid),
      .push_ready(amo_push_ready),
      .push_data({
        amo_result.src,
        amo_result.id,
        amo_result.warp,
        amo_result.old_value[1] & {64{amo_result.lane_valid[1]}},
        amo_result.old_value[0] & {64{amo_result.lane_valid[0]}},
        amo_result.poison
      }),
      .pop_valid(amo_rsp_valid),
      .pop_ready(amo_rsp_ready),
      .pop_data(amo_rsp),
      /* verilator lint_off PINCONNECTEMPTY */  // admission counts the queue with the ops in flight
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // sweep bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active     <= 1'b0;
      sweep_issue_set  <= '0;
      sweep_issue_done <= 1'b0;
      sweep_current    <= '0;
      sweep_next       <= '0;
      sysinv_pending   <= '0;
      set_has_sys      <= '0;
    end else begin
      sysinv_pending <= sysinv_pending & ~sysinv_sent;
      if (a_sweep) begin
        sweep_issue_set <= sweep_issue_set + 1'b1;
        if (sweep_issue_set == SetW'(Sets - 1)) sweep_issue_done <= 1'b1;
      end
      if (t_valid && sysinv_now) begin
        sysinv_pending <= (sysinv_pending & ~sysinv_sent) | (CFG.num_sms'(1) << t_flit.src);
      end
      if (t_valid && sysinv_start) begin
        sweep_active     <= 1'b1;
        sweep_issue_set  <= '0;
        sweep_issue_done <= 1'b0;
        sweep_current    <= CFG.num_sms'(1) << t_flit.src;
      end
      if (t_valid && sysinv_queue) sweep_next <= sweep_next | (CFG.num_sms'(1) << t_flit.src);
      if (t_valid && sweep_finish) begin
        sysinv_pending <= (sysinv_pending & ~sysinv_sent) | sweep_current;
        if (sweep_next != '0) begin
          sweep_current    <= sweep_next;
          sweep_next       <= '0;
          sweep_issue_set  <= '0;
          sweep_issue_done <= 1'b0;
        end else begin
          sweep_active <= 1'b0;
        end
      end
      if (tag_write) begin
        logic any;
        any = 1'b0;
        for (int w = 0; w < Ways; w++)
        any = any || (next_entry[w].sys && next_entry[w].valid != '0);
        set_has_sys[t_set] <= any;
      end
    end
  end

  // replay wake-up on any freed resource
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wake <= 1'b1;
      wake_timer  <= '0;
    end else begin
      wake_timer <= wake_timer + 1'b1;
      if (a_replay) begin
        replay_wake <= 1'b0;
        wake_timer  <= '0;
      end
      if (mshr_released || wb_released || lock_released || install_done || wake_timer == ($clog2(
              WakeTimeout + 1
          ))'(WakeTimeout)) begin
        replay_wake <= 1'b1;
      end
    end
  end

  rvm_l2_replay #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (replay_push),
      .push_flit  (t_flit),
      .pop        (replay_pop),
      .head_valid (replay_head_valid),
      .head_flit  (replay_head),
      .count      (replay_count),
      .lookup_line(t_flit.line),
      .lookup_hit (replay_hit)
  );

  rvm_l2_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_id            (slice_id),
      .lookup_line         (t_line),
      .lookup_set          (t_set),
      .match               (mshr_match),
      .match_index         (mshr_match_index),
      .match_open          (mshr_match_open),
      .match_install       (mshr_match_install),
      .match_sys           (mshr_match_sys),
      .match_waiters_full  (mshr_match_full),
      .match_readers       (mshr_match_readers),
      .free_valid          (mshr_free),
      .free_index          (mshr_free_index),
      .way_reserved        (mshr_reserved),
      .sys_pending         (mshr_sys_pending),
      .cmd_valid           (t_valid && mshr_cmd),
      .cmd_alloc           (mshr_cmd_alloc),
      .cmd_index           (mshr_cmd_index),
      .cmd_line            (t_line),
      .cmd_set             (t_set),
      .cmd_way             (mshr_cmd_way),
      .cmd_install         (mshr_cmd_install),
      .cmd_sys             (t_flit.sys_shared),
      .cmd_need            (mshr_cmd_need),
      .cmd_waiter_valid    (mshr_cmd_waiter),
      .cmd_waiter_src      (t_flit.src),
      .cmd_waiter_id       (t_flit.id),
      .cmd_waiter_sectors  (mshr_cmd_waiter_sectors),
      .cmd_write_valid     (mshr_cmd_write),
      .cmd_write_sector    (t_flit.sector),
      .cmd_write_mask      (t_flit.byte_mask),
      .cmd_write_data      (t_flit.data),
      .cmd_forward         (mshr_cmd_forward),
      .cmd_forward_mask    (wb_match_mask),
      .cmd_forward_poison  (wb_match_poison),
      .forward_valid       (r_valid && r_stage.forward),
      .forward_index       (r_stage.forward_mshr),
      .forward_data        (wb_forward_data),
      .close_sys           (mshr_close_sys),
      .issue_hold          (!record_room[2]),
      .rd_req_valid        (rd_req_valid),
      .rd_req_ready        (rd_req_ready),
      .rd_req              (rd_req),
      .rd_rsp_valid        (rd_rsp_valid),
      .rd_rsp              (rd_rsp),
      .install_valid       (install_valid),
      .install_issue       (install_issue),
      .install_done        (t_valid && t_kind == PASS_INSTALL && install_done),
      .install_retry       (t_valid && t_kind == PASS_INSTALL && install_retry),
      .install_line        (install_line),
      .install_set         (install_set),
      .install_way         (install_way),
      .install_enable      (install_enable),
      .install_sys         (install_sys),
      .install_sectors     (install_sectors),
      .install_dirty       (install_dirty),
      .install_poison      (install_poison),
      .install_failed_bytes(install_failed_bytes),
      .install_data        (install_data),
      .fill_valid          (fill_valid),
      .fill_ready          (fill_ready),
      .fill_dst            (fill_dst),
      .fill_id             (fill_id),
      .fill_sector         (fill_sector),
      .fill_status         (fill_status),
      .fill_data           (fill_data),
      .err_valid           (mshr_err_valid),
      .err                 (mshr_err),
      .released            (mshr_released)
  );

  rvm_l2_wbuf #(
      .CFG(CFG)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id        (slice_id),
      .lookup_line     (t_line),
      .match           (wb_match),
      .match_index     (wb_match_index),
      .match_open      (wb_match_open),
      .match_mask      (wb_match_mask),
      .match_poison    (wb_match_poison),
      .victim_line     (victim_line),
      .victim_match    (wb_victim_match),
      .free_valid      (wb_free),
      .free_index      (wb_free_index),
      .cmd_valid       (t_valid && wb_cmd),
      .cmd_alloc       (wb_cmd_alloc),
      .cmd_index       (wb_cmd_index),
      .cmd_line        (wb_cmd_line),
      .cmd_line_mask   (wb_cmd_line_mask),
      .cmd_write_valid (wb_cmd_write),
      .cmd_write_sector(t_flit.sector),
      .cmd_write_mask  (t_flit.byte_mask),
      .cmd_write_data  (t_flit.data),
      .cmd_write_poison(wb_cmd_poison),
      .cmd_ack_valid   (wb_cmd_ack),
      .cmd_ack_src     (t_flit.src),
      .cmd_ack_warp    (t_flit.warp),
      .cmd_ack_error   (wb_cmd_ack_error),
      .forward_read    (d_valid && d_stage.forward),
      .forward_index   (d_stage.forward_wb),
      .forward_data    (wb_forward_data),
      .issue_hold      (!record_room[3]),
      .line_valid      (wb_line_valid),
      .line_index      (wb_line_index),
      .line_data       (wb_line_data),
      .line_poison     (wb_line_poison),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (wr_req),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_rsp_valid    (wr_rsp_valid),
      .wr_rsp          (wr_rsp),
      .ack_valid       (ack_valid),
      .ack_ready       (ack_ready),
      .ack_dst         (ack_dst),
      .ack_warp        (ack_warp),
      .ack_status      (ack_status),
      .err_valid       (wb_err_valid),
      .err             (wb_err),
      .released        (wb_released)
  );

  rvm_l2_rsp #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .JOBS      (Jobs)
  ) u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_kind      (r_stage.job_kind),
      .job_dst       (r_stage.job_dst),
      .job_id        (r_stage.job_id),
      .job_warp      (r_stage.job_warp),
      .job_sectors   (r_stage.job_kind == RVM_RSP_FILL ? r_stage.job_sectors : '0),
      .job_status    (job_status),
      .job_data      (array_read),
      .job_count     (job_count),
      .fill_valid    (fill_valid),
      .fill_ready    (fill_ready),
      .fill_dst      (fill_dst),
      .fill_id       (fill_id),
      .fill_sector   (fill_sector),
      .fill_status   (fill_status),
      .fill_data     (fill_data),
      .ack_valid     (ack_valid),
      .ack_ready     (ack_ready),
      .ack_dst       (ack_dst),
      .ack_warp      (ack_warp),
      .ack_status    (ack_status),
      .amo_valid     (amo_rsp_valid),
      .amo_ready     (amo_rsp_ready),
      .amo_dst       (amo_rsp.src),
      .amo_id        (amo_rsp.id),
      .amo_warp      (amo_rsp.warp),
      .amo_status    (amo_rsp.poison ? RVM_ERR_DATA : RVM_ERR_NONE),
      .amo_data      (RVM_SECTOR_BITS'(amo_rsp.old_value)),
      .sysinv_pending(sysinv_pending),
      .sysinv_sent   (sysinv_sent),
      .rsp_valid     (rsp_valid),
      .rsp           (rsp),
      .rsp_credit    (rsp_credit)
  );

  // error records
  rvm_err_rec_t tag_rec;
  logic         tag_rec_valid;
  rvm_err_rec_t data_rec;
  logic         data_rec_valid;

  always_comb begin
    logic       [WayW-1:0] way;
    /* verilator lint_off UNUSEDSIGNAL */  // only the dirty bits of a failed entry matter
    tag_entry_t            raw;
    /* verilator lint_on UNUSEDSIGNAL */
    way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (tag_single[w] || tag_double[w]) way = WayW'(w);
    end
    tag_rec_valid = t_valid && tag_error;
    tag_rec = '0;
    tag_rec.event_type = tag_double[way] ? RVM_EV_TAG_DOUBLE : RVM_EV_TAG_SINGLE;
    tag_rec.unit = RVM_UNIT_SLICE;
    tag_rec.index = slice_id;
    tag_rec.addr = RVM_ADDR_W'({t_set, way});
    tag_rec.syndrome = tag_syndrome[way];
    raw = tag_entry_t'(tag_entry_raw[way]);
    tag_rec.uncontained = tag_double[way] && raw.dirty != '0;

    // the correction read repeats an error that its first read has logged
    data_rec_valid = r_valid && (r_stage.op == DOP_READ || r_stage.op == DOP_RMW
                                 || r_stage.op == DOP_ATOMIC || r_stage.op == DOP_EVICT)
                   && (read_single || fresh_double);
    data_rec = '0;
    data_rec.event_type = read_double ? RVM_EV_ECC_DOUBLE : RVM_EV_ECC_SINGLE;
    data_rec.unit = RVM_UNIT_SLICE;
    data_rec.index = slice_id;
    data_rec.addr = {r_stage.line, error_sector, 5'b0};
    data_rec.syndrome = array_syndrome[error_sector];
  end

  rvm_l2_errq #(
      .SOURCES(4),
      .DEPTH  (8)
  ) u_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .rec_valid({wb_err_valid, mshr_err_valid, data_rec_valid, tag_rec_valid}),
      .rec      ({wb_err, mshr_err, data_rec, tag_rec}),
      .rec_room (record_room),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err      (err)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) amo_result_valid |-> !(d_valid && d_stage.access))
  else $error("rvm_l2_slice: atomic result met a data stage access");
  for (genvar i = 0; i < 4; i++) begin : gen_amo_busy
    assert property (@(posedge clk) disable iff (!rst_n)
        amo_busy_valid[i] && d_valid && d_stage.access && d_stage.op != DOP_ATOMIC
        && d_stage.set == SetW'(amo_busy_key[i].set) && d_stage.way == WayW'(amo_busy_key[i].way)
        |-> !d_stage.sectors[amo_busy_key[i].sector])
    else $error("rvm_l2_slice: array access to a sector with an atomic in flight");
  end
  assert property (@(posedge clk) disable iff (!rst_n) amo_result_valid |-> amo_push_ready)
  else $error("rvm_l2_slice: atomic response queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> in_push_ready)
  else $error("rvm_l2_slice: flit arrived without a credit");
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !in_pop && !tag_read);
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_count < JobCountW'(Jobs))
  else $error("rvm_l2_slice: response job queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=> err_valid);
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && lock_alloc |-> lock_free_valid)
  else $error("rvm_l2_slice: lock table overflow");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && mshr_cmd && mshr_cmd_alloc |-> mshr_free);
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && wb_cmd && wb_cmd_alloc |-> wb_free);
`endif

endmodule
