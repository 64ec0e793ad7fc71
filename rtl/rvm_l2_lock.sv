module rvm_l2_lock
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter rvm_cfg_t    CFG   = RVM_CFG_DEFAULT,
    parameter int unsigned LOCKS = 8
) (
    input logic clk,
    input logic rst_n,

    // lookups of the pass in the update stage
    input  rvm_line_t                           lookup_line,
    input  logic      [$clog2(CFG.l2_sets)-1:0] lookup_set,
    input  logic      [$clog2(CFG.l2_sets)-1:0] next_set,
    output logic                                line_hit,
    output logic      [        CFG.l2_ways-1:0] held_ways,
    output logic                                free_valid,
    output logic      [      $clog2(LOCKS)-1:0] free_index,

    // pending write of a store to the same sector, open to merges
    input  logic [                    1:0] lookup_sector,
    output logic                           merge_hit,
    output logic [      $clog2(LOCKS)-1:0] merge_index,
    output logic [$clog2(CFG.l2_ways)-1:0] merge_way,
    output logic                           sector_hit,
    output logic                           line_stores,

    // lock pass issue
    output logic                           pick_valid,
    output logic [      $clog2(LOCKS)-1:0] pick,
    output logic [$clog2(CFG.l2_sets)-1:0] pick_set,
    output logic [         RVM_LINE_W-1:0] pick_line,
    input  logic                           pick_take,

    // lock pass in the update stage
    input  logic                                       pass_valid,
    input  logic             [      $clog2(LOCKS)-1:0] pass_index,
    input  logic                                       pass_done,
    input  logic                                       pass_retry,
    input  logic                                       pass_park,
    input  logic                                       pass_write,
    input  logic                                       wake,
    output rvm_line_t                                  pass_line,
    output logic                                       pass_reading,
    output logic             [$clog2(CFG.l2_ways)-1:0] pass_way,
    output logic             [                    1:0] pass_sector,
    output logic                                       pass_allocate,
    output logic                                       pass_fix,
    output logic                                       pass_dirty,
    output logic                                       pass_clean,
    output logic                                       pass_poison,
    output logic                                       pass_refill,
    output rvm_sector_be_t                             pass_mask,
    output rvm_sector_data_t                           pass_data,

    // new lock from the update stage
    input logic                                       alloc_valid,
    input logic                                       alloc_ready,
    input rvm_line_t                                  alloc_line,
    input logic             [$clog2(CFG.l2_sets)-1:0] alloc_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] alloc_way,
    input logic             [                    1:0] alloc_sector,
    input logic                                       alloc_dirty,
    input logic                                       alloc_allocate,
    input logic                                       alloc_fix,
    input logic                                       alloc_clean,
    input rvm_sector_data_t                           alloc_data,

    // partial store merged into the lock found by the lookup, with the data of alloc_data, and
    // the poison of that lock for its acknowledgment in the result stage
    input  logic           merge_valid,
    input  rvm_sector_be_t merge_mask,
    input  logic           result_merge,
    input  rvm_line_t      result_line,
    output logic           result_lock_poison,
    output logic           result_lock_clean,
    output logic           result_lock_double,
    output logic           result_lock_scrub,

    // result stage: merged read-modify-writes, correction reads and new corrections. A new
    // correction takes a lock at the end of the cycle or is dropped
    input  logic                                       result_rmw,
    input  logic                                       result_fix_read,
    input  logic             [      $clog2(LOCKS)-1:0] result_index,
    input  logic                                       result_single,
    input  logic                                       result_double,
    input  logic                                       result_poison,
    input  rvm_sector_data_t                           result_merged,
    input  rvm_sector_data_t                           result_read,
    input  logic                                       correct_valid,
    input  rvm_line_t                                  correct_line,
    input  logic             [$clog2(CFG.l2_sets)-1:0] correct_set,
    input  logic             [$clog2(CFG.l2_ways)-1:0] correct_way,
    input  logic             [                    1:0] correct_sector,
    input  logic                                       correct_poison,
    input  logic                                       correct_clean,
    input  logic                                       correct_double,
    input  logic                                       correct_scrub,
    output logic                                       correct_dropped,
    output logic                                       correct_room,

    // array write in the data stage
    input logic                                       write_valid,
    input logic             [$clog2(CFG.l2_sets)-1:0] write_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] write_way,
    input rvm_sector_mask_t                           write_sectors,

    output logic released,
    output logic idle
);

  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
  localparam int unsigned LockW = $clog2(LOCKS);

  rvm_l2_lock_state_e [LOCKS-1:0]           state;
  rvm_line_t          [LOCKS-1:0]           line;
  logic               [LOCKS-1:0][SetW-1:0] set;
  logic               [LOCKS-1:0][WayW-1:0] way;
  logic               [LOCKS-1:0][     1:0] sector;
  rvm_sector_data_t   [LOCKS-1:0]           data;
  logic               [LOCKS-1:0]           poison;
  logic               [LOCKS-1:0]           dirty;
  logic               [LOCKS-1:0]           allocate;
  logic               [LOCKS-1:0]           fix;
  logic               [LOCKS-1:0]           clean;
  logic               [LOCKS-1:0]           refill;
  logic               [LOCKS-1:0]           correction;
  logic               [LOCKS-1:0]           found_double;
  logic               [LOCKS-1:0]           found_scrub;
  rvm_sector_be_t     [LOCKS-1:0]           mask;
  logic                                     any_free;
  logic               [LockW-1:0]           spare_index;
  logic                                     correct_known;
  logic                                     correct_alloc;
  logic               [LOCKS-1:0]           correct_join;
  logic               [LOCKS-1:0]           line_match;
  logic               [LOCKS-1:0]           set_match;
  logic                                     taken_match;

  // A refill lock that found its line's miss or write-back entry, or no free miss entry, is not
  // offered again until a miss entry, a write-back entry or an install is released, because its
  // retries would take every issue slot from the install it waits for. The timer wakes it in
  // case the release came before its pass had seen it.
  logic               [LOCKS-1:0]           parked;
  logic               [      4:0]           park_timer;

  // a new lock from the update stage, written one cycle late
  logic                                     taken;
  logic               [LockW-1:0]           taken_index;
  logic                                     taken_ready;
  rvm_line_t                                taken_line;
  logic               [ SetW-1:0]           taken_set;
  logic               [ WayW-1:0]           taken_way;
  logic               [      1:0]           taken_sector;
  logic                                     taken_dirty;
  logic                                     taken_allocate;
  logic                                     taken_fix;
  logic                                     taken_clean;
  rvm_sector_be_t                           taken_mask;
  rvm_sector_data_t                         taken_data;

  // a store merged in the update stage, written one cycle late with the data of taken_data
  logic                                     merged;
  logic               [LockW-1:0]           merged_index;
  rvm_sector_be_t                           merged_mask;

  // lookups
  // A read-modify-write is offered in its result cycle, because its merged sector is written at
  // that clock edge and its pass reads the sector one cycle later. A new lock of the update stage
  // takes the lowest free entry and a correction the highest. The update stage is offered a lock
  // only while two are free, so the last free entry is kept for corrections.
  always_comb begin
    any_free    = 1'b0;
    free_index  = '0;
    spare_index = '0;
    pick_valid  = 1'b0;
    pick        = '0;
    line_hit    = 1'b0;
    held_ways   = '0;
    for (int i = LOCKS - 1; i >= 0; i--) begin
      if (state[i] == LOCK_FREE && !(taken && taken_index == LockW'(i))) begin
        any_free   = 1'b1;
        free_index = LockW'(i);
      end
      if (((state[i] == LOCK_ISSUE_READ || state[i] == LOCK_WRITE_READY) && !parked[i])
          || (result_rmw && result_index == LockW'(i))) begin
        pick_valid = 1'b1;
        pick       = LockW'(i);
      end
    end
    for (int i = 0; i < LOCKS; i++) begin
      line_match[i] = state[i] != LOCK_FREE && line[i] == lookup_line;
      if (line_match[i]) line_hit = 1'b1;
      if (state[i] != LOCK_FREE && set_match[i]) held_ways[way[i]] = 1'b1;
    end
    if (taken && taken_line == lookup_line) line_hit = 1'b1;
    if (taken && taken_match) held_ways[taken_way] = 1'b1;
    for (int i = 0; i < LOCKS; i++) begin
      if (state[i] == LOCK_FREE && !(taken && taken_index == LockW'(i))) spare_index = LockW'(i);
    end
  end

  assign free_valid = any_free && spare_index != free_index;

  // The held ways feed the victim choice, so the set compares are made a cycle early against the
  // set being issued, with the entries as they will be in the update stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_match   <= '0;
      taken_match <= 1'b0;
    end else begin
      taken_match <= alloc_set == next_set;
      for (int i = 0; i < LOCKS; i++) begin
        if (correct_alloc && spare_index == LockW'(i)) set_match[i] <= correct_set == next_set;
        else if (taken && taken_index == LockW'(i)) set_match[i] <= taken_set == next_set;
        else set_match[i] <= set[i] == next_set;
      end
    end
  end

  // sector lookup
  // Partial stores to other sectors of a line may hold locks side by side, but only while every
  // lock of the line belongs to such a store.
  always_comb begin
    sector_hit  = 1'b0;
    line_stores = 1'b1;
    for (int i = 0; i < LOCKS; i++) begin
      if (line_match[i]) begin
        if (sector[i] == lookup_sector) sector_hit = 1'b1;
        if (!dirty[i] || allocate[i] || fix[i]) line_stores = 1'b0;
      end
    end
    if (taken && taken_line == lookup_line) begin
      if (taken_sector == lookup_sector) sector_hit = 1'b1;
      if (!taken_dirty || taken_allocate || taken_fix || taken_ready) line_stores = 1'b0;
    end
  end

  // merge lookup
  // A partial store may join the lock of an earlier store to its sector until that lock is
  // picked. Its bytes are newer than the read-modify-write result, which they overwrite.
  always_comb begin
    merge_hit   = 1'b0;
    merge_index = '0;
    merge_way   = '0;
    for (int i = 0; i < LOCKS; i++) begin
      if (line_match[i] && (state[i] == LOCK_READING || state[i] == LOCK_WRITE_READY) && dirty[i]
          && !allocate[i] && !fix[i] && sector[i] == lookup_sector) begin
        merge_hit   = 1'b1;
        merge_index = LockW'(i);
        merge_way   = way[i];
      end
    end
    if (taken && !taken_ready && taken_dirty && !taken_allocate && !taken_fix
        && taken_line == lookup_line && taken_sector == lookup_sector) begin
      merge_hit   = 1'b1;
      merge_index = taken_index;
      merge_way   = taken_way;
    end
  end

  assign pick_set      = set[pick];
  assign pick_line     = line[pick];
  assign pass_line     = line[pass_index];
  assign pass_reading  = state[pass_index] == LOCK_READING;
  assign pass_way      = way[pass_index];
  assign pass_sector   = sector[pass_index];
  assign pass_allocate = allocate[pass_index];
  assign pass_fix      = fix[pass_index];
  assign pass_dirty    = dirty[pass_index];
  assign pass_clean    = clean[pass_index];
  assign pass_poison   = poison[pass_index];
  assign pass_refill   = refill[pass_index];

  // the store merged in the cycle of the pick reaches the pass through a bypass
  always_comb begin
    pass_data = data[pass_index];
    pass_mask = mask[pass_index];
    if (merged && merged_index == pass_index) begin
      pass_mask = pass_mask | merged_mask;
      for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
        if (merged_mask[b]) pass_data[8*b+:8] = taken_data[8*b+:8];
      end
    end
  end

  assign result_lock_poison = poison[result_index];
  assign result_lock_clean  = clean[result_index];
  assign result_lock_double = found_double[result_index];
  assign result_lock_scrub  = found_scrub[result_index];

  // corrections
  // A lock of the sector, or one taken for it in the update stage, reads the sector after this
  // read and rewrites or drops it, so the correction is not needed. A correction that finds no
  // free entry is dropped, and the next read of the sector finds the error again.
  // An atomic whose read found the sector clean can meet the correction of a load that read the
  // same error just before it. That correction takes the atomic's clean mark, so it drops the
  // sector instead of poisoning it.
  always_comb begin
    correct_known = (taken && taken_line == correct_line && taken_sector == correct_sector)
                  || (alloc_valid && alloc_line == correct_line && alloc_sector == correct_sector);
    for (int i = 0; i < LOCKS; i++) begin
      correct_join[i] = state[i] != LOCK_FREE && line[i] == correct_line
                     && sector[i] == correct_sector;
      if (correct_join[i]) correct_known = 1'b1;
    end
    correct_room    = any_free;
    correct_alloc   = correct_valid && !correct_known && any_free;
    correct_dropped = correct_valid && !correct_known && !any_free;
  end

  // state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= '{default: LOCK_FREE};
      line         <= '0;
      set          <= '0;
      way          <= '0;
      sector       <= '0;
      poison       <= '0;
      dirty        <= '0;
      allocate     <= '0;
      fix          <= '0;
      clean        <= '0;
      refill       <= '0;
      correction   <= '0;
      found_double <= '0;
      found_scrub  <= '0;
    end else begin
      if (pick_take) begin
        state[pick] <= state[pick] == LOCK_ISSUE_READ ? LOCK_READING : LOCK_WRITING;
      end
      if (pass_valid && pass_done) state[pass_index] <= LOCK_FREE;
      if (pass_valid && pass_retry) begin
        state[pass_index] <= state[pass_index] == LOCK_READING ? LOCK_ISSUE_READ : LOCK_WRITE_READY;
      end
      if (taken) begin
        state[taken_index]        <= taken_ready ? LOCK_WRITE_READY : LOCK_READING;
        line[taken_index]         <= taken_line;
        set[taken_index]          <= taken_set;
        way[taken_index]          <= taken_way;
        sector[taken_index]       <= taken_sector;
        poison[taken_index]       <= 1'b0;
        dirty[taken_index]        <= taken_dirty;
        allocate[taken_index]     <= taken_allocate;
        fix[taken_index]          <= taken_fix;
        clean[taken_index]        <= taken_clean;
        refill[taken_index]       <= 1'b0;
        correction[taken_index]   <= 1'b0;
        found_double[taken_index] <= 1'b0;
        found_scrub[taken_index]  <= 1'b0;
      end
      // a fresh double-bit error in a clean sector drops the sector at the pass, and the bytes of
      // the stores are merged under a refill from memory instead of poisoning the sector
      if (result_rmw) begin
        state[result_index]  <= pick_take && pick == result_index ? LOCK_WRITING : LOCK_WRITE_READY;
        poison[result_index] <= result_poison || (result_double && !clean[result_index]);
        refill[result_index] <= result_double && !result_poison && clean[result_index];
      end
      // A sector that an atomic marked dirty without writing its result still matches memory, so
      // its correction drops it whatever the second read finds.
      if (result_fix_read) begin
        if (result_single || result_double || clean[result_index]) begin
          state[result_index]  <= LOCK_WRITE_READY;
          fix[result_index]    <= result_double || clean[result_index];
          poison[result_index] <= result_poison;
        end else begin
          state[result_index] <= LOCK_FREE;
        end
      end
      for (int i = 0; i < LOCKS; i++) begin
        if (correct_valid && correct_clean && correct_join[i] && correction[i]) clean[i] <= 1'b1;
      end
      // a correction reads its sector again in its first pass, whatever its read found
      if (correct_alloc) begin
        state[spare_index]        <= LOCK_ISSUE_READ;
        line[spare_index]         <= correct_line;
        set[spare_index]          <= correct_set;
        way[spare_index]          <= correct_way;
        sector[spare_index]       <= correct_sector;
        poison[spare_index]       <= correct_poison;
        dirty[spare_index]        <= 1'b0;
        allocate[spare_index]     <= 1'b0;
        fix[spare_index]          <= 1'b0;
        clean[spare_index]        <= correct_clean;
        refill[spare_index]       <= 1'b0;
        correction[spare_index]   <= 1'b1;
        found_double[spare_index] <= correct_double;
        found_scrub[spare_index]  <= correct_scrub;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked     <= '0;
      park_timer <= '0;
    end else begin
      park_timer <= park_timer + 1'b1;
      if (wake || park_timer == '1) parked <= '0;
      else if (pass_valid && pass_retry && pass_park) parked[pass_index] <= 1'b1;
    end
  end

  // The lock taken in the update stage is held here for a cycle. The lookups see it, and the free
  // entry it took is not offered again. Only the valid bit waits for the late decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken  <= 1'b0;
      merged <= 1'b0;
    end else begin
      taken  <= alloc_valid;
      merged <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    taken_index    <= free_index;
    taken_ready    <= alloc_ready;
    taken_line     <= alloc_line;
    taken_set      <= alloc_set;
    taken_way      <= alloc_way;
    taken_sector   <= alloc_sector;
    taken_dirty    <= alloc_dirty;
    taken_allocate <= alloc_allocate;
    taken_fix      <= alloc_fix;
    taken_clean    <= alloc_clean;
    taken_mask     <= merge_mask;
    taken_data     <= alloc_data;
    merged_index   <= merge_index;
    merged_mask    <= merge_mask;
  end

  always_ff @(posedge clk) begin
    if (taken) mask[taken_index] <= taken_mask;
    if (merged) mask[merged_index] <= mask[merged_index] | merged_mask;
  end

  always_ff @(posedge clk) begin
    if (taken) data[taken_index] <= taken_data;
    if (result_rmw) data[result_index] <= result_merged;
    if (result_fix_read) data[result_index] <= result_read;
    if (merged) begin
      for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
        if (merged_mask[b]) data[merged_index][8*b+:8] <= taken_data[8*b+:8];
      end
    end
  end

  always_comb begin
    idle = 1'b1;
    for (int i = 0; i < LOCKS; i++) if (state[i] != LOCK_FREE) idle = 1'b0;
    if (taken) idle = 1'b0;
  end

  assign released = (pass_valid && pass_done)
                  || (result_fix_read && !(result_single || result_double));

`ifndef SYNTHESIS
  // no two locks on one sector of a line
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < LOCKS; i++) begin
      for (int j = i + 1; j < LOCKS; j++) begin
        if (state[i] != LOCK_FREE && state[j] != LOCK_FREE && line[i] == line[j]
            && sector[i] == sector[j]) begin
          duplicate = 1'b1;
        end
      end
      if (taken && state[i] != LOCK_FREE && line[i] == taken_line
          && sector[i] == taken_sector) begin
        duplicate = 1'b1;
      end
    end
  end

  // A correction writes the data of its second read. Any array write to its sector after that
  // read would be lost under the correction's write.
  logic [LOCKS-1:0] written;
  logic [LOCKS-1:0] overwritten;

  always_comb begin
    for (int i = 0; i < LOCKS; i++) begin
      written[i] = write_valid && write_set == set[i] && write_way == way[i]
                 && write_sectors[sector[i]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overwritten <= '0;
    end else begin
      for (int i = 0; i < LOCKS; i++) begin
        if (result_fix_read && result_index == LockW'(i)) overwritten[i] <= written[i];
        else if (written[i]) overwritten[i] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && pass_write && correction[pass_index] |-> !overwritten[pass_index])
  else $error("rvm_l2_lock: correction writes a sector that was written after its read");
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && pass_write && correction[pass_index] |-> !pass_reading && !fix[pass_index])
  else $error("rvm_l2_lock: correction writes without a read or after a double-bit error");
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_alloc |-> state[spare_index] == LOCK_FREE && !(alloc_valid && free_index == spare_index))
  else $error("rvm_l2_lock: correction takes an entry in use");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_valid)
  else $error("rvm_l2_lock: lock table overflow");
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> pick_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> taken_match == (taken_set == lookup_set))
  else $error("rvm_l2_lock: early set compare of the taken lock differs from its set");
  logic [CFG.l2_ways-1:0] direct_ways;

  always_comb begin
    direct_ways = '0;
    for (int i = 0; i < LOCKS; i++) begin
      if (state[i] != LOCK_FREE && set[i] == lookup_set) direct_ways[way[i]] = 1'b1;
    end
    if (taken && taken_set == lookup_set) direct_ways[taken_way] = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_ways == direct_ways)
  else $error("rvm_l2_lock: held ways differ from the direct set compares");
  for (genvar i = 0; i < LOCKS; i++) begin : g_set_match
    assert property (@(posedge clk) disable iff (!rst_n)
        state[i] != LOCK_FREE |-> set_match[i] == (set[i] == lookup_set))
    else $error("rvm_l2_lock: early set compare of a lock differs from its set");
  end
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> state[taken_index] == LOCK_FREE)
  else $error("rvm_l2_lock: late lock write into an entry already in use");
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("rvm_l2_lock: two locks on one sector of a line");
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> merge_hit && !alloc_valid)
  else $error("rvm_l2_lock: store merged without a lock open to it");
  assert property (@(posedge clk) disable iff (!rst_n)
      merged |-> state[merged_index] inside {LOCK_READING, LOCK_WRITE_READY, LOCK_WRITING}
      && dirty[merged_index] && !allocate[merged_index] && !fix[merged_index]
      && !(taken && taken_index == merged_index))
  else $error("rvm_l2_lock: late merge into a lock that is not a pending store write");
  assert property (@(posedge clk) disable iff (!rst_n)
      merged && state[merged_index] == LOCK_WRITING |-> pass_valid && pass_index == merged_index)
  else $error("rvm_l2_lock: late merge into a lock whose pass has already read its data");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_merge |-> line[result_index] == result_line && state[result_index] != LOCK_READING)
  else $error("rvm_l2_lock: merged store answered before its lock's read was merged");
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && state[pick] == LOCK_READING |-> result_rmw && result_index == pick)
  else $error("rvm_l2_lock: lock picked while its read is still in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_rmw |-> state[result_index] == LOCK_READING)
  else $error("rvm_l2_lock: merged write for a lock that is not reading");
`endif

endmodule
