module rvm_l2_decide_scrub
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t
) (
    input entry_t [CFG.l2_ways-1:0] entry,
    input rvm_line_t [CFG.l2_ways-1:0] way_line,

    // position of the scrub read
    input logic [CFG.l2_ways-1:0] scrub_held_ways,
    input logic [$clog2(CFG.l2_ways)-1:0] scrub_way,
    input logic [1:0] scrub_sector,

    // decision of a pass that changes nothing, and this kind's decision
    input  decision_t base,
    output decision_t decision
);

  always_comb begin
    decision = base;
    // a sector under a correction, read-modify-write or atomic is scrubbed once they are done
    if (scrub_held_ways[scrub_way]) begin
      decision.scrub_retry = 1'b1;
    end else if (entry[scrub_way].valid[scrub_sector]) begin
      decision.t_next_valid   = 1'b1;
      decision.t_next.op      = DOP_SCRUB;
      decision.t_next.access  = 1'b1;
      decision.t_next.way     = scrub_way;
      decision.t_next.sector  = scrub_sector;
      decision.t_next.sectors = RVM_SECTORS'(1) << scrub_sector;
      decision.t_next.poison  = entry[scrub_way].poison;
      decision.t_next.line    = way_line[scrub_way];
    end
  end

endmodule
