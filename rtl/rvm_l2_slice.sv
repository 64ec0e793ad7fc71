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
    output logic          err_valid,
    input  logic          err_ready,
    output rvm_err_rec_t  err,
    output rvm_err_drop_t err_dropped,

    // maintenance, scrubbing and events
    input  logic                  sweep_start,
    input  rvm_sweep_cmd_t        sweep_cmd,
    output logic                  sweep_busy,
    input  logic           [15:0] scrub_interval,
    output rvm_l2_events_t        events
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Locks = 8;
  localparam int unsigned LockW = $clog2(Locks);
  localparam int unsigned Jobs = 8;
  localparam int unsigned JobCountW = $clog2(Jobs + 1);
  localparam int unsigned ReplayCountW = $clog2(CFG.l2_replay_depth + 1);

  typedef rvm_l2_slice_types#(CFG, LockW)::entry_t tag_entry_t;
  typedef rvm_l2_slice_types#(CFG, LockW)::stage_t stage_t;

  // tag, system-shared bit, then poison, dirty and valid masks
  localparam int unsigned EntryW = RVM_LINE_W - SetW + 1 + 3 * RVM_SECTORS;


  // update stage registers and pass issue
  logic                                              t_valid;
  rvm_l2_pass_e                                      t_kind;
  logic                                              t_replay;
  req_flit_t                                         t_flit;
  logic             [          SetW-1:0]             t_set;
  logic             [         LockW-1:0]             t_lock;
  rvm_line_t                                         t_lock_line;
  stage_t                                            t_next;
  logic                                              t_next_valid;
  rvm_sector_data_t [   RVM_SECTORS-1:0]             t_write_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the array access fields are used one stage earlier
  stage_t                                            r_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              r_valid;
  logic                                              a_lock;
  logic                                              a_install;
  logic                                              a_sweep;
  logic                                              amo_issue;
  logic                                              amo_issue_pair;
  logic                                              amo_issue_sys;
  /* verilator lint_off UNUSEDSIGNAL */  // read by an assertion only
  logic                                              replay_woken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   RVM_SECTORS+2:0]             record_room;
  logic                                              pipe_ready;
  logic                                              mshr_issue_hold;
  logic                                              mshr_stage_urgent;
  logic                                              wb_issue_hold;


  // update stage
  logic             [          SetW-1:0]             t_set_lock;
  logic             [          SetW-1:0]             t_set_amo;
  logic             [          SetW-1:0]             t_set_decide;
  logic                                              t_install_enable;
  logic             [          WayW-1:0]             t_install_way;
  logic                                              t_install_sys;
  rvm_sector_mask_t                                  t_install_sectors;
  rvm_sector_mask_t                                  t_install_dirty;
  rvm_sector_mask_t                                  t_install_poison;
  logic             [RVM_LINE_BYTES-1:0]             t_install_failed_bytes;
  logic                                              set_write;
  logic                                              decide_valid;
  logic             [          Ways-1:0]             held_ways;
  logic             [          Ways-1:0]             scrub_held_ways;
  logic                                              replay_head_issued;
  logic                                              lock_pass_valid;
  logic                                              lock_pass_write;
  logic                                              lock_wake;
  logic                                              lock_alloc_valid;
  logic                                              lock_merge_valid;
  logic                                              mshr_cmd_valid;
  logic                                              mshr_cmd_sys;
  logic             [               1:0]             mshr_cmd_write_sector;
  rvm_sector_be_t                                    mshr_cmd_write_mask;
  rvm_sector_data_t                                  mshr_cmd_write_data;
  logic                                              install_pass_done;
  logic                                              install_pass_retry;
  logic                                              wb_cmd_valid;
  logic                                              amo_update_valid;
  logic                                              maint_pass;
  logic                                              scrub_pass;
  logic                                              scrub_pass_read;
  tag_entry_t       [          Ways-1:0]             next_entry;
  rvm_line_t                                         t_line;
  logic                                              tag_error;
  logic                                              do_replay;
  logic                                              do_park;
  logic                                              lock_retry;
  logic                                              lock_park;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the coverage bind only
  logic                                              lock_rebuild;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              lock_alloc;
  logic                                              lock_alloc_fix;
  logic                                              lock_alloc_clean;
  logic                                              lock_alloc_allocate;
  logic                                              lock_alloc_dirty;
  logic                                              lock_alloc_ready;
  logic             [               1:0]             lock_alloc_sector;
  logic             [          WayW-1:0]             lock_alloc_way;
  logic                                              lock_merge;
  logic                                              lock_done;
  logic                                              sysinv_start;
  logic                                              sysinv_queue;
  logic                                              sysinv_now;
  logic                                              sweep_finish;
  logic                                              sweep_retry;

  // data and result stages
  rvm_sector_data_t                                  r_write_data;
  rvm_sector_data_t                                  merged;
  rvm_sector_mask_t                                  checked;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the coverage bind only
  logic                                              read_single;
  logic                                              read_double;
  /* verilator lint_on UNUSEDSIGNAL */
  rvm_sector_data_t                                  result_read;
  logic                                              result_single;
  logic                                              result_double;
  logic                                              result_poison;
  logic                                              lock_result_rmw;
  logic                                              lock_result_fix_read;
  logic                                              lock_result_merge;
  logic                                              correct_valid;
  logic             [               1:0]             error_sector;
  logic                                              correct_poison;
  logic                                              correct_clean;
  logic                                              correct_double;
  logic                                              correct_scrub;
  logic                                              amo_op_valid;
  logic                                              wb_forward_read;
  logic                                              mshr_forward_valid;
  rvm_sector_mask_t                                  job_sectors;
  rvm_err_e                                          amo_rsp_status;
  logic             [               1:0]             jobs_later;
  logic                                              scrub_result;

  // units
  logic                                              tag_read;
  logic             [          SetW-1:0]             tag_read_set;
  logic             [          Ways-1:0][EntryW-1:0] tag_entry_raw;
  logic             [          Ways-1:0]             tag_single;
  logic             [          Ways-1:0]             tag_double;
  logic             [          Ways-1:0][       7:0] tag_syndrome;
  logic             [          Ways-2:0]             tag_lru;
  logic             [          Ways-1:0][EntryW-1:0] tag_entry_late;
  logic                                              lru_write;
  logic             [          Ways-2:0]             lru_new;

  rvm_l2_tag #(
      .CFG    (CFG),
      .ENTRY_W(EntryW)
  ) u_tag (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .read_valid      (tag_read),
      .read_set        (tag_read_set),
      .entry           (tag_entry_raw),
      .single_error    (tag_single),
      .double_error    (tag_double),
      .syndrome        (tag_syndrome),
      .lru             (tag_lru),
      .write_valid     (t_valid),
      .write_set       (t_set),
      .write_entry     (next_entry),
      .write_entry_late(tag_entry_late),
      .lru_write_valid (lru_write),
      .lru_write       (lru_new)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the slice reads the data stage in assertions only
  stage_t                                  d_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    d_valid;
  rvm_sector_data_t [RVM_SECTORS-1:0]      array_read;
  logic             [RVM_SECTORS-1:0]      array_single;
  logic             [RVM_SECTORS-1:0]      array_double;
  logic             [RVM_SECTORS-1:0][7:0] array_syndrome;

  logic                                    array_valid;
  logic                                    array_write_valid;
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
  logic                                        mshr_match;
  logic             [ RVM_L2_MSHR_W-1:0]       mshr_match_index;
  logic                                        mshr_match_open;
  logic                                        mshr_match_install;
  logic                                        mshr_match_sys;
  logic                                        mshr_match_full;
  rvm_sector_mask_t                            mshr_match_readers;
  logic                                        mshr_free;
  logic             [ RVM_L2_MSHR_W-1:0]       mshr_free_index;
  logic             [          Ways-1:0]       mshr_reserved;
  logic                                        mshr_sys_pending;
  logic                                        mshr_cmd;
  logic                                        mshr_cmd_alloc;
  logic             [ RVM_L2_MSHR_W-1:0]       mshr_cmd_index;
  logic             [          WayW-1:0]       mshr_cmd_way;
  logic                                        mshr_cmd_install;
  rvm_sector_mask_t                            mshr_cmd_need;
  logic                                        mshr_cmd_waiter;
  rvm_sector_mask_t                            mshr_cmd_waiter_sectors;
  logic                                        mshr_cmd_write;
  logic                                        mshr_close_sys;
  logic                                        install_valid;
  logic                                        install_done;
  logic                                        install_retry;
  rvm_line_t                                   install_line;
  logic             [          SetW-1:0]       install_set;
  logic             [          WayW-1:0]       install_way;
  logic                                        install_enable;
  logic                                        install_sys;
  rvm_sector_mask_t                            install_sectors;
  rvm_sector_mask_t                            install_dirty;
  rvm_sector_mask_t                            install_poison;
  logic             [RVM_LINE_BYTES-1:0]       install_failed_bytes;
  rvm_sector_data_t [   RVM_SECTORS-1:0]       install_data;
  logic                                        fill_valid;
  logic                                        fill_ready;
  logic             [      RVM_SM_W-1:0]       fill_dst;
  logic             [ RVM_FLIT_ID_W-1:0]       fill_id;
  logic             [               1:0]       fill_sector;
  rvm_err_e                                    fill_status;
  rvm_sector_data_t                            fill_data;
  logic                                        mshr_err_valid;
  rvm_err_rec_t                                mshr_err;
  logic                                        mshr_released;

  // write-back buffer
  logic                                        wb_match;
  logic             [   RVM_L2_WB_W-1:0]       wb_match_index;
  logic                                        wb_match_open;
  rvm_line_t        [          Ways-1:0]       way_line;
  logic             [          Ways-1:0]       wb_way_match;
  logic                                        wb_match_awaiting;
  logic             [RVM_LINE_BYTES-1:0]       wb_match_mask;
  rvm_sector_mask_t                            wb_match_poison;
  rvm_sector_data_t [   RVM_SECTORS-1:0]       wb_forward_data;
  logic                                        mshr_cmd_forward;
  logic             [RVM_LINE_BYTES-1:0]       mshr_cmd_forward_mask;
  rvm_sector_mask_t                            mshr_cmd_forward_poison;
  logic                                        wb_free;
  logic             [   RVM_L2_WB_W-1:0]       wb_free_index;
  logic                                        wb_cmd;
  logic                                        wb_cmd_alloc;
  logic             [   RVM_L2_WB_W-1:0]       wb_cmd_index;
  rvm_line_t                                   wb_cmd_line;
  logic             [RVM_LINE_BYTES-1:0]       wb_cmd_line_mask;
  logic                                        wb_cmd_write;
  logic                                        wb_cmd_poison;
  logic                                        wb_cmd_ack;
  logic                                        wb_cmd_ack_error;
  logic                                        wb_cmd_atomic;
  logic                                        wb_alloc_applied;
  logic             [   RVM_L2_WB_W-1:0]       wb_alloc_applied_index;
  logic                                        wb_line_valid;
  logic             [   RVM_L2_WB_W-1:0]       wb_line_index;
  rvm_sector_mask_t                            wb_line_sectors;
  rvm_sector_data_t [   RVM_SECTORS-1:0]       wb_line_data;
  rvm_sector_mask_t                            wb_line_poison;
  logic                                        ack_valid;
  logic                                        ack_ready;
  logic             [      RVM_SM_W-1:0]       ack_dst;
  rvm_warp_t                                   ack_warp;
  rvm_err_e                                    ack_status;
  logic                                        wb_err_valid;
  rvm_err_rec_t                                wb_err;
  logic                                        wb_released;

  // replay queue and response sender
  logic                                        replay_push;
  logic                                        replay_pop;
  logic                                        replay_head_valid;
  req_flit_t                                   replay_head;
  logic             [  ReplayCountW-1:0]       replay_count;
  logic                                        replay_hit;
  logic                                        replay_issue;
  logic                                        replay_behind;
  logic                                        replay_squash;
  logic                                        replay_chain;
  logic                                        replay_head_failed;
  logic                                        job_valid;
  rvm_err_e         [   RVM_SECTORS-1:0]       job_status;
  logic             [     JobCountW-1:0]       job_count;
  logic             [   CFG.num_sms-1:0]       sysinv_pending;
  logic             [   CFG.num_sms-1:0]       sysinv_sent;


  // lock table for read-modify-writes and corrections
  logic                                        lock_free_valid;
  logic                                        replay_wants_mshr;
  logic                                        replay_wants_wb;
  logic                                        replay_wants_lock;
  logic             [         LockW-1:0]       lock_free_index;
  logic                                        lock_pick_valid;
  logic             [         LockW-1:0]       lock_pick;
  logic             [          SetW-1:0]       lock_pick_set;
  rvm_line_t                                   lock_pick_line;
  logic                                        lock_line_hit;
  logic             [          Ways-1:0]       lock_ways;
  logic                                        lock_merge_hit;
  logic             [         LockW-1:0]       lock_merge_index;
  logic             [          WayW-1:0]       lock_merge_way;
  logic                                        lock_sector_hit;
  logic                                        lock_line_stores;
  logic                                        lock_result_poison;
  rvm_line_t                                   lock_pass_line;
  logic                                        lock_pass_reading;
  logic             [          WayW-1:0]       lock_pass_way;
  logic             [               1:0]       lock_pass_sector;
  logic                                        lock_pass_allocate;
  logic                                        lock_pass_fix;
  logic                                        lock_pass_dirty;
  logic                                        lock_pass_clean;
  logic                                        lock_pass_poison;
  logic                                        lock_pass_refill;
  rvm_sector_be_t                              lock_pass_mask;
  logic                                        lock_result_clean;
  rvm_sector_data_t                            lock_pass_data;
  logic                                        lock_released;
  logic                                        lock_result_double;
  logic                                        lock_result_scrub;
  logic                                        lock_correct_dropped;
  logic                                        lock_correct_room;
  logic                                        lock_idle;

  // atomics
  logic                                        amo_admit_ok;
  logic                                        amo_admit_sys_ok;
  logic                                        amo_bubble;
  rvm_line_t                                   amo_bubble_line;
  logic             [               1:0]       amo_bubble_sector;
  logic                                        amo_bubble_pass;
  logic             [          Ways-1:0]       amo_follow_ways;
  logic                                        amo_line_hit;
  logic             [          Ways-1:0]       amo_ways;
  logic                                        amo_dropped;
  logic                                        amo_result_valid;
  logic             [          SetW-1:0]       amo_result_set;
  logic             [          WayW-1:0]       amo_result_way;
  logic             [               1:0]       amo_result_sector;
  rvm_sector_data_t                            amo_result_data;
  logic             [               3:0]       amo_busy_valid;
  rvm_l2_amo_key_t                             amo_busy_key            [4];
  logic                                        amo_rsp_valid;
  logic                                        amo_rsp_ready;
  logic             [      RVM_SM_W-1:0]       amo_rsp_src;
  logic             [ RVM_FLIT_ID_W-1:0]       amo_rsp_id;
  rvm_warp_t                                   amo_rsp_warp;
  logic             [               1:0][63:0] amo_rsp_old;
  logic                                        amo_rsp_poison;
  logic                                        amo_rsp_write_error;
  logic                                        through_valid;
  logic             [   RVM_L2_WB_W-1:0]       through_index;
  logic             [               1:0]       through_sector;
  rvm_sector_data_t                            through_data;
  logic                                        through_poison;
  logic                                        through_release;
  logic             [   RVM_L2_WB_W-1:0]       through_release_index;
  logic                                        through_drop;
  logic                                        amo_idle;

  // corrections toward the lock table, the result stage's or an atomic's that waits for a lock
  logic                                        lock_correct_valid;
  rvm_line_t                                   lock_correct_line;
  logic             [          SetW-1:0]       lock_correct_set;
  logic             [          WayW-1:0]       lock_correct_way;
  logic             [               1:0]       lock_correct_sector;
  logic                                        lock_correct_poison;
  logic                                        lock_correct_clean;
  logic                                        lock_correct_double;
  logic                                        lock_correct_scrub;

  // maintenance sweep
  localparam int unsigned WbEntries = 1 << RVM_L2_WB_W;
  logic                 maint_valid;
  logic [     SetW-1:0] maint_set;
  logic [     WayW-1:0] maint_pass_way;
  logic                 maint_retry;
  logic                 a_maint;
  logic                 drained;
  logic                 writes_done;
  logic [WbEntries-1:0] wb_held_done;
  logic [WbEntries-1:0] wb_held_failed;
  logic                 lookup_hit;

  // system invalidation sweep
  logic                 sweep_issue_valid;
  logic [     SetW-1:0] sweep_issue_set;
  logic                 sweep_active;
  logic                 sys_present;
  logic                 set_sys_late;

  // patrol scrubber
  logic                 scrub_valid;
  logic                 scrub_urgent;
  logic                 scrub_request_hold;
  logic [     SetW-1:0] scrub_set;
  logic                 a_scrub;
  logic [     WayW-1:0] scrub_way;
  logic [          1:0] scrub_sector;
  logic                 scrub_retry;
  logic                 scrub_walk_done;
  logic                 scrub_hold;

  rvm_l2_issue #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .LOCK_W    (LockW),
      .JOBS      (Jobs)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .req_valid         (req_valid),
      .req               (req),
      .req_credit        (req_credit),
      .pipe_ready        (pipe_ready),
      .lock_valid        (lock_pick_valid),
      .lock_index        (lock_pick),
      .lock_set          (lock_pick_set),
      .lock_line         (lock_pick_line),
      .lock_pass_line    (lock_pass_line),
      .install_valid     (install_valid),
      .install_set       (install_set),
      .sweep_valid       (sweep_issue_valid),
      .sweep_set         (sweep_issue_set),
      .maint_valid       (maint_valid),
      .maint_set         (maint_set),
      .hold_new          (sweep_busy),
      .replay_valid      (replay_head_valid),
      .replay_flit       (replay_head),
      .replay_count      (replay_count),
      .replay_chain      (replay_chain),
      .amo_admit_ok      (amo_admit_ok),
      .amo_admit_sys_ok  (amo_admit_sys_ok),
      .amo_bubble        (amo_bubble),
      .amo_bubble_line   (amo_bubble_line),
      .amo_bubble_sector (amo_bubble_sector),
      .scrub_valid       (scrub_valid),
      .scrub_urgent      (scrub_urgent),
      .scrub_request_hold(scrub_request_hold),
      .scrub_set         (scrub_set),
      .stage_urgent      (mshr_stage_urgent),
      .job_count         (job_count),
      .jobs_later        (jobs_later),
      .mshr_released     (mshr_released),
      .wb_released       (wb_released),
      .lock_released     (lock_released),
      .install_done      (install_done),
      .replay_popped     (replay_pop),
      .a_lock            (a_lock),
      .a_install         (a_install),
      .a_sweep           (a_sweep),
      .a_maint           (a_maint),
      .a_scrub           (a_scrub),
      .a_replay          (replay_issue),
      .amo_issue         (amo_issue),
      .amo_issue_pair    (amo_issue_pair),
      .amo_issue_sys     (amo_issue_sys),
      .replay_woken      (replay_woken),
      .tag_read          (tag_read),
      .tag_read_set      (tag_read_set),
      .t_valid           (t_valid),
      .t_kind            (t_kind),
      .t_replay          (t_replay),
      .t_flit            (t_flit),
      .t_set             (t_set),
      .t_lock            (t_lock),
      .t_lock_line       (t_lock_line)
  );

  // update stage
  rvm_l2_update #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .LOCK_W    (LockW),
      .ENTRY_W   (EntryW)
  ) u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue_set             (tag_read_set),
      .issue_install         (a_install),
      .t_valid               (t_valid),
      .t_kind                (t_kind),
      .t_replay              (t_replay),
      .t_flit                (t_flit),
      .t_lock_line           (t_lock_line),
      .t_set_lock            (t_set_lock),
      .t_set_amo             (t_set_amo),
      .t_set_decide          (t_set_decide),
      .t_line                (t_line),
      .install_line          (install_line),
      .install_enable        (install_enable),
      .install_way           (install_way),
      .install_sys           (install_sys),
      .install_sectors       (install_sectors),
      .install_dirty         (install_dirty),
      .install_poison        (install_poison),
      .install_failed_bytes  (install_failed_bytes),
      .close_sys             (mshr_close_sys),
      .t_install_enable      (t_install_enable),
      .t_install_way         (t_install_way),
      .t_install_sys         (t_install_sys),
      .t_install_sectors     (t_install_sectors),
      .t_install_dirty       (t_install_dirty),
      .t_install_poison      (t_install_poison),
      .t_install_failed_bytes(t_install_failed_bytes),
      .tag_single            (tag_single),
      .tag_double            (tag_double),
      .tag_entry_late        (tag_entry_late),
      .tag_error             (tag_error),
      .set_write             (set_write),
      .set_sys_late          (set_sys_late),
      .do_replay             (do_replay),
      .do_park               (do_park),
      .t_next_valid          (t_next_valid),
      .t_next_op             (t_next.op),
      .t_next_write          (t_next.write),
      .lock_alloc            (lock_alloc),
      .lock_merge            (lock_merge),
      .mshr_cmd              (mshr_cmd),
      .wb_cmd                (wb_cmd),
      .install_done          (install_done),
      .install_retry         (install_retry),
      .mshr_reserved         (mshr_reserved),
      .lock_ways             (lock_ways),
      .amo_ways              (amo_ways),
      .decide_valid          (decide_valid),
      .held_ways             (held_ways),
      .scrub_held_ways       (scrub_held_ways),
      .replay_squash         (replay_squash),
      .replay_behind         (replay_behind),
      .replay_head           (replay_head),
      .replay_push           (replay_push),
      .replay_pop            (replay_pop),
      .replay_chain          (replay_chain),
      .replay_head_issued    (replay_head_issued),
      .mshr_free             (mshr_free),
      .wb_free               (wb_free),
      .lock_free_valid       (lock_free_valid),
      .replay_wants_mshr     (replay_wants_mshr),
      .replay_wants_wb       (replay_wants_wb),
      .replay_wants_lock     (replay_wants_lock),
      .mshr_released         (mshr_released),
      .wb_released           (wb_released),
      .lock_pass_sector      (lock_pass_sector),
      .lock_pass_mask        (lock_pass_mask),
      .lock_pass_data        (lock_pass_data),
      .lock_pass_valid       (lock_pass_valid),
      .lock_pass_write       (lock_pass_write),
      .lock_wake             (lock_wake),
      .lock_alloc_valid      (lock_alloc_valid),
      .lock_merge_valid      (lock_merge_valid),
      .mshr_cmd_valid        (mshr_cmd_valid),
      .mshr_cmd_sys          (mshr_cmd_sys),
      .mshr_cmd_write_sector (mshr_cmd_write_sector),
      .mshr_cmd_write_mask   (mshr_cmd_write_mask),
      .mshr_cmd_write_data   (mshr_cmd_write_data),
      .install_pass_done     (install_pass_done),
      .install_pass_retry    (install_pass_retry),
      .wb_cmd_valid          (wb_cmd_valid),
      .amo_dropped           (amo_dropped),
      .amo_update_valid      (amo_update_valid),
      .maint_pass            (maint_pass),
      .scrub_pass            (scrub_pass),
      .scrub_pass_read       (scrub_pass_read)
  );

  // decisions of the update stage
  rvm_l2_decide #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .LOCK_W    (LockW)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .t_valid                (decide_valid),
      .t_kind                 (t_kind),
      .t_replay               (t_replay),
      .t_fill_failed          (replay_head_failed),
      .t_flit                 (t_flit),
      .t_set                  (t_set_decide),
      .t_line                 (t_line),
      .t_lock                 (t_lock),
      .entry                  (tag_entry_raw),
      .tag_error              (tag_error),
      .lru                    (tag_lru),
      .lock_line_hit          (lock_line_hit),
      .lock_merge_hit         (lock_merge_hit),
      .lock_merge_index       (lock_merge_index),
      .lock_merge_way         (lock_merge_way),
      .lock_sector_hit        (lock_sector_hit),
      .lock_line_stores       (lock_line_stores),
      .amo_line_hit           (amo_line_hit),
      .amo_follow_ways        (amo_follow_ways),
      .replay_hit             (replay_hit),
      .held_ways              (held_ways),
      .scrub_held_ways        (scrub_held_ways),
      .scrub_way              (scrub_way),
      .scrub_sector           (scrub_sector),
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
      .wb_match_poison        (wb_match_poison),
      .wb_match_awaiting      (wb_match_awaiting),
      .way_line               (way_line),
      .wb_way_match           (wb_way_match),
      .replay_wants_mshr      (replay_wants_mshr),
      .replay_wants_wb        (replay_wants_wb),
      .replay_wants_lock      (replay_wants_lock),
      .lock_free_valid        (lock_free_valid),
      .lock_free_index        (lock_free_index),
      .lock_reading           (lock_pass_reading),
      .lock_way               (lock_pass_way),
      .lock_sector            (lock_pass_sector),
      .lock_allocate          (lock_pass_allocate),
      .lock_fix               (lock_pass_fix),
      .lock_dirty             (lock_pass_dirty),
      .lock_clean             (lock_pass_clean),
      .lock_poison            (lock_pass_poison),
      .lock_refill            (lock_pass_refill),
      .lock_data              (lock_pass_data),
      .install_enable         (t_install_enable),
      .install_failed_bytes   (t_install_failed_bytes),
      .install_way            (t_install_way),
      .install_sys            (t_install_sys),
      .install_sectors        (t_install_sectors),
      .install_dirty          (t_install_dirty),
      .install_poison         (t_install_poison),
      .install_data           (install_data),
      .sweep_active           (sweep_active),
      .maint_way              (maint_pass_way),
      .sweep_cmd              (sweep_cmd),
      .maint_retry            (maint_retry),
      .scrub_retry            (scrub_retry),
      .lookup_hit             (lookup_hit),
      .sys_present            (sys_present),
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
      .mshr_cmd_forward_mask  (mshr_cmd_forward_mask),
      .mshr_cmd_forward_poison(mshr_cmd_forward_poison),
      .wb_cmd                 (wb_cmd),
      .wb_cmd_alloc           (wb_cmd_alloc),
      .wb_cmd_index           (wb_cmd_index),
      .wb_cmd_line            (wb_cmd_line),
      .wb_cmd_line_mask       (wb_cmd_line_mask),
      .wb_cmd_write           (wb_cmd_write),
      .wb_cmd_poison          (wb_cmd_poison),
      .wb_cmd_ack             (wb_cmd_ack),
      .wb_cmd_ack_error       (wb_cmd_ack_error),
      .wb_cmd_atomic          (wb_cmd_atomic),
      .lock_alloc             (lock_alloc),
      .lock_alloc_fix         (lock_alloc_fix),
      .lock_alloc_clean       (lock_alloc_clean),
      .lock_alloc_allocate    (lock_alloc_allocate),
      .lock_alloc_dirty       (lock_alloc_dirty),
      .lock_alloc_ready       (lock_alloc_ready),
      .lock_alloc_sector      (lock_alloc_sector),
      .lock_alloc_way         (lock_alloc_way),
      .lock_merge             (lock_merge),
      .lock_done              (lock_done),
      .lock_retry             (lock_retry),
      .lock_park              (lock_park),
      .lock_rebuild           (lock_rebuild),
      .install_done           (install_done),
      .install_retry          (install_retry),
      .sysinv_start           (sysinv_start),
      .sysinv_queue           (sysinv_queue),
      .sysinv_now             (sysinv_now),
      .sweep_finish           (sweep_finish),
      .sweep_retry            (sweep_retry)
  );

  rvm_l2_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (sweep_issue_valid),
      .issue_set     (sweep_issue_set),
      .issue         (a_sweep),
      .t_valid       (t_valid),
      .t_set         (t_set),
      .src           (t_flit.src),
      .sysinv_now    (sysinv_now),
      .sysinv_start  (sysinv_start),
      .sysinv_queue  (sysinv_queue),
      .finish        (sweep_finish),
      .retry         (sweep_retry),
      .active        (sweep_active),
      .close_sys     (mshr_close_sys),
      .set_write     (set_write),
      .set_sys_late  (set_sys_late),
      .sys_present   (sys_present),
      .sysinv_pending(sysinv_pending),
      .sysinv_sent   (sysinv_sent),
      .sweep_start   (sweep_start),
      .sweep_busy    (sweep_busy),
      .drained       (drained),
      .writes_done   (writes_done),
      .maint_valid   (maint_valid),
      .maint_set     (maint_set),
      .maint_issue   (a_maint),
      .maint_pass    (maint_pass),
      .maint_retry   (maint_retry),
      .maint_pass_way(maint_pass_way)
  );

  rvm_l2_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mshr_cmd_valid        (mshr_cmd_valid),
      .mshr_cmd_alloc        (mshr_cmd_alloc),
      .mshr_released         (mshr_released),
      .wb_alloc_applied      (wb_alloc_applied),
      .wb_alloc_applied_index(wb_alloc_applied_index),
      .wr_rsp_valid          (wr_rsp_valid),
      .wr_rsp                (wr_rsp),
      .replay_count          (replay_count),
      .lock_idle             (lock_idle),
      .amo_idle              (amo_idle),
      .install_valid         (install_valid),
      .sweep_active          (sweep_active),
      .sweep_busy            (sweep_busy),
      .t_valid               (t_valid),
      .d_valid               (d_valid),
      .r_valid               (r_valid),
      .drained               (drained),
      .writes_done           (writes_done),
      .scrub_hold            (scrub_hold)
  );

  rvm_l2_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .interval    (scrub_interval),
      .hold        (scrub_hold),
      .issue_valid (scrub_valid),
      .issue_set   (scrub_set),
      .issue_urgent(scrub_urgent),
      .request_hold(scrub_request_hold),
      .issue       (a_scrub),
      .way         (scrub_way),
      .sector      (scrub_sector),
      .pass_valid  (scrub_pass),
      .pass_retry  (scrub_retry),
      .pass_read   (scrub_pass_read),
      .result_valid(scrub_result),
      .result_redo (lock_correct_dropped),
      .lock_free   (lock_correct_room),
      .walk_done   (scrub_walk_done)
  );

  // data and result stages
  rvm_l2_result #(
      .CFG   (CFG),
      .LOCK_W(LockW)
  ) u_result (
      .clk                 (clk),
      .rst_n               (rst_n),
      .t_next_valid        (t_next_valid),
      .t_next              (t_next),
      .t_write_data        (t_write_data),
      .d_valid             (d_valid),
      .d_stage             (d_stage),
      .r_valid             (r_valid),
      .r_stage             (r_stage),
      .array_read          (array_read),
      .array_single        (array_single),
      .array_double        (array_double),
      .array_valid         (array_valid),
      .array_write         (array_write),
      .array_set           (array_set),
      .array_way           (array_way),
      .array_sectors       (array_sectors),
      .array_write_data    (array_write_data),
      .array_write_valid   (array_write_valid),
      .checked             (checked),
      .read_single         (read_single),
      .read_double         (read_double),
      .result_read         (result_read),
      .result_single       (result_single),
      .result_double       (result_double),
      .result_poison       (result_poison),
      .result_write_data   (r_write_data),
      .merged              (merged),
      .lock_result_clean   (lock_result_clean),
      .lock_result_poison  (lock_result_poison),
      .lock_result_rmw     (lock_result_rmw),
      .lock_result_fix_read(lock_result_fix_read),
      .lock_result_merge   (lock_result_merge),
      .correct_valid       (correct_valid),
      .correct_sector      (error_sector),
      .correct_poison      (correct_poison),
      .correct_clean       (correct_clean),
      .correct_double      (correct_double),
      .correct_scrub       (correct_scrub),
      .amo_result_valid    (amo_result_valid),
      .amo_result_set      (amo_result_set),
      .amo_result_way      (amo_result_way),
      .amo_result_sector   (amo_result_sector),
      .amo_result_data     (amo_result_data),
      .through_valid       (through_valid),
      .through_index       (through_index),
      .through_sector      (through_sector),
      .through_data        (through_data),
      .through_poison      (through_poison),
      .amo_op_valid        (amo_op_valid),
      .install_data        (install_data),
      .wb_line_valid       (wb_line_valid),
      .wb_line_index       (wb_line_index),
      .wb_line_sectors     (wb_line_sectors),
      .wb_line_data        (wb_line_data),
      .wb_line_poison      (wb_line_poison),
      .wb_forward_read     (wb_forward_read),
      .mshr_forward_valid  (mshr_forward_valid),
      .amo_rsp_poison      (amo_rsp_poison),
      .amo_rsp_write_error (amo_rsp_write_error),
      .job_valid           (job_valid),
      .job_sectors         (job_sectors),
      .job_status          (job_status),
      .amo_rsp_status      (amo_rsp_status),
      .jobs_later          (jobs_later),
      .scrub_result        (scrub_result)
  );

  rvm_l2_lock #(
      .CFG  (CFG),
      .LOCKS(Locks)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_line(t_flit.line),
      .lookup_set(t_set_lock),
      .next_set(tag_read_set),
      .line_hit(lock_line_hit),
      .held_ways(lock_ways),
      .free_valid(lock_free_valid),
      .free_index(lock_free_index),
      .lookup_sector(t_flit.sector),
      .merge_hit(lock_merge_hit),
      .merge_index(lock_merge_index),
      .merge_way(lock_merge_way),
      .sector_hit(lock_sector_hit),
      .line_stores(lock_line_stores),
      .pick_valid(lock_pick_valid),
      .pick(lock_pick),
      .pick_set(lock_pick_set),
      .pick_line(lock_pick_line),
      .pick_take(a_lock),
      .pass_valid(lock_pass_valid),
      .pass_index(t_lock),
      .pass_done(lock_done),
      .pass_retry(lock_retry),
      .pass_park(lock_park),
      .pass_write(lock_pass_write),
      .wake(lock_wake),
      .pass_line(lock_pass_line),
      .pass_reading(lock_pass_reading),
      .pass_way(lock_pass_way),
      .pass_sector(lock_pass_sector),
      .pass_allocate(lock_pass_allocate),
      .pass_fix(lock_pass_fix),
      .pass_dirty(lock_pass_dirty),
      .pass_clean(lock_pass_clean),
      .pass_poison(lock_pass_poison),
      .pass_refill(lock_pass_refill),
      .pass_mask(lock_pass_mask),
      .pass_data(lock_pass_data),
      .alloc_valid(lock_alloc_valid),
      .alloc_ready(lock_alloc_ready),
      .alloc_line(t_line),
      .alloc_set(t_set),
      .alloc_way(lock_alloc_way),
      .alloc_sector(lock_alloc_sector),
      .alloc_dirty(lock_alloc_dirty),
      .alloc_allocate(lock_alloc_allocate),
      .alloc_fix(lock_alloc_fix),
      .alloc_clean(lock_alloc_clean),
      .alloc_data(t_flit.data),
      .merge_valid(lock_merge_valid),
      .merge_mask(t_flit.byte_mask),
      .result_rmw(lock_result_rmw),
      .result_fix_read(lock_result_fix_read),
      .result_index(r_stage.lock),
      .result_single(result_single),
      .result_double(result_double),
      .result_poison(result_poison),
      .result_merged(merged),
      .result_read(result_read),
      .correct_valid(lock_correct_valid),
      .correct_line(lock_correct_line),
      .correct_set(lock_correct_set),
      .correct_way(lock_correct_way),
      .correct_sector(lock_correct_sector),
      .correct_poison(lock_correct_poison),
      .correct_clean(lock_correct_clean),
      .correct_double(lock_correct_double),
      .correct_scrub(lock_correct_scrub),
      .correct_dropped(lock_correct_dropped),
      .correct_room(lock_correct_room),
      .result_merge(lock_result_merge),
      .result_line(r_stage.line),
      .result_lock_poison(lock_result_poison),
      .result_lock_clean(lock_result_clean),
      .result_lock_double(lock_result_double),
      .result_lock_scrub(lock_result_scrub),
      .write_valid(array_write_valid),
      .write_set(array_set),
      .write_way(array_way),
      .write_sectors(array_sectors),
      .released(lock_released),
      .idle(lock_idle)
  );

  rvm_l2_amo_path #(
      .CFG(CFG)
  ) u_amo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .admit_ok             (amo_admit_ok),
      .admit_sys_ok         (amo_admit_sys_ok),
      .bubble               (amo_bubble),
      .issue                (amo_issue),
      .issue_pair           (amo_issue_pair),
      .issue_sys            (amo_issue_sys),
      .dropped              (amo_dropped),
      .bubble_line          (amo_bubble_line),
      .bubble_sector        (amo_bubble_sector),
      .bubble_pass          (amo_bubble_pass),
      .lookup_line          (t_line),
      .lookup_set           (t_set_amo),
      .next_set             (tag_read_set),
      .lookup_sector        (t_flit.sector),
      .update_valid         (amo_update_valid),
      .update_way           (t_next.way),
      .line_hit             (amo_line_hit),
      .held_ways            (amo_ways),
      .follow_ways          (amo_follow_ways),
      .op_valid             (amo_op_valid),
      .op_set               (r_stage.set),
      .op_way               (r_stage.way),
      .op_sector            (r_stage.sector),
      .op_line              (r_stage.line),
      .op_amo               (r_stage.amo),
      .op_wide              (r_stage.amo_wide),
      .op_lanes             (r_stage.amo_valid),
      .op_word              (r_stage.amo_word),
      .op_operands          (r_write_data),
      .op_sector_data       (result_read),
      .op_read              (r_stage.access),
      .op_poison            (result_poison),
      .op_read_double       (result_double),
      .op_clean             (r_stage.clean),
      .op_src               (r_stage.job_dst),
      .op_id                (r_stage.job_id),
      .op_warp              (r_stage.job_warp),
      .op_through           (r_stage.through),
      .op_wb_index          (r_stage.wb_index),
      .result_valid         (amo_result_valid),
      .result_set           (amo_result_set),
      .result_way           (amo_result_way),
      .result_sector        (amo_result_sector),
      .result_data          (amo_result_data),
      .busy_valid           (amo_busy_valid),
      .busy_key             (amo_busy_key),
      .read_correct_valid   (correct_valid),
      .read_correct_sector  (error_sector),
      .read_correct_poison  (correct_poison),
      .read_correct_clean   (correct_clean),
      .read_correct_double  (correct_double),
      .read_correct_scrub   (correct_scrub),
      .scrub_read           (scrub_result),
      .correct_valid        (lock_correct_valid),
      .correct_line         (lock_correct_line),
      .correct_set          (lock_correct_set),
      .correct_way          (lock_correct_way),
      .correct_sector       (lock_correct_sector),
      .correct_poison       (lock_correct_poison),
      .correct_clean        (lock_correct_clean),
      .correct_double       (lock_correct_double),
      .correct_scrub        (lock_correct_scrub),
      .correct_dropped      (lock_correct_dropped),
      .access_valid         (array_valid),
      .access_set           (array_set),
      .access_way           (array_way),
      .access_sectors       (array_sectors),
      .through_valid        (through_valid),
      .through_index        (through_index),
      .through_sector       (through_sector),
      .through_data         (through_data),
      .through_poison       (through_poison),
      .through_drop         (through_drop),
      .through_done         (wb_held_done),
      .through_failed       (wb_held_failed),
      .through_release      (through_release),
      .through_release_index(through_release_index),
      .rsp_valid            (amo_rsp_valid),
      .rsp_ready            (amo_rsp_ready),
      .rsp_src              (amo_rsp_src),
      .rsp_id               (amo_rsp_id),
      .rsp_warp             (amo_rsp_warp),
      .rsp_old              (amo_rsp_old),
      .rsp_poison           (amo_rsp_poison),
      .rsp_write_error      (amo_rsp_write_error),
      .idle                 (amo_idle)
  );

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
      .issue      (replay_issue),
      .head_issued(replay_head_issued),
      .head_behind(replay_behind),
      .squash     (replay_squash),
      .lookup_line(t_flit.line),
      .lookup_hit (replay_hit),

      // the read error record of the miss handler names the failed sector
      .failed_valid (mshr_err_valid),
      .failed_line  (mshr_err.addr[RVM_ADDR_W-1:RVM_LINE_OFFSET_W]),
      .failed_sector(mshr_err.addr[RVM_LINE_OFFSET_W-1-:2]),
      .head_failed  (replay_head_failed)
  );

  rvm_l2_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_id            (slice_id),
      .next_set            (tag_read_set),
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
      .cmd_valid           (mshr_cmd_valid),
      .cmd_alloc           (mshr_cmd_alloc),
      .cmd_index           (mshr_cmd_index),
      .cmd_line            (t_line),
      .cmd_set             (t_set),
      .cmd_way             (mshr_cmd_way),
      .cmd_install         (mshr_cmd_install),
      .cmd_sys             (mshr_cmd_sys),
      .cmd_need            (mshr_cmd_need),
      .cmd_waiter_valid    (mshr_cmd_waiter),
      .cmd_waiter_src      (t_flit.src),
      .cmd_waiter_id       (t_flit.id),
      .cmd_waiter_sectors  (mshr_cmd_waiter_sectors),
      .cmd_write_valid     (mshr_cmd_write),
      .cmd_write_sector    (mshr_cmd_write_sector),
      .cmd_write_mask      (mshr_cmd_write_mask),
      .cmd_write_data      (mshr_cmd_write_data),
      .cmd_forward         (mshr_cmd_forward),
      .cmd_forward_mask    (mshr_cmd_forward_mask),
      .cmd_forward_poison  (mshr_cmd_forward_poison),
      .forward_valid       (mshr_forward_valid),
      .forward_index       (r_stage.forward_mshr),
      .forward_data        (wb_forward_data),
      .close_sys           (mshr_close_sys),
      .issue_hold          (mshr_issue_hold),
      .stage_urgent        (mshr_stage_urgent),
      .rd_req_valid        (rd_req_valid),
      .rd_req_ready        (rd_req_ready),
      .rd_req              (rd_req),
      .rd_rsp_valid        (rd_rsp_valid),
      .rd_rsp              (rd_rsp),
      .install_valid       (install_valid),
      .install_issue       (a_install),
      .install_done        (install_pass_done),
      .install_retry       (install_pass_retry),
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
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .lookup_line       (t_line),
      .match             (wb_match),
      .match_index       (wb_match_index),
      .match_open        (wb_match_open),
      .match_mask        (wb_match_mask),
      .match_poison      (wb_match_poison),
      .way_line          (way_line),
      .way_match         (wb_way_match),
      .match_awaiting    (wb_match_awaiting),
      .free_valid        (wb_free),
      .free_index        (wb_free_index),
      .cmd_valid         (wb_cmd_valid),
      .cmd_applied_alloc (wb_alloc_applied),
      .cmd_applied_index (wb_alloc_applied_index),
      .cmd_alloc         (wb_cmd_alloc),
      .cmd_index         (wb_cmd_index),
      .cmd_line          (wb_cmd_line),
      .cmd_line_mask     (wb_cmd_line_mask),
      .cmd_write_valid   (wb_cmd_write),
      .cmd_write_sector  (t_flit.sector),
      .cmd_write_mask    (t_flit.byte_mask),
      .cmd_write_data    (t_flit.data),
      .cmd_write_poison  (wb_cmd_poison),
      .cmd_ack_valid     (wb_cmd_ack),
      .cmd_ack_src       (t_flit.src),
      .cmd_ack_warp      (t_flit.warp),
      .cmd_ack_error     (wb_cmd_ack_error),
      .cmd_atomic        (wb_cmd_atomic),
      .forward_read      (wb_forward_read),
      .forward_index     (d_stage.forward_wb),
      .forward_data      (wb_forward_data),
      .issue_hold        (wb_issue_hold),
      .line_valid        (wb_line_valid),
      .line_index        (wb_line_index),
      .line_written      (wb_line_sectors),
      .line_data         (wb_line_data),
      .line_poison       (wb_line_poison),
      .drop_valid        (through_drop),
      .drop_index        (through_index),
      .drop_sector       (through_sector),
      .wr_req_valid      (wr_req_valid),
      .wr_req_ready      (wr_req_ready),
      .wr_req            (wr_req),
      .wr_data_valid     (wr_data_valid),
      .wr_data_ready     (wr_data_ready),
      .wr_data           (wr_data),
      .wr_rsp_valid      (wr_rsp_valid),
      .wr_rsp            (wr_rsp),
      .ack_valid         (ack_valid),
      .ack_ready         (ack_ready),
      .ack_dst           (ack_dst),
      .ack_warp          (ack_warp),
      .ack_status        (ack_status),
      .held_done         (wb_held_done),
      .held_failed       (wb_held_failed),
      .hold_release      (through_release),
      .hold_release_index(through_release_index),
      .err_valid         (wb_err_valid),
      .err               (wb_err),
      .released          (wb_released)
  );

  rvm_l2_rsp #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .JOBS      (Jobs)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_kind(r_stage.job_kind),
      .job_dst(r_stage.job_dst),
      .job_id(r_stage.job_id),
      .job_warp(r_stage.job_warp),
      .job_sectors(job_sectors),
      .job_status(job_status),
      .job_data(array_read),
      .job_count(job_count),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_dst(fill_dst),
      .fill_id(fill_id),
      .fill_sector(fill_sector),
      .fill_status(fill_status),
      .fill_data(fill_data),
      .ack_valid(ack_valid),
      .ack_ready(ack_ready),
      .ack_dst(ack_dst),
      .ack_warp(ack_warp),
      .ack_status(ack_status),
      .amo_valid(amo_rsp_valid),
      .amo_ready(amo_rsp_ready),
      .amo_dst(amo_rsp_src),
      .amo_id(amo_rsp_id),
      .amo_warp(amo_rsp_warp),
      .amo_status(amo_rsp_status),
      .amo_data(RVM_SECTOR_BITS'(amo_rsp_old)),
      .sysinv_pending(sysinv_pending),
      .sysinv_sent(sysinv_sent),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .rsp_credit(rsp_credit)
  );

  // error records and events
  rvm_err_rec_t                   tag_rec;
  logic                           tag_rec_valid;
  rvm_err_rec_t [RVM_SECTORS-1:0] data_rec;
  logic         [RVM_SECTORS-1:0] data_rec_valid;

  rvm_l2_events #(
      .CFG(CFG)
  ) u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .t_valid           (t_valid),
      .t_kind            (t_kind),
      .t_replay          (t_replay),
      .t_flit_kind       (t_flit.kind),
      .t_set             (t_set),
      .lookup_hit        (lookup_hit),
      .replay_push       (replay_push),
      .tag_error         (tag_error),
      .tag_single        (tag_single),
      .tag_double        (tag_double),
      .tag_syndrome      (tag_syndrome),
      .r_valid           (r_valid),
      .r_op              (r_stage.op),
      .r_poison          (r_stage.poison),
      .r_line            (r_stage.line),
      .checked           (checked),
      .array_single      (array_single),
      .array_double      (array_double),
      .array_syndrome    (array_syndrome),
      .lock_result_double(lock_result_double),
      .lock_result_scrub (lock_result_scrub),
      .sweep_busy        (sweep_busy),
      .wb_line_poison    (wb_line_poison),
      .wb_err_valid      (wb_err_valid),
      .wb_err_type       (wb_err.event_type),
      .scrub_walk_done   (scrub_walk_done),
      .record_room       (record_room),
      .tag_rec_valid     (tag_rec_valid),
      .tag_rec           (tag_rec),
      .data_rec_valid    (data_rec_valid),
      .data_rec          (data_rec),
      .pipe_ready        (pipe_ready),
      .mshr_issue_hold   (mshr_issue_hold),
      .wb_issue_hold     (wb_issue_hold),
      .events            (events)
  );

  rvm_l2_errq #(
      .SOURCES(3 + RVM_SECTORS),
      .DEPTH  (8)
  ) u_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .rec_valid({wb_err_valid, mshr_err_valid, data_rec_valid, tag_rec_valid}),
      .rec      ({wb_err, mshr_err, data_rec, tag_rec}),
      .rec_room (record_room),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err      (err),
      .dropped  (err_dropped)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      t_set_lock == t_set && t_set_amo == t_set && t_set_decide == t_set)
  else $error("rvm_l2_slice: a copy of the update stage's set differs from it");

  // system-shared flags as they would be if written in the update stage itself
  logic [Sets-1:0] set_has_sys_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_has_sys_now <= '0;
    end else if (set_write) begin
      set_has_sys_now[t_set] <= 1'b0;
      for (int w = 0; w < Ways; w++) begin
        if (next_entry[w].sys && next_entry[w].valid != '0) set_has_sys_now[t_set] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (set_has_sys_now != '0) |-> sys_present)
  else $error("rvm_l2_slice: system-shared line present but not flagged");

  // a request never passes a replay entry of its line pushed the cycle before
  logic      pushed_before;
  rvm_line_t pushed_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pushed_before <= 1'b0;
    else pushed_before <= replay_push;
  end

  always_ff @(posedge clk) pushed_line <= t_flit.line;

  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_REQ && !t_replay && t_flit.kind != RVM_REQ_SYSINV && pushed_before
      && pushed_line == t_flit.line |-> do_replay || do_park)
  else $error("rvm_l2_slice: request passed the replay entry of its line pushed the cycle before");

  // the atomic counts lower late, but never below an atomic still in the update stage
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_REQ && t_flit.kind == RVM_REQ_ATOMIC |-> !amo_idle)
  else $error("rvm_l2_slice: atomic unit idle with an atomic in the update stage");
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_bubble_pass && t_valid |-> t_kind == PASS_REQ && t_flit.kind == RVM_REQ_ATOMIC
      && !(t_next_valid && t_next.access))
  else $error("rvm_l2_slice: pass in an atomic result slot reads the array");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_next_valid && t_next.op == DOP_ATOMIC && !t_next.access |-> amo_follow_ways[t_next.way])
  else $error("rvm_l2_slice: atomic skips its read without an older atomic on its sector");
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && t_kind == PASS_REQ && t_flit.kind == RVM_REQ_ATOMIC && t_next_valid
      && t_next.job |-> t_next.op == DOP_NONE && t_next.job_kind == RVM_RSP_ATOMIC && replay_pop
      && !mshr_cmd && !wb_cmd && !lock_alloc)
  else $error("rvm_l2_slice: atomic answered for a failed fill stayed queued or changed state");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_squash |-> !t_next_valid && !replay_pop && !replay_push)
  else $error("rvm_l2_slice: squashed replay changed state");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_REQ && t_replay && do_replay && amo_line_hit
      |-> ##[0:7] replay_woken)
  else $error("rvm_l2_slice: replay head not woken after the atomic ahead of it left its line");
  for (genvar i = 0; i < 4; i++) begin : gen_amo_busy
    assert property (@(posedge clk) disable iff (!rst_n)
        amo_busy_valid[i] && d_valid && d_stage.access && d_stage.op != DOP_ATOMIC
        && d_stage.set == SetW'(amo_busy_key[i].set) && d_stage.way == WayW'(amo_busy_key[i].way)
        |-> !d_stage.sectors[amo_busy_key[i].sector])
    else $error("rvm_l2_slice: array access to a sector with an atomic in flight");
  end
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_count < JobCountW'(Jobs))
  else $error("rvm_l2_slice: response job queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=> err_valid);
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && mshr_cmd && mshr_cmd_alloc |-> mshr_free);
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && wb_cmd && wb_cmd_alloc |-> wb_free);
`endif

endmodule
