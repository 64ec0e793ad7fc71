module rvm_l2_decide_lock
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t
) (
    input logic [LOCK_W-1:0] t_lock,
    input logic [RVM_LINE_W-$clog2(CFG.l2_sets)-1:0] line_tag,
    input logic [CFG.l2_ways-1:0] line_ways,
    input entry_t [CFG.l2_ways-1:0] entry,
    input logic amo_line_hit,

    // lock of the pass
    input logic                                       lock_reading,
    input logic             [$clog2(CFG.l2_ways)-1:0] lock_way,
    input logic             [                    1:0] lock_sector,
    input logic                                       lock_allocate,
    input logic                                       lock_fix,
    input logic                                       lock_dirty,
    input logic                                       lock_clean,
    input logic                                       lock_poison,
    input logic                                       lock_refill,
    input rvm_sector_data_t                           lock_data,

    // a refill lock allocates a miss
    input logic mshr_match,
    input logic mshr_free,
    input logic wb_match,

    // decision of a pass that changes nothing, and this kind's decision
    input  decision_t base,
    output decision_t decision
);

  // the line compare of every way is shared with the hit
  logic line_here;

  assign line_here = line_ways[lock_way];

  always_comb begin
    decision              = base;
    decision.mshr_cmd_way = lock_way;
    if (amo_line_hit) begin
      decision.lock_retry = 1'b1;
    end else if (lock_refill && lock_dirty) begin
      // the read of a store lock found a fresh double-bit error in a clean sector. the
      // sector is dropped and the acknowledged bytes go to a miss as a partial write, so
      // that the copy in memory is fetched and merged under them
      if (mshr_match || wb_match || !mshr_free) begin
        decision.lock_retry = 1'b1;
        decision.lock_park  = 1'b1;
      end else begin
        decision.lock_done = 1'b1;
        if (line_here) begin
          decision.next_entry[lock_way].valid[lock_sector]  = 1'b0;
          decision.next_entry[lock_way].dirty[lock_sector]  = 1'b0;
          decision.next_entry[lock_way].poison[lock_sector] = 1'b0;
        end
        decision.mshr_cmd         = 1'b1;
        decision.mshr_cmd_alloc   = 1'b1;
        decision.mshr_cmd_install = 1'b1;
        decision.mshr_cmd_write   = 1'b1;
        decision.mshr_cmd_need    = RVM_SECTORS'(1) << lock_sector;
      end
    end else if (lock_refill) begin
      // a system-shared store has written its bytes through, so the sector is only dropped
      decision.lock_done = 1'b1;
      if (line_here) begin
        decision.next_entry[lock_way].valid[lock_sector] = 1'b0;
        decision.next_entry[lock_way].dirty[lock_sector] = 1'b0;
      end
    end else if (lock_reading) begin
      // correction read, skipped when the line has left its way
      if (line_here && entry[lock_way].valid[lock_sector]) begin
        decision.t_next_valid   = 1'b1;
        decision.t_next.op      = DOP_FIX_READ;
        decision.t_next.access  = 1'b1;
        decision.t_next.way     = lock_way;
        decision.t_next.sector  = lock_sector;
        decision.t_next.sectors = RVM_SECTORS'(1) << lock_sector;
        decision.t_next.poison  = entry[lock_way].poison;
        decision.t_next.lock    = t_lock;
      end else begin
        decision.lock_done = 1'b1;
      end
    end else begin
      decision.lock_done = 1'b1;
      // The write data is taken whether or not the pass writes, so that its wide select does not
      // wait for the tag compare. The data stage uses it only with a valid pass.
      for (int s = 0; s < RVM_SECTORS; s++) decision.t_write_data[s] = lock_data;
      // the write of a write lock has been acknowledged and must land even when an
      // uncorrectable tag error has dropped the entry. the entry is then rebuilt with this
      // sector alone
      decision.lock_rebuild = lock_dirty && (!line_here || entry[lock_way].valid == '0);
      if (decision.lock_rebuild) begin
        decision.next_entry[lock_way]     = '0;
        decision.next_entry[lock_way].tag = line_tag;
      end
      // a store lock also writes a sector that a rebuild by the lock of another sector of
      // the line has left invalid
      if (decision.lock_rebuild || (line_here && (lock_allocate || lock_dirty || entry[lock_way].valid[lock_sector]))) begin
        // the dirty bit of an atomic whose result was not written does not count, because
        // the sector still matches memory
        if (lock_fix) begin
          if (entry[lock_way].dirty[lock_sector] && !lock_clean) begin
            decision.next_entry[lock_way].poison[lock_sector] = 1'b1;
          end else begin
            decision.next_entry[lock_way].valid[lock_sector]  = 1'b0;
            decision.next_entry[lock_way].dirty[lock_sector]  = 1'b0;
            decision.next_entry[lock_way].poison[lock_sector] = 1'b0;
          end
        end else begin
          decision.next_entry[lock_way].valid[lock_sector]  = 1'b1;
          decision.next_entry[lock_way].poison[lock_sector] = lock_poison;
          if (lock_dirty) decision.next_entry[lock_way].dirty[lock_sector] = 1'b1;
          decision.t_next_valid   = 1'b1;
          decision.t_next.op      = DOP_WRITE;
          decision.t_next.access  = 1'b1;
          decision.t_next.write   = 1'b1;
          decision.t_next.way     = lock_way;
          decision.t_next.sectors = RVM_SECTORS'(1) << lock_sector;
        end
      end
    end
  end

endmodule
