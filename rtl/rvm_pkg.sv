package rvm_pkg;

  // configuration
  typedef struct packed {
    int unsigned num_sms;
    int unsigned num_slices;
    int unsigned num_ports;
    int unsigned num_lanes;
    int unsigned num_warps;
    int unsigned l1_ways;
    int unsigned l1_sets;
    int unsigned l1_banks;
    int unsigned l1_mshrs;
    int unsigned l1_waiters;
    int unsigned l1_amo_slots;
    int unsigned l1_prt_entries;
    int unsigned l1_credits;
    int unsigned l2_sets;
    int unsigned l2_ways;
    int unsigned l2_mshrs;
    int unsigned l2_waiters;
    int unsigned l2_wb_entries;
    int unsigned l2_in_depth;
    int unsigned l2_replay_depth;
    int unsigned xbar_buf_depth;
    int unsigned xbar_starve_limit;
    int unsigned rd_sectors;
    int unsigned rd_ids;
    int unsigned wr_ids;
    int unsigned err_queue_depth;
  } rvm_cfg_t;

  localparam rvm_cfg_t RVM_CFG_DEFAULT = '{
      num_sms: 16,
      num_slices: 16,
      num_ports: 8,
      num_lanes: 32,
      num_warps: 48,
      l1_ways: 4,
      l1_sets: 256,
      l1_banks: 32,
      l1_mshrs: 32,
      l1_waiters: 8,
      l1_amo_slots: 32,
      l1_prt_entries: 64,
      l1_credits: 16,
      l2_sets: 128,
      l2_ways: 16,
      l2_mshrs: 32,
      l2_waiters: 16,
      l2_wb_entries: 16,
      l2_in_depth: 8,
      l2_replay_depth: 16,
      xbar_buf_depth: 16,
      xbar_starve_limit: 32,
      rd_sectors: 160,
      rd_ids: 64,
      wr_ids: 32,
      err_queue_depth: 16
  };

  // two SMs, two slices and one port from the same RTL
  /* verilator lint_off UNUSEDPARAM */  // used by the two-SM wrapper and the testbenches
  localparam rvm_cfg_t RVM_CFG_SMALL = '{
      num_sms: 2,
      num_slices: 2,
      num_ports: 1,
      num_lanes: 32,
      num_warps: 48,
      l1_ways: 4,
      l1_sets: 256,
      l1_banks: 32,
      l1_mshrs: 32,
      l1_waiters: 8,
      l1_amo_slots: 32,
      l1_prt_entries: 64,
      l1_credits: 16,
      l2_sets: 128,
      l2_ways: 16,
      l2_mshrs: 32,
      l2_waiters: 16,
      l2_wb_entries: 16,
      l2_in_depth: 8,
      l2_replay_depth: 16,
      xbar_buf_depth: 16,
      xbar_starve_limit: 32,
      rd_sectors: 160,
      rd_ids: 64,
      wr_ids: 32,
      err_queue_depth: 16
  };
  /* verilator lint_on UNUSEDPARAM */

  // fixed widths of the shared types, sized for the largest configuration
  localparam int unsigned RVM_ADDR_W = 40;
  localparam int unsigned RVM_LINE_BYTES = 128;
  localparam int unsigned RVM_SECTOR_BYTES = 32;
  localparam int unsigned RVM_SECTORS = 4;
  localparam int unsigned RVM_LINE_OFFSET_W = 7;
  localparam int unsigned RVM_LINE_W = RVM_ADDR_W - RVM_LINE_OFFSET_W;
  localparam int unsigned RVM_LANES = 32;
  localparam int unsigned RVM_WARP_W = 6;
  localparam int unsigned RVM_WARPS = 48;
  localparam int unsigned RVM_TAG_W = 8;
  localparam int unsigned RVM_SM_W = 4;
  localparam int unsigned RVM_SLICE_W = 4;
  localparam int unsigned RVM_PRT_W = 6;
  localparam int unsigned RVM_FLIT_ID_W = 6;
  localparam int unsigned RVM_SHARED_OFFSET_W = 17;
  localparam int unsigned RVM_SECTOR_BITS = 256;
  localparam int unsigned RVM_LINE_BITS = 1024;
  localparam int unsigned RVM_AXI_ID_W = 8;
  localparam int unsigned RVM_AXI_DATA_W = 256;
  localparam int unsigned RVM_APB_ADDR_W = 12;

  typedef logic [RVM_ADDR_W-1:0] rvm_addr_t;
  typedef logic [RVM_LINE_W-1:0] rvm_line_t;
  typedef logic [RVM_WARP_W-1:0] rvm_warp_t;
  typedef logic [RVM_SECTORS-1:0] rvm_sector_mask_t;
  typedef logic [RVM_SECTOR_BYTES-1:0] rvm_sector_be_t;
  typedef logic [RVM_SECTOR_BITS-1:0] rvm_sector_data_t;
  typedef logic [RVM_LANES-1:0] rvm_lane_mask_t;
  typedef logic [RVM_WARPS-1:0] rvm_warp_mask_t;

  // sm request fields
  typedef enum logic [2:0] {
    RVM_OP_LOAD   = 3'd0,
    RVM_OP_STORE  = 3'd1,
    RVM_OP_ATOMIC = 3'd2,
    RVM_OP_FENCE  = 3'd3
  } rvm_op_e;

  typedef enum logic {
    RVM_SPACE_GLOBAL = 1'b0,
    RVM_SPACE_SHARED = 1'b1
  } rvm_space_e;

  typedef enum logic [1:0] {
    RVM_SIZE_1 = 2'd0,
    RVM_SIZE_2 = 2'd1,
    RVM_SIZE_4 = 2'd2,
    RVM_SIZE_8 = 2'd3
  } rvm_size_e;

  typedef enum logic [1:0] {
    RVM_SCOPE_WG       = 2'd0,
    RVM_SCOPE_DEV      = 2'd1,
    RVM_SCOPE_SYS      = 2'd2,
    RVM_SCOPE_RESERVED = 2'd3
  } rvm_scope_e;

  typedef enum logic [1:0] {
    RVM_POL_NORMAL   = 2'd0,
    RVM_POL_STREAM   = 2'd1,
    RVM_POL_UNCACHED = 2'd2,
    RVM_POL_RESERVED = 2'd3
  } rvm_policy_e;

  typedef enum logic [3:0] {
    RVM_AMO_ADD  = 4'd0,
    RVM_AMO_SMIN = 4'd1,
    RVM_AMO_SMAX = 4'd2,
    RVM_AMO_UMIN = 4'd3,
    RVM_AMO_UMAX = 4'd4,
    RVM_AMO_AND  = 4'd5,
    RVM_AMO_OR   = 4'd6,
    RVM_AMO_XOR  = 4'd7,
    RVM_AMO_EXCH = 4'd8,
    RVM_AMO_CAS  = 4'd9,
    RVM_AMO_FADD = 4'd10
  } rvm_amo_e;

  typedef enum logic [1:0] {
    RVM_SEM_ACQUIRE  = 2'd0,
    RVM_SEM_RELEASE  = 2'd1,
    RVM_SEM_ACQ_REL  = 2'd2,
    RVM_SEM_RESERVED = 2'd3
  } rvm_sem_e;

  // per-lane and request status
  typedef enum logic [3:0] {
    RVM_ERR_NONE      = 4'd0,
    RVM_ERR_APERTURE  = 4'd1,
    RVM_ERR_MISALIGN  = 4'd2,
    RVM_ERR_ATOMIC    = 4'd3,
    RVM_ERR_SHARED    = 4'd4,
    RVM_ERR_MALFORMED = 4'd5,
    RVM_ERR_DATA      = 4'd6,
    RVM_ERR_WRITE     = 4'd7
  } rvm_err_e;

  typedef struct packed {
    rvm_addr_t   addr;
    logic [63:0] data;
    logic [63:0] compare;
  } rvm_lane_t;

  typedef struct packed {
    rvm_warp_t                    warp;
    logic [RVM_TAG_W-1:0]         tag;
    rvm_op_e                      op;
    rvm_space_e                   space;
    rvm_size_e                    size;
    rvm_scope_e                   scope;
    rvm_policy_e                  policy;
    logic                         sys_shared;
    rvm_amo_e                     amo;
    rvm_sem_e                     sem;
    rvm_lane_mask_t               lane_mask;
    rvm_lane_t [RVM_LANES-1:0]    lane;
  } rvm_sm_req_t;

  // a response carries a beat, fence completions, or both
  typedef struct packed {
    logic                         beat_valid;
    rvm_warp_t                    warp;
    logic [RVM_TAG_W-1:0]         tag;
    logic                         last;
    rvm_err_e                     status;
    rvm_lane_mask_t               lane_mask;
    rvm_err_e [RVM_LANES-1:0]     lane_err;
    logic [RVM_LANES-1:0][63:0]   lane_data;
    rvm_warp_mask_t               fence_done;
    rvm_warp_mask_t               fence_error;
  } rvm_sm_rsp_t;

  // l1 internal: coalescer to pipeline
  typedef struct packed {
    logic [RVM_SHARED_OFFSET_W-1:0] offset;
  } rvm_shared_lane_t;

  typedef struct packed {
    logic [RVM_PRT_W-1:0]           prt;
    rvm_warp_t                      warp;
    rvm_op_e                        op;
    rvm_space_e                     space;
    rvm_size_e                      size;
    rvm_scope_e                     scope;
    rvm_policy_e                    policy;
    logic                           sys_shared;
    rvm_amo_e                       amo;
    rvm_lane_mask_t                 lanes;
    rvm_line_t                      line;
    rvm_sector_mask_t               sectors;
    logic [RVM_LINE_BYTES-1:0]      byte_mask;
    logic [1:0][4:0]                amo_lane;
    logic [1:0]                     amo_valid;
    logic [RVM_LANES-1:0][RVM_SHARED_OFFSET_W-1:0] shared_offset;
    logic [2*RVM_LINE_BITS-1:0]     data;
  } rvm_l1_lreq_t;

  // l1 internal: beats toward the response assembly
  typedef enum logic [2:0] {
    RVM_BEAT_LINE   = 3'd0,
    RVM_BEAT_LANES  = 3'd1,
    RVM_BEAT_STORE  = 3'd2,
    RVM_BEAT_ERROR  = 3'd3,
    RVM_BEAT_SHARED = 3'd4
  } rvm_beat_e;

  typedef struct packed {
    logic [RVM_PRT_W-1:0]         prt;
    rvm_beat_e                    kind;
    rvm_lane_mask_t               lanes;
    rvm_err_e [RVM_LANES-1:0]     lane_err;
    logic [1:0][4:0]              amo_lane;
    logic [1:0]                   amo_valid;
    rvm_sector_mask_t             sector_err;
    logic [2*RVM_LINE_BITS-1:0]   data;
  } rvm_l1_beat_t;

  // pending request table entry written by the coalescer
  typedef struct packed {
    rvm_warp_t                                   warp;
    logic [RVM_TAG_W-1:0]                        tag;
    rvm_op_e                                     op;
    rvm_size_e                                   size;
    logic [RVM_LANES-1:0][RVM_LINE_OFFSET_W-1:0] offset;
  } rvm_prt_entry_t;

  // l1 internal: fences and their completions
  typedef struct packed {
    rvm_warp_t            warp;
    logic [RVM_TAG_W-1:0] tag;
    rvm_scope_e           scope;
    rvm_sem_e             sem;
  } rvm_l1_fence_t;

  typedef struct packed {
    rvm_warp_t            warp;
    logic [RVM_TAG_W-1:0] tag;
    rvm_err_e             status;
  } rvm_l1_fence_rsp_t;

  // request network flit
  typedef enum logic [1:0] {
    RVM_REQ_READ   = 2'd0,
    RVM_REQ_WRITE  = 2'd1,
    RVM_REQ_ATOMIC = 2'd2,
    RVM_REQ_SYSINV = 2'd3
  } rvm_req_kind_e;

  typedef struct packed {
    rvm_req_kind_e              kind;
    logic [RVM_SM_W-1:0]        src;
    logic [RVM_SLICE_W-1:0]     dst;
    logic [RVM_FLIT_ID_W-1:0]   id;
    rvm_warp_t                  warp;
    rvm_line_t                  line;
    rvm_sector_mask_t           sectors;
    logic [1:0]                 sector;
    rvm_sector_be_t             byte_mask;
    rvm_scope_e                 scope;
    rvm_policy_e                policy;
    logic                       sys_shared;
    rvm_amo_e                   amo;
    logic                       amo_wide;
    logic [1:0]                 amo_valid;
    logic [1:0][2:0]            amo_word;
    rvm_sector_data_t           data;
  } rvm_req_flit_t;

  // response network flit
  typedef enum logic [1:0] {
    RVM_RSP_FILL   = 2'd0,
    RVM_RSP_ACK    = 2'd1,
    RVM_RSP_ATOMIC = 2'd2,
    RVM_RSP_SYSINV = 2'd3
  } rvm_rsp_kind_e;

  typedef struct packed {
    rvm_rsp_kind_e              kind;
    logic [RVM_SM_W-1:0]        dst;
    logic                       port;
    logic [RVM_FLIT_ID_W-1:0]   id;
    rvm_warp_t                  warp;
    logic [1:0]                 sector;
    rvm_err_e                   status;
    rvm_sector_data_t           data;
  } rvm_rsp_flit_t;

  // axi4 channels
  typedef struct packed {
    logic [RVM_AXI_ID_W-1:0] id;
    rvm_addr_t               addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
  } rvm_axi_ar_t;

  typedef rvm_axi_ar_t rvm_axi_aw_t;

  typedef struct packed {
    logic [RVM_AXI_DATA_W-1:0]   data;
    logic [RVM_AXI_DATA_W/8-1:0] strb;
    logic                        last;
    logic                        user;
  } rvm_axi_w_t;

  typedef struct packed {
    logic [RVM_AXI_ID_W-1:0] id;
    logic [1:0]              resp;
  } rvm_axi_b_t;

  typedef struct packed {
    logic [RVM_AXI_ID_W-1:0]   id;
    logic [RVM_AXI_DATA_W-1:0] data;
    logic [1:0]                resp;
    logic                      last;
    logic                      user;
  } rvm_axi_r_t;

  localparam logic [1:0] RVM_AXI_OKAY = 2'b00;
  /* verilator lint_off UNUSEDPARAM */  // named for the memory model of the testbench
  localparam logic [1:0] RVM_AXI_SLVERR = 2'b10;
  localparam logic [1:0] RVM_AXI_DECERR = 2'b11;
  /* verilator lint_on UNUSEDPARAM */
  localparam logic [1:0] RVM_AXI_INCR = 2'b01;
  localparam logic [2:0] RVM_AXI_SIZE_32B = 3'd5;

  // slice to memory port
  localparam int unsigned RVM_L2_MSHR_W = 5;
  localparam int unsigned RVM_L2_WB_W = 4;

  typedef struct packed {
    logic [RVM_L2_MSHR_W-1:0] mshr;
    rvm_line_t                line;
    logic [1:0]               first;
    logic [1:0]               beats;
  } rvm_mem_rd_req_t;

  typedef struct packed {
    logic [RVM_L2_MSHR_W-1:0] mshr;
    logic [1:0]               sector;
    rvm_sector_data_t         data;
    logic                     error;
    logic [1:0]               resp;
    logic                     poison;
  } rvm_mem_rd_rsp_t;

  typedef struct packed {
    logic [RVM_L2_WB_W-1:0] entry;
    rvm_line_t              line;
    logic [1:0]             first;
    logic [1:0]             beats;
  } rvm_mem_wr_req_t;

  typedef struct packed {
    rvm_sector_data_t data;
    rvm_sector_be_t   strb;
    logic             poison;
    logic             last;
  } rvm_mem_wr_data_t;

  typedef struct packed {
    logic [RVM_L2_WB_W-1:0] entry;
    logic                   error;
  } rvm_mem_wr_rsp_t;

  // slice to atomic unit
  typedef struct packed {
    logic [6:0] set;
    logic [3:0] way;
    logic [1:0] sector;
  } rvm_l2_amo_key_t;

  typedef struct packed {
    rvm_l2_amo_key_t        key;
    rvm_amo_e               amo;
    logic                   wide;
    logic [1:0]             lane_valid;
    logic [1:0][2:0]        word;
    logic [1:0][63:0]       operand;
    logic [1:0][63:0]       compare;
    rvm_sector_data_t       sector_data;
    logic                   poison;
    logic [RVM_SM_W-1:0]    src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_warp_t              warp;
  } rvm_l2_amo_op_t;

  typedef struct packed {
    rvm_l2_amo_key_t        key;
    rvm_sector_data_t       sector_data;
    logic [1:0][63:0]       old_value;
    logic [1:0]             lane_valid;
    logic                   poison;
    logic [RVM_SM_W-1:0]    src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_warp_t              warp;
  } rvm_l2_amo_result_t;

  // error records
  typedef enum logic [3:0] {
    RVM_EV_MALFORMED   = 4'd0,
    RVM_EV_L1_PARITY   = 4'd1,
    RVM_EV_SHM_PARITY  = 4'd2,
    RVM_EV_ECC_SINGLE  = 4'd3,
    RVM_EV_ECC_DOUBLE  = 4'd4,
    RVM_EV_TAG_SINGLE  = 4'd5,
    RVM_EV_TAG_DOUBLE  = 4'd6,
    RVM_EV_AXI_READ    = 4'd7,
    RVM_EV_POISON_READ = 4'd8,
    RVM_EV_AXI_WRITE   = 4'd9,
    RVM_EV_LOST_WRITE  = 4'd10,
    RVM_EV_POISON_WRITE = 4'd11
  } rvm_event_e;

  typedef enum logic [1:0] {
    RVM_UNIT_L1    = 2'd0,
    RVM_UNIT_SLICE = 2'd1,
    RVM_UNIT_PORT  = 2'd2
  } rvm_unit_e;

  typedef struct packed {
    rvm_event_e          event_type;
    rvm_unit_e           unit;
    logic [3:0]          index;
    logic                warp_valid;
    rvm_warp_t           warp;
    logic                uncontained;
    rvm_addr_t           addr;
    logic [7:0]          syndrome;
  } rvm_err_rec_t;

  // maintenance operations and the slice sweeps that carry them out
  typedef enum logic [1:0] {
    RVM_MAINT_WB_ALL    = 2'd0,
    RVM_MAINT_INV_ALL   = 2'd1,
    RVM_MAINT_INV_RANGE = 2'd2,
    RVM_MAINT_RESERVED  = 2'd3
  } rvm_maint_op_e;

  // lines from base to limit inclusive when ranged, every line otherwise
  typedef struct packed {
    logic      invalidate;
    logic      ranged;
    rvm_line_t base;
    rvm_line_t limit;
  } rvm_sweep_cmd_t;

  // event counter increments, one cycle each
  typedef struct packed {
    logic hit;
    logic miss;
    logic parity;
  } rvm_l1_events_t;

  typedef struct packed {
    logic hit;
    logic miss;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic replay;
    logic scrub_pass;
    logic scrub_corrected;
    logic scrub_uncorrectable;
    logic maint_error;
  } rvm_l2_events_t;

  // records a source could not hold, counted as overflow
  localparam int unsigned RVM_ERR_DROP_W = 2;
  typedef logic [RVM_ERR_DROP_W-1:0] rvm_err_drop_t;

  // slice selection, two xor hashes of the line address
  function automatic logic [RVM_SLICE_W-1:0] rvm_slice_of(input rvm_line_t line,
                                                          input logic hash_select,
                                                          input int unsigned slice_bits,
                                                          input int unsigned set_bits);
    logic [RVM_SLICE_W-1:0] folded;
    logic [RVM_SLICE_W-1:0] mask;
    mask = RVM_SLICE_W'((1 << slice_bits) - 1);
    folded = line[RVM_SLICE_W-1:0] ^ line[slice_bits+set_bits+:RVM_SLICE_W];
    if (hash_select) begin
      folded = folded ^ line[slice_bits+set_bits+RVM_SLICE_W+:RVM_SLICE_W]
             ^ line[slice_bits+set_bits+2*RVM_SLICE_W+:RVM_SLICE_W];
    end
    return folded & mask;
  endfunction

endpackage
