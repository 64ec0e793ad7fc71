package rvm_l1_pipe_pkg;
  import rvm_pkg::*;

  // kinds of pass through the L1 tag and data pipeline
  typedef enum logic [2:0] {
    PASS_LOAD,
    PASS_STORE,
    PASS_ATOMIC,
    PASS_FILL,
    PASS_SHARED
  } rvm_l1_pass_e;

  // the pipe hands its own pass and bank plan structs to the stage units, and these copies for the
  // default configuration are only the parameter defaults that let a unit elaborate alone
  localparam int unsigned RVM_L1_INDEX_W = $clog2(RVM_CFG_DEFAULT.l1_mshrs);
  localparam int unsigned RVM_L1_WAITER_W = $clog2(RVM_SECTORS * RVM_CFG_DEFAULT.l1_waiters);
  localparam int unsigned RVM_L1_BANKS = RVM_CFG_DEFAULT.l1_banks;
  localparam int unsigned RVM_L1_ROW_W = $clog2(RVM_CFG_DEFAULT.l1_ways * RVM_CFG_DEFAULT.l1_sets);

  typedef struct packed {
    rvm_l1_pass_e               kind;
    logic                       retry;
    logic                       rmw;
    logic [RVM_PRT_W-1:0]       prt;
    rvm_warp_t                  warp;
    rvm_size_e                  size;
    rvm_scope_e                 scope;
    rvm_policy_e                policy;
    logic                       sys_shared;
    rvm_amo_e                   amo;
    rvm_lane_mask_t             lanes;
    rvm_line_t                  line;
    rvm_sector_mask_t           sectors;
    logic [1:0][4:0]            amo_lane;
    logic [1:0]                 amo_valid;
    logic [1:0][2:0]            amo_word;
    logic [RVM_L1_INDEX_W-1:0]  mshr;
    logic [RVM_L1_WAITER_W-1:0] waiter;
    logic                       first;
    logic                       last;
  } rvm_l1_pass_t;

  typedef struct packed {
    logic [RVM_L1_BANKS-1:0]                   enable;
    logic [RVM_L1_BANKS-1:0]                   write;
    logic [RVM_L1_BANKS-1:0][RVM_L1_ROW_W-1:0] row;
    logic [RVM_L1_BANKS-1:0][31:0]             data;
    logic [RVM_L1_BANKS-1:0][3:0]              byte_enable;
  } rvm_l1_plan_t;

endpackage
