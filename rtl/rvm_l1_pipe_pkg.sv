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

  // request flit decided in H, on its way to the sender
  typedef struct packed {
    rvm_req_kind_e             kind;
    logic [RVM_FLIT_ID_W-1:0]  id;
    rvm_sector_mask_t          sectors;
    rvm_line_t                 line;
    rvm_warp_t                 warp;
    rvm_scope_e                scope;
    rvm_policy_e               policy;
    logic                      sys_shared;
    rvm_amo_e                  amo;
    logic                      wide;
    logic [1:0]                amo_valid;
    logic [1:0][2:0]           amo_word;
    logic [1:0][4:0]           amo_lane;
    logic [RVM_PRT_W-1:0]      prt;
    rvm_lane_mask_t            lanes;
    logic [RVM_LINE_BYTES-1:0] byte_mask;
    logic [RVM_LINE_BITS-1:0]  data;
  } rvm_l1_send_t;

  // request as T, C and H carry it, without the shared-memory offsets and the upper data half,
  // which only the shared-memory unit reads, from the coalescer's request itself
  typedef struct packed {
    logic [RVM_PRT_W-1:0]      prt;
    rvm_warp_t                 warp;
    rvm_op_e                   op;
    rvm_space_e                space;
    rvm_size_e                 size;
    rvm_scope_e                scope;
    rvm_policy_e               policy;
    logic                      sys_shared;
    rvm_amo_e                  amo;
    rvm_lane_mask_t            lanes;
    rvm_line_t                 line;
    rvm_sector_mask_t          sectors;
    logic [RVM_LINE_BYTES-1:0] byte_mask;
    logic [1:0][4:0]           amo_lane;
    logic [1:0]                amo_valid;
    logic [RVM_LINE_BITS-1:0]  data;
  } rvm_l1_line_req_t;

  // beats of the sender toward the beat arbiter of the access unit: a store's answer, and an
  // atomic's return before its status is spread over its lanes
  typedef struct packed {
    logic [RVM_PRT_W-1:0] prt;
    rvm_lane_mask_t       lanes;
  } rvm_l1_store_beat_t;

  typedef struct packed {
    logic [RVM_PRT_W-1:0] prt;
    rvm_lane_mask_t       lanes;
    logic [1:0][4:0]      amo_lane;
    logic [1:0]           amo_valid;
    rvm_err_e             status;
    logic [127:0]         data;
  } rvm_l1_amo_beat_t;

  // what D and R read of a pass
  typedef struct packed {
    logic [RVM_PRT_W-1:0] prt;
    rvm_warp_t            warp;
    rvm_scope_e           scope;
    rvm_policy_e          policy;
    logic                 sys_shared;
    rvm_lane_mask_t       lanes;
    rvm_line_t            line;
    rvm_sector_mask_t     sectors;
  } rvm_l1_bank_req_t;

  typedef struct packed {
    rvm_l1_pass_e     kind;
    logic             rmw;
    logic             last;
    rvm_l1_bank_req_t req;
  } rvm_l1_bank_pass_t;

  // what admission and the access unit read of a pass in T, C or H
  typedef struct packed {
    rvm_l1_pass_e kind;
    logic         retry;
    logic         rmw;
    rvm_warp_t    warp;
    rvm_line_t    line;
  } rvm_l1_pass_head_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the offsets and the upper data half are left out
  function automatic rvm_l1_line_req_t rvm_l1_line_req(input rvm_l1_lreq_t lreq);
    return '{
        prt: lreq.prt,
        warp: lreq.warp,
        op: lreq.op,
        space: lreq.space,
        size: lreq.size,
        scope: lreq.scope,
        policy: lreq.policy,
        sys_shared: lreq.sys_shared,
        amo: lreq.amo,
        lanes: lreq.lanes,
        line: lreq.line,
        sectors: lreq.sectors,
        byte_mask: lreq.byte_mask,
        amo_lane: lreq.amo_lane,
        amo_valid: lreq.amo_valid,
        data: lreq.data[RVM_LINE_BITS-1:0]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pass and bank plan of the pipeline, sized by the configuration. The class only scopes these
  // types inside the package, so its name need not match the file.
  // verilator lint_off DECLFILENAME
  virtual class rvm_l1_pipe_types #(
      parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
  );
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs);
    localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters);
    localparam int unsigned Banks = CFG.l1_banks;
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets);

    typedef struct packed {
      rvm_l1_pass_e       kind;
      logic               retry;
      logic               rmw;
      logic [1:0][2:0]    amo_word;
      logic [IndexW-1:0]  mshr;
      logic [WaiterW-1:0] waiter;
      logic               first;
      logic               last;
      rvm_l1_line_req_t   req;
    } pass_t;

    typedef struct packed {
      logic [Banks-1:0]           enable;
      logic [Banks-1:0]           write;
      logic [Banks-1:0][RowW-1:0] row;
      logic [Banks-1:0][31:0]     data;
      logic [Banks-1:0][3:0]      byte_enable;
    } plan_t;
  endclass
  // verilator lint_on DECLFILENAME

endpackage
