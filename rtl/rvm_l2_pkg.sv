package rvm_l2_pkg;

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

endpackage
