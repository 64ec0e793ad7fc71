module rvm_l2_decide
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  type         req_flit_t = rvm_req_flit_t,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         stage_t    = rvm_l2_slice_types#(CFG, LOCK_W)::stage_t
) (
    // clock and reset of the assertions only
    input logic clk,
    input logic rst_n,

    // pass in the update stage
    input logic                                   t_valid,
    input rvm_l2_pass_e                           t_kind,
    input logic                                   t_replay,
    /* verilator lint_off UNUSEDSIGNAL */  // the flit is passed whole, its routing fields are used elsewhere
    input req_flit_t                              t_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [$clog2(CFG.l2_sets)-1:0] t_set,
    input rvm_line_t                              t_line,
    input logic         [             LOCK_W-1:0] t_lock,
    input entry_t       [        CFG.l2_ways-1:0] entry,
    input logic         [        CFG.l2_ways-2:0] lru,

    // line hazards and ways that must not be replaced
    input logic                   lock_line_hit,
    input logic                   amo_line_hit,
    input logic [CFG.l2_ways-1:0] amo_follow_ways,
    input logic                   replay_hit,
    input logic [CFG.l2_ways-1:0] held_ways,
    input logic [CFG.l2_ways-1:0] scrub_held_ways,

    // lock of an earlier store to the same sector, open to a merge
    input logic                           lock_merge_hit,
    input logic [             LOCK_W-1:0] lock_merge_index,
    input logic [$clog2(CFG.l2_ways)-1:0] lock_merge_way,
    input logic                           lock_sector_hit,
    input logic                           lock_line_stores,

    // position of a scrub pass
    input logic [$clog2(CFG.l2_ways)-1:0] scrub_way,
    input logic [                    1:0] scrub_sector,

    // miss handler and write-back buffer lookups
    input  logic                                  mshr_match,
    input  logic             [ RVM_L2_MSHR_W-1:0] mshr_match_index,
    input  logic                                  mshr_match_open,
    input  logic                                  mshr_match_install,
    input  logic                                  mshr_match_sys,
    input  logic                                  mshr_match_full,
    input  rvm_sector_mask_t                      mshr_match_readers,
    input  logic                                  mshr_free,
    input  logic             [ RVM_L2_MSHR_W-1:0] mshr_free_index,
    input  logic                                  wb_match,
    input  logic             [   RVM_L2_WB_W-1:0] wb_match_index,
    input  logic                                  wb_match_open,
    input  logic                                  wb_free,
    input  logic             [   RVM_L2_WB_W-1:0] wb_free_index,
    input  logic             [RVM_LINE_BYTES-1:0] wb_match_mask,
    input  rvm_sector_mask_t                      wb_match_poison,
    input  logic                                  wb_match_awaiting,
    output rvm_line_t        [   CFG.l2_ways-1:0] way_line,
    input  logic             [   CFG.l2_ways-1:0] wb_way_match,

    // lock of a lock pass, and a free lock for a new read-modify-write
    input logic                                       lock_free_valid,
    input logic             [             LOCK_W-1:0] lock_free_index,
    input logic                                       lock_reading,
    input logic             [$clog2(CFG.l2_ways)-1:0] lock_way,
    input logic             [                    1:0] lock_sector,
    input logic                                       lock_allocate,
    input logic                                       lock_fix,
    input logic                                       lock_dirty,
    input logic                                       lock_poison,
    input logic                                       lock_refill,
    input rvm_sector_data_t                           lock_data,

    // line staged for an install pass
    input logic                                       install_enable,
    input logic             [     RVM_LINE_BYTES-1:0] install_failed_bytes,
    input logic             [$clog2(CFG.l2_ways)-1:0] install_way,
    input logic                                       install_sys,
    input rvm_sector_mask_t                           install_sectors,
    input rvm_sector_mask_t                           install_dirty,
    input rvm_sector_mask_t                           install_poison,
    input rvm_sector_data_t [        RVM_SECTORS-1:0] install_data,

    // system invalidation state
    input logic sweep_active,
    input logic sys_present,
    input logic mshr_sys_pending,

    // maintenance pass
    input logic           [$clog2(CFG.l2_ways)-1:0] maint_way,
    input rvm_sweep_cmd_t                           sweep_cmd,

    // tag and replacement updates
    output entry_t [CFG.l2_ways-1:0] next_entry,
    output logic   [CFG.l2_ways-2:0] lru_new,
    output logic                     lru_write,
    output logic                     do_replay,
    output logic                     do_park,

    // the pass as it continues to the data stage
    output logic                               t_next_valid,
    output stage_t                             t_next,
    output rvm_sector_data_t [RVM_SECTORS-1:0] t_write_data,

    // commands
    output logic                                       mshr_cmd,
    output logic                                       mshr_cmd_alloc,
    output logic             [      RVM_L2_MSHR_W-1:0] mshr_cmd_index,
    output logic             [$clog2(CFG.l2_ways)-1:0] mshr_cmd_way,
    output logic                                       mshr_cmd_install,
    output rvm_sector_mask_t                           mshr_cmd_need,
    output logic                                       mshr_cmd_waiter,
    output rvm_sector_mask_t                           mshr_cmd_waiter_sectors,
    output logic                                       mshr_cmd_write,
    output logic                                       mshr_cmd_forward,
    output logic             [     RVM_LINE_BYTES-1:0] mshr_cmd_forward_mask,
    output rvm_sector_mask_t                           mshr_cmd_forward_poison,
    output logic                                       wb_cmd,
    output logic                                       wb_cmd_alloc,
    output logic             [        RVM_L2_WB_W-1:0] wb_cmd_index,
    output rvm_line_t                                  wb_cmd_line,
    output logic             [     RVM_LINE_BYTES-1:0] wb_cmd_line_mask,
    output logic                                       wb_cmd_write,
    output logic                                       wb_cmd_poison,
    output logic                                       wb_cmd_ack,
    output logic                                       wb_cmd_ack_error,
    output logic                                       wb_cmd_atomic,
    output logic                                       lock_alloc,
    output logic                                       lock_alloc_fix,
    output logic                                       lock_alloc_allocate,
    output logic                                       lock_alloc_dirty,
    output logic                                       lock_alloc_clean,
    output logic                                       lock_alloc_ready,
    output logic             [                    1:0] lock_alloc_sector,
    output logic             [$clog2(CFG.l2_ways)-1:0] lock_alloc_way,
    output logic                                       lock_merge,
    output logic                                       lock_done,
    output logic                                       lock_park,
    output logic                                       lock_retry,
    output logic                                       lock_rebuild,
    output logic                                       install_done,
    output logic                                       install_retry,
    output logic                                       sysinv_start,
    output logic                                       sysinv_queue,
    output logic                                       sysinv_now,
    output logic                                       sweep_finish,
    output logic                                       maint_retry,
    output logic                                       scrub_retry,
    output logic                                       lookup_hit
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SliceBits = $clog2(CFG.num_slices);
  localparam int unsigned TagW = RVM_LINE_W - SetW;

  // the tag holds every line address bit but the set index
  function automatic logic [TagW-1:0] tag_of(input rvm_line_t line);
    logic [RVM_LINE_W-1:0] high;
    logic [RVM_LINE_W-1:0] low;
    high = (line >> (SliceBits + SetW)) << SliceBits;
    low  = line & ((RVM_LINE_W'(1) << SliceBits) - 1'b1);
    return TagW'(high | low);
  endfunction

  function automatic rvm_line_t line_of(input logic [TagW-1:0] tag, input logic [SetW-1:0] set);
    logic [RVM_LINE_W-1:0] wide;
    logic [RVM_LINE_W-1:0] low;
    wide = RVM_LINE_W'(tag);
    low  = wide & ((RVM_LINE_W'(1) << SliceBits) - 1'b1);
    return ((wide >> SliceBits) << (SliceBits + SetW)) | (RVM_LINE_W'(set) << SliceBits) | low;
  endfunction

  // tree pseudo-lru, a node bit of 1 sends the victim search to the upper half
  function automatic logic [WayW-1:0] plru_victim(input logic [Ways-2:0] bits);
    int unsigned node;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      node = 2 * node + 1 + 32'(bits[node]);
    end
    return WayW'(node - (Ways - 1));
  endfunction

  function automatic logic [Ways-2:0] plru_update(input logic [Ways-2:0] bits,
                                                  input logic [WayW-1:0] way, input logic toward);
    int unsigned            node;
    logic                   direction;
    logic        [Ways-2:0] result;
    result = bits;
    node   = 0;
    for (int level = 0; level < WayW; level++) begin
      direction    = way[WayW-1-level];
      result[node] = toward ? direction : !direction;
      node         = 2 * node + 1 + 32'(direction);
    end
    return result;
  endfunction

  rvm_sector_mask_t            buffered_full;
  logic             [Ways-1:0] hit_vector;
  logic                        hit;
  logic             [WayW-1:0] hit_way;
  rvm_sector_mask_t            hit_valid;
  rvm_sector_mask_t            hit_poison;
  logic                        victim_found;
  logic             [WayW-1:0] victim;
  rvm_sector_mask_t            victim_dirty;
  logic                        evict_ok;
  rvm_line_t                   victim_line;
  logic                        wb_victim_match;
  logic                        victim_taken;

  // every way is looked up in the write-back buffer before the victim is known
  always_comb begin
    for (int w = 0; w < Ways; w++) way_line[w] = line_of(entry[w].tag, t_set);
  end

  // hit
  always_comb begin
    for (int s = 0; s < RVM_SECTORS; s++) begin
      buffered_full[s] = &wb_match_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      hit_vector[w] = entry[w].valid != '0 && entry[w].tag == tag_of(t_line);
    end
    hit     = hit_vector != '0;
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (hit_vector[w]) hit_way = WayW'(w);
    end
    hit_valid  = entry[hit_way].valid;
    hit_poison = entry[hit_way].poison;
  end

  // victim: a free way, else the pseudo-lru choice, else the lowest way not held
  always_comb begin
    logic [Ways-1:0] empty;
    logic [WayW-1:0] lru_way;
    victim_found = 1'b0;
    victim       = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      empty[w] = !held_ways[w] && entry[w].valid == '0;
    end
    lru_way = plru_victim(lru);
    victim_found = empty != '0 || !held_ways[lru_way];
    if (empty != '0) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (empty[w]) victim = WayW'(w);
      end
    end else if (!held_ways[lru_way]) begin
      victim = lru_way;
    end else begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (!held_ways[w]) begin
          victim_found = 1'b1;
          victim       = WayW'(w);
        end
      end
    end
    // a maintenance pass names its way
    if (t_kind == PASS_MAINT) victim = maint_way;
    victim_dirty = entry[victim].dirty & entry[victim].valid;
    victim_line = way_line[victim];
    wb_victim_match = wb_way_match[victim];
  end

  assign evict_ok = victim_found && (victim_dirty == '0 || (wb_free && !wb_victim_match));

  // bytes an atomic writes in its line
  logic [RVM_LINE_BYTES-1:0] atomic_bytes;

  always_comb begin
    logic [RVM_SECTOR_BYTES-1:0] bytes;
    bytes = '0;
    for (int k = 0; k < 2; k++) begin
      if (t_flit.amo_valid[k]) begin
        if (t_flit.amo_wide) bytes[8*t_flit.amo_word[k][2:1]+:8] = '1;
        else bytes[4*t_flit.amo_word[k]+:4] = '1;
      end
    end
    atomic_bytes = RVM_LINE_BYTES'(bytes) << (RVM_SECTOR_BYTES * t_flit.sector);
  end

  // decisions
  always_comb begin
    logic                   full;
    logic                   present;
    logic                   allocating;
    logic                   force_memory;
    rvm_sector_mask_t       hit_sectors;
    rvm_sector_mask_t       miss_sectors;
    logic             [1:0] sector;
    entry_t                 fresh;
    logic                   allocate_victim;
    logic                   write_back;
    rvm_sector_mask_t       fill_sectors;

    next_entry              = entry;
    lru_new                 = lru;
    lru_write               = 1'b0;
    do_replay               = 1'b0;
    do_park                 = 1'b0;
    lock_retry              = 1'b0;
    t_next_valid            = 1'b0;
    t_next                  = '0;
    t_write_data            = '0;
    mshr_cmd                = 1'b0;
    mshr_cmd_alloc          = 1'b0;
    mshr_cmd_index          = mshr_match_index;
    mshr_cmd_way            = hit_way;
    mshr_cmd_install        = 1'b0;
    mshr_cmd_need           = '0;
    mshr_cmd_waiter         = 1'b0;
    mshr_cmd_waiter_sectors = '0;
    mshr_cmd_write          = 1'b0;
    mshr_cmd_forward        = 1'b0;
    mshr_cmd_forward_mask   = '0;
    mshr_cmd_forward_poison = '0;
    wb_cmd                  = 1'b0;
    wb_cmd_alloc            = 1'b0;
    wb_cmd_index            = wb_match_index;
    wb_cmd_line             = t_line;
    wb_cmd_line_mask        = '0;
    wb_cmd_write            = 1'b0;
    wb_cmd_poison           = 1'b0;
    wb_cmd_ack              = 1'b0;
    wb_cmd_ack_error        = 1'b0;
    wb_cmd_atomic           = 1'b0;
    lock_alloc              = 1'b0;
    lock_alloc_fix          = 1'b0;
    lock_alloc_allocate     = 1'b0;
    lock_alloc_dirty        = 1'b0;
    lock_alloc_ready        = 1'b0;
    lock_alloc_clean        = !entry[hit_way].dirty[t_flit.sector];
    lock_alloc_sector       = t_flit.sector;
    lock_alloc_way          = hit_way;
    lock_merge              = 1'b0;
    lock_done               = 1'b0;
    lock_park               = 1'b0;
    install_done            = 1'b0;
    install_retry           = 1'b0;
    sysinv_start            = 1'b0;
    sysinv_queue            = 1'b0;
    sysinv_now              = 1'b0;
    sweep_finish            = 1'b0;
    full                    = &t_flit.byte_mask;
    sector                  = t_flit.sector;
    present                 = hit && hit_valid[sector];
    allocating              = t_flit.policy == RVM_POL_NORMAL || t_flit.policy == RVM_POL_STREAM;
    force_memory            = t_flit.scope == RVM_SCOPE_SYS && t_flit.sys_shared;
    hit_sectors             = force_memory ? '0 : t_flit.sectors & (hit ? hit_valid : '0);
    miss_sectors            = t_flit.sectors & ~hit_sectors;
    fresh                   = '0;
    lookup_hit              = t_flit.kind == RVM_REQ_READ ? miss_sectors == '0 : present;
    allocate_victim         = 1'b0;
    write_back              = 1'b0;
    maint_retry             = 1'b0;
    scrub_retry             = 1'b0;
    lock_rebuild            = 1'b0;
    fill_sectors            = '1;
    fresh.tag               = tag_of(t_line);
    fresh.sys               = t_flit.sys_shared;

    t_next.set              = t_set;
    t_next.line             = t_line;
    t_next.sector           = sector;
    t_next.byte_mask        = t_flit.byte_mask;
    t_next.job_dst          = t_flit.src;
    t_next.job_id           = t_flit.id;
    t_next.job_warp         = t_flit.warp;
    for (int s = 0; s < RVM_SECTORS; s++) t_write_data[s] = t_flit.data;

    if (t_valid) begin
      unique case (t_kind)
        PASS_REQ: begin
          unique case (t_flit.kind)
            RVM_REQ_READ: begin
              if (lock_line_hit || amo_line_hit || (!t_replay && replay_hit)) begin
                do_replay = 1'b1;
              end else if (miss_sectors != '0 && wb_match && wb_match_awaiting) begin
                do_replay = 1'b1;
              end else if (miss_sectors != '0 && mshr_match && (wb_match || !mshr_match_open
                           || mshr_match_full || (force_memory && mshr_match_install))) begin
                do_replay = 1'b1;
              end else if (miss_sectors != '0 && !mshr_match && !mshr_free) begin
                do_replay = 1'b1;
              end else if (miss_sectors != '0 && !mshr_match && allocating && !force_memory
                           && !hit && victim_found && !evict_ok) begin
                do_replay = 1'b1;
              end else begin
                // hit part from the array
                if (hit_sectors != '0) begin
                  t_next_valid       = 1'b1;
                  t_next.op          = DOP_READ;
                  t_next.access      = 1'b1;
                  t_next.way         = hit_way;
                  t_next.sectors     = hit_sectors;
                  t_next.poison      = hit_poison;
                  t_next.job         = 1'b1;
                  t_next.job_kind    = RVM_RSP_FILL;
                  t_next.job_sectors = hit_sectors;
                  for (int s = 0; s < RVM_SECTORS; s++) begin
                    t_next.job_status[s] = hit_poison[s] ? RVM_ERR_DATA : RVM_ERR_NONE;
                  end
                  lru_new   = plru_update(lru, hit_way, 1'b0);
                  lru_write = t_flit.policy == RVM_POL_NORMAL;
                end
                // miss part through an entry
                if (miss_sectors != '0) begin
                  mshr_cmd                = 1'b1;
                  mshr_cmd_need           = miss_sectors;
                  mshr_cmd_waiter         = 1'b1;
                  mshr_cmd_waiter_sectors = miss_sectors;
                  if (!mshr_match) begin
                    mshr_cmd_alloc = 1'b1;
                    mshr_cmd_index = mshr_free_index;
                    // buffered bytes of the line are copied in, and a fully buffered sector is not
                    // read. a fill into a present line takes none for the sectors valid there,
                    // because those are newer and the install would overwrite them
                    if (wb_match) begin
                      fill_sectors = hit && allocating && !force_memory ? ~hit_valid : '1;
                      mshr_cmd_forward = 1'b1;
                      mshr_cmd_forward_poison = wb_match_poison & fill_sectors;
                      for (int s = 0; s < RVM_SECTORS; s++) begin
                        mshr_cmd_forward_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] =
                            wb_match_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES]
                            & {RVM_SECTOR_BYTES{fill_sectors[s]}};
                      end
                      mshr_cmd_need       = miss_sectors & ~buffered_full;
                      t_next_valid        = 1'b1;
                      t_next.forward      = 1'b1;
                      t_next.forward_wb   = wb_match_index;
                      t_next.forward_mshr = mshr_free_index;
                    end
                    // a miss whose set has every way held by pending misses, locks or atomics
                    // is read without allocating, so it does not wait for one of them to finish
                    mshr_cmd_install = allocating && !force_memory && (hit || victim_found);
                    mshr_cmd_way     = hit ? hit_way : victim;
                    allocate_victim  = allocating && !force_memory && !hit && victim_found;
                  end
                end
              end
            end

            RVM_REQ_WRITE: begin
              if (lock_merge_hit && present && !full && !t_flit.sys_shared && !amo_line_hit
                  && (t_replay || !replay_hit)) begin
                // a partial store joins the pending write of an earlier store to its sector, and
                // its acknowledgment takes the lock's poison in the result stage
                lock_merge        = 1'b1;
                t_next_valid      = 1'b1;
                t_next.way        = hit_way;
                t_next.lock       = lock_merge_index;
                t_next.lock_merge = 1'b1;
                t_next.job        = 1'b1;
                t_next.job_kind   = RVM_RSP_ACK;
                lru_new           = plru_update(lru, hit_way, 1'b0);
                lru_write         = t_flit.policy == RVM_POL_NORMAL;
              end else if ((lock_line_hit && !(lock_line_stores && !lock_sector_hit && present
                           && !full && !t_flit.sys_shared)) || amo_line_hit
                           || (!t_replay && replay_hit)) begin
                // a partial store to another sector of a line with store locks only takes its own
                do_replay = 1'b1;
              end else if (t_flit.sys_shared) begin
                // written through: the array if present, and the buffer in every case
                if (mshr_match || (wb_match && !wb_match_open) || (!wb_match && !wb_free)
                    || (present && !full && !lock_free_valid)) begin
                  do_replay = 1'b1;
                end else begin
                  wb_cmd           = 1'b1;
                  wb_cmd_alloc     = !wb_match;
                  wb_cmd_index     = wb_match ? wb_match_index : wb_free_index;
                  wb_cmd_write     = 1'b1;
                  wb_cmd_ack       = 1'b1;
                  wb_cmd_ack_error = present && !full && hit_poison[sector];
                  wb_cmd_poison    = present && !full && hit_poison[sector];
                  if (present && full) begin
                    next_entry[hit_way].poison[sector] = 1'b0;
                    t_next_valid                       = 1'b1;
                    t_next.op                          = DOP_WRITE;
                    t_next.access                      = 1'b1;
                    t_next.write                       = 1'b1;
                    t_next.way                         = hit_way;
                    t_next.sectors                     = RVM_SECTORS'(1) << sector;
                  end else if (present) begin
                    lock_alloc     = 1'b1;
                    lock_alloc_way = hit_way;
                    t_next_valid   = 1'b1;
                    t_next.op      = DOP_RMW;
                    t_next.access  = 1'b1;
                    t_next.way     = hit_way;
                    t_next.sectors = RVM_SECTORS'(1) << sector;
                    t_next.poison  = hit_poison;
                    t_next.lock    = lock_free_index;
                  end
                end
              end else if (present) begin
                // hit on a valid sector
                if (!full && !lock_free_valid) begin
                  do_replay = 1'b1;
                end else begin
                  t_next_valid    = 1'b1;
                  t_next.access   = 1'b1;
                  t_next.way      = hit_way;
                  t_next.sectors  = RVM_SECTORS'(1) << sector;
                  t_next.job      = 1'b1;
                  t_next.job_kind = RVM_RSP_ACK;
                  t_next.poison   = hit_poison;
                  lru_new         = plru_update(lru, hit_way, 1'b0);
                  lru_write       = t_flit.policy == RVM_POL_NORMAL;
                  if (full) begin
                    next_entry[hit_way].dirty[sector]  = 1'b1;
                    next_entry[hit_way].poison[sector] = 1'b0;
                    t_next.op    = DOP_WRITE;
                    t_next.write = 1'b1;
                  end else begin
                    lock_alloc       = 1'b1;
                    lock_alloc_way   = hit_way;
                    lock_alloc_dirty = 1'b1;
                    t_next.op        = DOP_RMW;
                    t_next.lock      = lock_free_index;
                  end
                end
              end else if (mshr_match) begin
                // merged under the fill, but never into a system-shared miss, which an invalidation may
                // close and drop. a write to a sector that an older read waits on replays until the fill
                // has answered that read, because the fill carries every merged byte
                if (mshr_match_open && mshr_match_install && !mshr_match_sys
                    && !mshr_match_readers[sector]) begin
                  mshr_cmd        = 1'b1;
                  mshr_cmd_write  = 1'b1;
                  mshr_cmd_need   = full ? '0 : RVM_SECTORS'(1) << sector;
                  t_next_valid    = 1'b1;
                  t_next.job      = 1'b1;
                  t_next.job_kind = RVM_RSP_ACK;
                end else begin
                  do_replay = 1'b1;
                end
              end else if (hit && full) begin
                // line present, sector filled by the write alone
                next_entry[hit_way].valid[sector]  = 1'b1;
                next_entry[hit_way].dirty[sector]  = 1'b1;
                next_entry[hit_way].poison[sector] = 1'b0;
                t_next_valid                       = 1'b1;
                t_next.op                          = DOP_WRITE;
                t_next.access                      = 1'b1;
                t_next.write                       = 1'b1;
                t_next.way                         = hit_way;
                t_next.sectors                     = RVM_SECTORS'(1) << sector;
                t_next.job                         = 1'b1;
                t_next.job_kind                    = RVM_RSP_ACK;
              end else if (!allocating) begin
                // uncached miss to the buffer
                if ((wb_match && !wb_match_open) || (!wb_match && !wb_free)) begin
                  do_replay = 1'b1;
                end else begin
                  wb_cmd          = 1'b1;
                  wb_cmd_alloc    = !wb_match;
                  wb_cmd_index    = wb_match ? wb_match_index : wb_free_index;
                  wb_cmd_write    = 1'b1;
                  t_next_valid    = 1'b1;
                  t_next.job      = 1'b1;
                  t_next.job_kind = RVM_RSP_ACK;
                end
              end else if (wb_match || (!hit && !evict_ok) || (!full && !mshr_free)
                           || (full && !hit && victim_dirty != '0 && !lock_free_valid)) begin
                do_replay = 1'b1;
              end else begin
                // a partial write fetches its sector into the present line or a new way
                allocate_victim = !hit;
                fresh.sys       = 1'b0;
                t_next_valid    = 1'b1;
                t_next.job      = 1'b1;
                t_next.job_kind = RVM_RSP_ACK;
                if (!full) begin
                  mshr_cmd         = 1'b1;
                  mshr_cmd_alloc   = 1'b1;
                  mshr_cmd_index   = mshr_free_index;
                  mshr_cmd_install = 1'b1;
                  mshr_cmd_way     = hit ? hit_way : victim;
                  mshr_cmd_write   = 1'b1;
                  mshr_cmd_need    = RVM_SECTORS'(1) << sector;
                end else if (victim_dirty != '0) begin
                  // the sector is written by a second pass after the victim has been read
                  lock_alloc          = 1'b1;
                  lock_alloc_way      = victim;
                  lock_alloc_allocate = 1'b1;
                  lock_alloc_dirty    = 1'b1;
                  lock_alloc_ready    = 1'b1;
                end else begin
                  fresh.valid[sector] = 1'b1;
                  fresh.dirty[sector] = 1'b1;
                  t_next.op           = DOP_WRITE;
                  t_next.access       = 1'b1;
                  t_next.write        = 1'b1;
                  t_next.way          = victim;
                  t_next.sectors      = RVM_SECTORS'(1) << sector;
                end
              end
            end

            RVM_REQ_ATOMIC: begin
              // performed on a valid sector, a missing one is fetched first and the atomic waits.
              // An atomic in flight on the line does not hold back another one on a present
              // sector, because the atomic unit forwards its result by set, way and sector.
              if (lock_line_hit || (amo_line_hit && !present) || (!t_replay && replay_hit)
                  || (wb_match && !(present && t_flit.sys_shared && wb_match_open)) || mshr_match) begin
                do_replay = 1'b1;
              end else if (present && t_flit.sys_shared && !wb_match && !wb_free) begin
                do_replay = 1'b1;
              end else if (present) begin
                // a system-shared line stays clean, its result goes to memory through a buffer entry
                // that the atomic unit fills and frees once the response has been sent. An open
                // entry of a store to the line takes the result as a merge
                if (t_flit.sys_shared) begin
                  wb_cmd           = 1'b1;
                  wb_cmd_alloc     = !wb_match;
                  wb_cmd_index     = wb_match ? wb_match_index : wb_free_index;
                  wb_cmd_atomic    = 1'b1;
                  wb_cmd_line_mask = atomic_bytes;
                  t_next.through   = 1'b1;
                  t_next.wb_index  = wb_match ? wb_match_index : wb_free_index;
                end else begin
                  next_entry[hit_way].dirty[sector] = 1'b1;
                end
                // an atomic right behind another on its sector takes the sector from the unit
                t_next_valid     = 1'b1;
                t_next.op        = DOP_ATOMIC;
                t_next.access    = !amo_follow_ways[hit_way] || t_flit.sys_shared;
                t_next.way       = hit_way;
                t_next.sectors   = t_next.access ? RVM_SECTORS'(1) << sector : '0;
                t_next.poison    = hit_poison;
                t_next.amo       = t_flit.amo;
                t_next.amo_wide  = t_flit.amo_wide;
                t_next.amo_valid = t_flit.amo_valid;
                t_next.amo_word  = t_flit.amo_word;
                lru_new          = plru_update(lru, hit_way, 1'b0);
                lru_write        = t_flit.policy == RVM_POL_NORMAL;
              end else if (!mshr_free || (!hit && !evict_ok)) begin
                do_replay = 1'b1;
              end else begin
                do_park          = 1'b1;
                mshr_cmd         = 1'b1;
                mshr_cmd_alloc   = 1'b1;
                mshr_cmd_index   = mshr_free_index;
                mshr_cmd_install = 1'b1;
                mshr_cmd_way     = hit ? hit_way : victim;
                mshr_cmd_need    = RVM_SECTORS'(1) << sector;
                allocate_victim  = !hit;
              end
            end

            default: begin
              // system invalidation
              if (!sweep_active && !sys_present && !mshr_sys_pending) begin
                sysinv_now = 1'b1;
              end else if (!sweep_active) begin
                sysinv_start = 1'b1;
              end else begin
                sysinv_queue = 1'b1;
              end
            end
          endcase
        end

        PASS_LOCK: begin
          if (amo_line_hit) begin
            lock_retry = 1'b1;
          end else if (lock_refill && lock_dirty) begin
            // the read of a store lock found a fresh double-bit error in a clean sector. the
            // sector is dropped and the acknowledged bytes go to a miss as a partial write, so
            // that the copy in memory is fetched and merged under them
            if (mshr_match || wb_match || !mshr_free) begin
              lock_retry = 1'b1;
              lock_park  = 1'b1;
            end else begin
              lock_done = 1'b1;
              if (entry[lock_way].tag == tag_of(t_line)) begin
                next_entry[lock_way].valid[lock_sector]  = 1'b0;
                next_entry[lock_way].dirty[lock_sector]  = 1'b0;
                next_entry[lock_way].poison[lock_sector] = 1'b0;
              end
              mshr_cmd         = 1'b1;
              mshr_cmd_alloc   = 1'b1;
              mshr_cmd_index   = mshr_free_index;
              mshr_cmd_install = 1'b1;
              mshr_cmd_way     = lock_way;
              mshr_cmd_write   = 1'b1;
              mshr_cmd_need    = RVM_SECTORS'(1) << lock_sector;
            end
          end else if (lock_refill) begin
            // a system-shared store has written its bytes through, so the sector is only dropped
            lock_done = 1'b1;
            if (entry[lock_way].tag == tag_of(t_line)) begin
              next_entry[lock_way].valid[lock_sector] = 1'b0;
              next_entry[lock_way].dirty[lock_sector] = 1'b0;
            end
          end else if (lock_reading) begin
            // correction read, skipped when the line has left its way
            if (entry[lock_way].tag == tag_of(t_line) && entry[lock_way].valid[lock_sector]) begin
              t_next_valid   = 1'b1;
              t_next.op      = DOP_FIX_READ;
              t_next.access  = 1'b1;
              t_next.way     = lock_way;
              t_next.sector  = lock_sector;
              t_next.sectors = RVM_SECTORS'(1) << lock_sector;
              t_next.poison  = entry[lock_way].poison;
              t_next.lock    = t_lock;
            end else begin
              lock_done = 1'b1;
            end
          end else begin
            lock_done = 1'b1;
            // the write of a write lock has been acknowledged and must land even when an
            // uncorrectable tag error has dropped the entry. the entry is then rebuilt with this
            // sector alone
            lock_rebuild = lock_dirty &&
                (entry[lock_way].tag != tag_of(t_line) || entry[lock_way].valid == '0);
            if (lock_rebuild) begin
              next_entry[lock_way]     = '0;
              next_entry[lock_way].tag = tag_of(t_line);
            end
            // a store lock also writes a sector that a rebuild by the lock of another sector of
            // the line has left invalid
            if (lock_rebuild || (entry[lock_way].tag == tag_of(
                    t_line
                ) && (lock_allocate || lock_dirty || entry[lock_way].valid[lock_sector]))) begin
              if (lock_fix) begin
                if (entry[lock_way].dirty[lock_sector]) begin
                  next_entry[lock_way].poison[lock_sector] = 1'b1;
                end else begin
                  next_entry[lock_way].valid[lock_sector] = 1'b0;
                end
              end else begin
                next_entry[lock_way].valid[lock_sector]  = 1'b1;
                next_entry[lock_way].poison[lock_sector] = lock_poison;
                if (lock_dirty) next_entry[lock_way].dirty[lock_sector] = 1'b1;
                t_next_valid   = 1'b1;
                t_next.op      = DOP_WRITE;
                t_next.access  = 1'b1;
                t_next.write   = 1'b1;
                t_next.way     = lock_way;
                t_next.sectors = RVM_SECTORS'(1) << lock_sector;
                for (int s = 0; s < RVM_SECTORS; s++) t_write_data[s] = lock_data;
              end
            end
          end
        end

        PASS_INSTALL: begin
          if (!install_enable) begin
            install_done = 1'b1;
          end else if (install_failed_bytes != '0 && (!wb_free || wb_match)) begin
            install_retry = 1'b1;
          end else begin
            install_done = 1'b1;
            if (entry[install_way].tag != tag_of(t_line)) begin
              next_entry[install_way]     = '0;
              next_entry[install_way].tag = tag_of(t_line);
            end
            next_entry[install_way].sys = install_sys;
            next_entry[install_way].valid = next_entry[install_way].valid | install_sectors;
            next_entry[install_way].dirty = next_entry[install_way].dirty | install_dirty;
            next_entry[install_way].poison = (next_entry[install_way].poison & ~install_sectors)
                                           | install_poison;
            t_next_valid = 1'b1;
            t_next.op = DOP_WRITE;
            t_next.access = install_sectors != '0;
            t_next.write = 1'b1;
            t_next.way = install_way;
            t_next.sectors = install_sectors;
            t_write_data = install_data;
            if (install_failed_bytes != '0) begin
              wb_cmd                 = 1'b1;
              wb_cmd_alloc           = 1'b1;
              wb_cmd_index           = wb_free_index;
              wb_cmd_line_mask       = install_failed_bytes;
              t_next.wb_line         = 1'b1;
              t_next.wb_from_install = 1'b1;
              t_next.wb_index        = wb_free_index;
            end
          end
        end

        PASS_MAINT: begin
          // maintenance: write back the way if it is dirty and in scope, then invalidate it if asked
          if (entry[victim].valid != '0 && (!sweep_cmd.ranged
              || (victim_line >= sweep_cmd.base && victim_line <= sweep_cmd.limit))) begin
            if (victim_dirty != '0 && (!wb_free || wb_victim_match)) begin
              maint_retry = 1'b1;
            end else begin
              write_back               = 1'b1;
              next_entry[victim].dirty = '0;
              if (sweep_cmd.invalidate) next_entry[victim] = '0;
            end
          end
        end

        PASS_SCRUB: begin
          // a sector under a correction, read-modify-write or atomic is scrubbed once they are done
          if (scrub_held_ways[scrub_way]) begin
            scrub_retry = 1'b1;
          end else if (entry[scrub_way].valid[scrub_sector]) begin
            t_next_valid   = 1'b1;
            t_next.op      = DOP_SCRUB;
            t_next.access  = 1'b1;
            t_next.way     = scrub_way;
            t_next.sector  = scrub_sector;
            t_next.sectors = RVM_SECTORS'(1) << scrub_sector;
            t_next.poison  = entry[scrub_way].poison;
            t_next.line    = line_of(entry[scrub_way].tag, t_set);
          end
        end

        default: begin
          // sweep: system-shared lines are clean and simply dropped
          for (int w = 0; w < Ways; w++) begin
            if (entry[w].sys && entry[w].dirty == '0) next_entry[w].valid = '0;
          end
          sweep_finish = t_set == SetW'(Sets - 1);
        end
      endcase
    end

    // a new way for the line, and the write-back of the dirty sectors it held
    if (allocate_victim) begin
      next_entry[victim] = fresh;
      lru_new = plru_update(lru, victim,
                            t_flit.kind != RVM_REQ_ATOMIC && t_flit.policy == RVM_POL_STREAM);
      lru_write = 1'b1;
    end
    if ((allocate_victim || write_back) && victim_dirty != '0) begin
      t_next_valid      = 1'b1;
      t_next.op         = DOP_EVICT;
      t_next.access     = 1'b1;
      t_next.way        = victim;
      t_next.sectors    = '1;
      t_next.line       = victim_line;
      t_next.poison     = entry[victim].poison;
      t_next.wb_line    = 1'b1;
      t_next.wb_index   = wb_free_index;
      t_next.wb_sectors = victim_dirty;
      wb_cmd            = 1'b1;
      wb_cmd_alloc      = 1'b1;
      wb_cmd_index      = wb_free_index;
      wb_cmd_line       = victim_line;
      for (int s = 0; s < RVM_SECTORS; s++) begin
        wb_cmd_line_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] = {RVM_SECTOR_BYTES{victim_dirty[s]}};
      end
    end

    if (do_replay) begin
      next_entry   = entry;
      lru_write    = 1'b0;
      t_next_valid = 1'b0;
      mshr_cmd     = 1'b0;
      wb_cmd       = 1'b0;
      lock_alloc   = 1'b0;
      lock_merge   = 1'b0;
    end
    victim_taken = allocate_victim && !do_replay;
  end

`ifndef SYNTHESIS
  // a replayed pass leaves no trace
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && do_replay |->
      !mshr_cmd && !wb_cmd && !lock_alloc && !lock_merge && !t_next_valid && !lru_write
      && next_entry == entry)
  else $error("rvm_l2_decide: replayed pass changed state");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid |-> $onehot0(
      {
        do_replay,
        do_park,
        lock_retry,
        lock_done,
        install_retry,
        install_done,
        maint_retry,
        scrub_retry
      }
  ))
  else $error("rvm_l2_decide: more than one outcome for a pass");

  // a line sits in one way, and a way that a miss, lock or atomic holds is never replaced
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && t_kind == PASS_REQ |-> $onehot0(
      hit_vector
  ))
  else $error("rvm_l2_decide: line present in two ways");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && victim_taken |-> victim_found && !held_ways[victim])
  else $error("rvm_l2_decide: held way chosen as victim");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_next_valid && t_next.op == DOP_EVICT |-> !held_ways[victim] && wb_free)
  else $error("rvm_l2_decide: eviction of a held way or without a free buffer entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && mshr_cmd && mshr_cmd_alloc && mshr_cmd_install && !hit_vector[mshr_cmd_way]
      && !(t_kind == PASS_LOCK && mshr_cmd_way == lock_way) |-> !held_ways[mshr_cmd_way])
  else $error("rvm_l2_decide: miss installs into a held way other than its own line's");

  // one entry per line in the miss handler, commands only to free or matching entries
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && mshr_cmd && mshr_cmd_alloc |->
      mshr_free && !mshr_match && mshr_cmd_index == mshr_free_index)
  else $error("rvm_l2_decide: miss entry allocated for a line that has one, or none free");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && mshr_cmd && !mshr_cmd_alloc |->
      mshr_match && mshr_match_open && mshr_cmd_index == mshr_match_index)
  else $error("rvm_l2_decide: merge into a closed or foreign miss entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && wb_cmd && wb_cmd_alloc |-> wb_free && wb_cmd_index == wb_free_index)
  else $error("rvm_l2_decide: write-back entry allocated with none free");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && lock_alloc |-> lock_free_valid)
  else $error("rvm_l2_decide: lock allocated with none free");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && lock_alloc |->
      !lock_sector_hit && (!lock_line_hit || (lock_line_stores && lock_alloc_dirty
      && !lock_alloc_allocate && !lock_alloc_fix && !lock_alloc_ready)))
  else $error("rvm_l2_decide: lock taken beside a lock of its sector or of another kind");
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && lock_merge |->
      t_kind == PASS_REQ && t_flit.kind == RVM_REQ_WRITE && lock_merge_hit && lock_line_hit
      && hit_way == lock_merge_way && !lock_alloc && !mshr_cmd && !wb_cmd && next_entry == entry)
  else $error("rvm_l2_decide: store merged into a lock of another way, or with other commands");

  // a store lock poisons only a sector that was dirty or poisoned before its read
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == PASS_LOCK && lock_done && lock_dirty && !lock_allocate && lock_poison
      && entry[lock_way].tag == tag_of(t_line) && entry[lock_way].valid[lock_sector]
      |-> entry[lock_way].dirty[lock_sector] || entry[lock_way].poison[lock_sector])
  else $error("rvm_l2_decide: store lock poisons a sector that was clean");
`endif

endmodule
