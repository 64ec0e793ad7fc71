module rvm_l2_decide_install
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t
) (
    input logic [RVM_LINE_W-$clog2(CFG.l2_sets)-1:0] line_tag,
    input logic [CFG.l2_ways-1:0] line_ways,

    // line staged for the install
    input logic                                       install_enable,
    input logic             [     RVM_LINE_BYTES-1:0] install_failed_bytes,
    input logic             [$clog2(CFG.l2_ways)-1:0] install_way,
    input logic                                       install_sys,
    input rvm_sector_mask_t                           install_sectors,
    input rvm_sector_mask_t                           install_dirty,
    input rvm_sector_mask_t                           install_poison,
    input rvm_sector_data_t [        RVM_SECTORS-1:0] install_data,

    // a failed fill's bytes go to memory through the buffer
    input logic                   wb_match,
    input logic                   wb_free,
    input logic [RVM_L2_WB_W-1:0] wb_free_index,

    // decision of a pass that changes nothing, and this kind's decision
    input  decision_t base,
    output decision_t decision
);

  always_comb begin
    decision = base;
    if (!install_enable) begin
      decision.install_done = 1'b1;
    end else if (install_failed_bytes != '0 && (!wb_free || wb_match)) begin
      decision.install_retry = 1'b1;
    end else begin
      decision.install_done = 1'b1;
      if (!line_ways[install_way]) begin
        decision.next_entry[install_way]     = '0;
        decision.next_entry[install_way].tag = line_tag;
      end
      decision.next_entry[install_way].sys = install_sys;
      decision.next_entry[install_way].valid = decision.next_entry[install_way].valid | install_sectors;
      decision.next_entry[install_way].dirty = decision.next_entry[install_way].dirty | install_dirty;
      decision.next_entry[install_way].poison = (decision.next_entry[install_way].poison & ~install_sectors)
                                     | install_poison;
      decision.t_next_valid = 1'b1;
      decision.t_next.op = DOP_WRITE;
      decision.t_next.access = install_sectors != '0;
      decision.t_next.write = 1'b1;
      decision.t_next.way = install_way;
      decision.t_next.sectors = install_sectors;
      decision.t_write_data = install_data;
      if (install_failed_bytes != '0) begin
        decision.wb_cmd                 = 1'b1;
        decision.wb_cmd_alloc           = 1'b1;
        decision.wb_cmd_index           = wb_free_index;
        decision.wb_cmd_line_mask       = install_failed_bytes;
        decision.t_next.wb_line         = 1'b1;
        decision.t_next.wb_from_install = 1'b1;
        decision.t_next.wb_index        = wb_free_index;
      end
    end
  end

endmodule
