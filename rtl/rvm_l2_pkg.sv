package rvm_l2_pkg;
  import rvm_pkg::*;

  // passes through the tag pipeline
  typedef enum logic [2:0] {
    PASS_REQ,
    PASS_LOCK,
    PASS_INSTALL,
    PASS_SWEEP,
    PASS_MAINT,
    PASS_SCRUB
  } rvm_l2_pass_e;

  // data array use of a pass
  typedef enum logic [2:0] {
    DOP_NONE,
    DOP_READ,
    DOP_RMW,
    DOP_FIX_READ,
    DOP_EVICT,
    DOP_WRITE,
    DOP_ATOMIC,
    DOP_SCRUB
  } rvm_l2_data_op_e;

  // sector locks of read-modify-writes and corrections
  typedef enum logic [2:0] {
    LOCK_FREE,
    LOCK_ISSUE_READ,
    LOCK_READING,
    LOCK_WRITE_READY,
    LOCK_WRITING
  } rvm_l2_lock_state_e;

  // tag entry and data stage pass of a slice, sized by the configuration. The class only scopes
  // these types inside the package, so its name need not match the file.
  // verilator lint_off DECLFILENAME
  virtual class rvm_l2_slice_types #(
      parameter rvm_cfg_t    CFG    = RVM_CFG_DEFAULT,
      parameter int unsigned LOCK_W = 3
  );
    localparam int unsigned SetW = $clog2(CFG.l2_sets);
    localparam int unsigned WayW = $clog2(CFG.l2_ways);
    localparam int unsigned TagW = RVM_LINE_W - SetW;

    typedef struct packed {
      logic [TagW-1:0]  tag;
      logic             sys;
      rvm_sector_mask_t poison;
      rvm_sector_mask_t dirty;
      rvm_sector_mask_t valid;
    } entry_t;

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
      logic                       clean;
      logic [LOCK_W-1:0]          lock;
      logic                       lock_merge;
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
      logic                       through;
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

    // outcome of the update decision, as each pass kind decides it
    typedef struct packed {
      entry_t [CFG.l2_ways-1:0]           next_entry;
      logic                               lru_write;
      logic                               do_replay;
      logic                               do_park;
      logic                               allocate_victim;
      logic                               write_back;
      entry_t                             fresh;
      logic                               t_next_valid;
      stage_t                             t_next;
      rvm_sector_data_t [RVM_SECTORS-1:0] t_write_data;
      logic                               mshr_cmd;
      logic                               mshr_cmd_alloc;
      logic [RVM_L2_MSHR_W-1:0]           mshr_cmd_index;
      logic [WayW-1:0]                    mshr_cmd_way;
      logic                               mshr_cmd_install;
      rvm_sector_mask_t                   mshr_cmd_need;
      logic                               mshr_cmd_waiter;
      rvm_sector_mask_t                   mshr_cmd_waiter_sectors;
      logic                               mshr_cmd_write;
      logic                               mshr_cmd_forward;
      logic [RVM_LINE_BYTES-1:0]          mshr_cmd_forward_mask;
      rvm_sector_mask_t                   mshr_cmd_forward_poison;
      logic                               wb_cmd;
      logic                               wb_cmd_alloc;
      logic [RVM_L2_WB_W-1:0]             wb_cmd_index;
      rvm_line_t                          wb_cmd_line;
      logic [RVM_LINE_BYTES-1:0]          wb_cmd_line_mask;
      logic                               wb_cmd_write;
      logic                               wb_cmd_poison;
      logic                               wb_cmd_ack;
      logic                               wb_cmd_ack_error;
      logic                               wb_cmd_atomic;
      logic                               lock_alloc;
      logic                               lock_alloc_fix;
      logic                               lock_alloc_allocate;
      logic                               lock_alloc_dirty;
      logic                               lock_alloc_clean;
      logic                               lock_alloc_ready;
      logic [1:0]                         lock_alloc_sector;
      logic [WayW-1:0]                    lock_alloc_way;
      logic                               lock_merge;
      logic                               lock_done;
      logic                               lock_park;
      logic                               lock_retry;
      logic                               lock_rebuild;
      logic                               install_done;
      logic                               install_retry;
      logic                               sysinv_start;
      logic                               sysinv_queue;
      logic                               sysinv_now;
      logic                               sweep_finish;
      logic                               maint_retry;
      logic                               scrub_retry;
    } decision_t;
  endclass
  // verilator lint_on DECLFILENAME

endpackage
