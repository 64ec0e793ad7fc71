module rvm_l2_replay
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                                          push,
    input  req_flit_t                                     push_flit,
    input  logic                                          pop,
    output logic                                          head_valid,
    output req_flit_t                                     head_flit,
    output logic      [$clog2(CFG.l2_replay_depth+1)-1:0] count,
    input  logic                                          head_issued,

    // an older request to the line is waiting
    input  rvm_line_t lookup_line,
    output logic      lookup_hit
);

  localparam int unsigned FlitW = $bits(req_flit_t);
  localparam int unsigned DefaultFlitW = $bits(rvm_req_flit_t);

  // the netlist is mapped at the default queue depth and flit, which the two-SM slice shares
  if (CFG.l2_replay_depth != RVM_CFG_DEFAULT.l2_replay_depth || FlitW != DefaultFlitW)
  begin : g_size_check
    $error("rvm_l2_replay: the netlist is mapped at the default parameters");
  end

  rvm_l2_replay_block u_block (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_flit  (push_flit),
      .pop        (pop),
      .head_issued(head_issued),
      .head_valid (head_valid),
      .head_flit  (head_flit),
      .count      (count),
      .lookup_line(lookup_line),
      .lookup_hit (lookup_hit)
  );

endmodule
