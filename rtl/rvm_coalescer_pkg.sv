package rvm_coalescer_pkg;
  import rvm_pkg::*;

  // request as the control unit sees it, without the lane data that the byte lanes hold
  typedef struct packed {
    rvm_warp_t                 warp;
    logic [RVM_TAG_W-1:0]      tag;
    rvm_op_e                   op;
    rvm_space_e                space;
    rvm_size_e                 size;
    rvm_scope_e                scope;
    rvm_policy_e               policy;
    logic                      sys_shared;
    rvm_amo_e                  amo;
    rvm_sem_e                  sem;
    rvm_lane_mask_t            lane_mask;
    rvm_addr_t [RVM_LANES-1:0] addr;
  } rvm_coalescer_req_t;

  // line request without its byte mask and data
  typedef struct packed {
    logic [RVM_PRT_W-1:0]                          prt;
    rvm_warp_t                                     warp;
    rvm_op_e                                       op;
    rvm_space_e                                    space;
    rvm_size_e                                     size;
    rvm_scope_e                                    scope;
    rvm_policy_e                                   policy;
    logic                                          sys_shared;
    rvm_amo_e                                      amo;
    rvm_lane_mask_t                                lanes;
    rvm_line_t                                     line;
    rvm_sector_mask_t                              sectors;
    logic [1:0][4:0]                               amo_lane;
    logic [1:0]                                    amo_valid;
    logic [RVM_LANES-1:0][RVM_SHARED_OFFSET_W-1:0] shared_offset;
  } rvm_coalescer_lreq_t;

  // byte lanes of a 64-bit word, each a slice of the store and operand crossbar
  localparam int unsigned RVM_COALESCER_BYTE_LANES = 8;
  localparam int unsigned RVM_COALESCER_DATA_BYTES = 2 * RVM_LINE_BYTES / RVM_COALESCER_BYTE_LANES;
  localparam int unsigned RVM_COALESCER_MASK_BYTES = RVM_LINE_BYTES / RVM_COALESCER_BYTE_LANES;

endpackage
