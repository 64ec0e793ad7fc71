module rvm_l2_decide_sweep
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t
) (
    input rvm_l2_pass_e t_kind,
    input logic [$clog2(CFG.l2_sets)-1:0] t_set,
    input entry_t [CFG.l2_ways-1:0] entry,

    // way of a maintenance pass, taken from its register and not from the victim choice
    input logic           [$clog2(CFG.l2_ways)-1:0] maint_way,
    input rvm_line_t      [        CFG.l2_ways-1:0] way_line,
    input logic           [        CFG.l2_ways-1:0] wb_way_match,
    input logic                                     wb_free,
    input rvm_sweep_cmd_t                           sweep_cmd,

    // decision of a pass that changes nothing, and this kind's decision
    input  decision_t base,
    output decision_t decision
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);

  // Whether a is at least b, from greater and equal flags of bit groups merged in pairs, so the
  // compare is a tree and not a ripple from the low bit.
  function automatic logic at_least(input rvm_line_t a, input rvm_line_t b);
    rvm_line_t greater;
    rvm_line_t equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int span = 1; span < RVM_LINE_W; span *= 2) begin
      for (int low = 0; low + span < RVM_LINE_W; low += 2 * span) begin
        greater[low] = greater[low+span] || (equal[low+span] && greater[low]);
        equal[low]   = equal[low+span] && equal[low];
      end
    end
    return greater[0] || equal[0];
  endfunction

  logic [Ways-1:0] maint_ways;
  logic            maint_valid;
  logic            maint_dirty;
  logic            maint_wb_match;
  logic            maint_in_range;

  // The way register drives every field of the way, so it is decoded first and the fields are
  // selected by AND-OR, which keeps its fanout to one gate per way. The range is compared in every
  // way before the select, so the compare does not wait for the way.
  always_comb begin
    logic [Ways-1:0] in_range;
    for (int w = 0; w < Ways; w++) begin
      in_range[w] = at_least(way_line[w], sweep_cmd.base) && at_least(sweep_cmd.limit, way_line[w]);
    end
    maint_ways     = Ways'(1) << maint_way;
    maint_valid    = 1'b0;
    maint_dirty    = 1'b0;
    maint_wb_match = 1'b0;
    maint_in_range = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (maint_ways[w]) begin
        maint_valid    = maint_valid | (entry[w].valid != '0);
        maint_dirty    = maint_dirty | ((entry[w].dirty & entry[w].valid) != '0);
        maint_wb_match = maint_wb_match | wb_way_match[w];
        maint_in_range = maint_in_range | in_range[w];
      end
    end
  end

  always_comb begin
    decision = base;
    if (t_kind == PASS_MAINT) begin
      // maintenance: write back the way if it is dirty and in scope, then invalidate it if asked
      if (maint_valid && (!sweep_cmd.ranged || maint_in_range)) begin
        if (maint_dirty && (!wb_free || maint_wb_match)) begin
          decision.maint_retry = 1'b1;
        end else begin
          decision.write_back                  = 1'b1;
          decision.next_entry[maint_way].dirty = '0;
          if (sweep_cmd.invalidate) decision.next_entry[maint_way] = '0;
        end
      end
    end else begin
      // sweep: system-shared lines are clean and simply dropped
      for (int w = 0; w < Ways; w++) begin
        if (entry[w].sys && entry[w].dirty == '0) decision.next_entry[w].valid = '0;
      end
      decision.sweep_finish = t_set == SetW'(Sets - 1);
    end
  end

endmodule
