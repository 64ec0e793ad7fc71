package rvm_l1_pipe_pkg;

  // kinds of pass through the L1 tag and data pipeline
  typedef enum logic [2:0] {
    PASS_LOAD,
    PASS_STORE,
    PASS_ATOMIC,
    PASS_FILL,
    PASS_SHARED
  } rvm_l1_pass_e;

endpackage
