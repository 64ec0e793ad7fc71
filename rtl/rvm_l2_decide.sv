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
    input logic                                   t_fill_failed,
    /* verilator lint_off UNUSEDSIGNAL */  // the flit is passed whole, its routing fields are used elsewhere
    input req_flit_t                              t_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [$clog2(CFG.l2_sets)-1:0] t_set,
    input rvm_line_t                              t_line,
    input logic         [             LOCK_W-1:0] t_lock,
    input entry_t       [        CFG.l2_ways-1:0] entry,
    input logic                                   tag_error,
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

    // kinds of free entry that the replay head waits for
    input logic replay_wants_mshr,
    input logic replay_wants_wb,
    input logic replay_wants_lock,

    // lock of a lock pass, and a free lock for a new read-modify-write
    input logic                                       lock_free_valid,
    input logic             [             LOCK_W-1:0] lock_free_index,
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
    output logic                                       sweep_retry,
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

  // Tree pseudo-lru, a node bit of 1 sends the victim search to the upper half. Each way is the
  // AND of the node bits on its own path, so the choice is one-hot without a decoder.
  function automatic logic [Ways-1:0] plru_victim(input logic [Ways-2:0] bits);
    logic        [Ways-1:0] result;
    int unsigned            node;
    logic                   direction;
    for (int way = 0; way < Ways; way++) begin
      result[way] = 1'b1;
      node        = 0;
      for (int level = 0; level < WayW; level++) begin
        direction   = way[WayW-1-level];
        result[way] = result[way] && bits[node] == direction;
        node        = 2 * node + 1 + 32'(direction);
      end
    end
    return result;
  endfunction

  // the tree after an access of a one-hot way, turned from it or toward it
  function automatic logic [Ways-2:0] plru_update(input logic [Ways-2:0] bits,
                                                  input logic [Ways-1:0] ways, input logic toward);
    int unsigned            node;
    logic                   direction;
    logic        [Ways-2:0] touched;
    logic        [Ways-2:0] upper;
    touched = '0;
    upper   = '0;
    for (int way = 0; way < Ways; way++) begin
      node = 0;
      for (int level = 0; level < WayW; level++) begin
        direction     = way[WayW-1-level];
        touched[node] = touched[node] || ways[way];
        upper[node]   = upper[node] || (ways[way] && direction);
        node          = 2 * node + 1 + 32'(direction);
      end
    end
    return (bits & ~touched) | (touched & (toward ? upper : ~upper));
  endfunction

  logic             [Ways-1:0] tag_match;
  logic             [Ways-1:0] hit_vector;
  logic                        hit;
  logic             [WayW-1:0] hit_way;
  rvm_sector_mask_t            hit_valid;
  rvm_sector_mask_t            hit_poison;
  logic                        hit_present;
  logic             [Ways-1:0] cover_ways;
  logic             [Ways-1:0] overlap_ways;
  logic                        victim_found;
  logic             [WayW-1:0] victim;
  rvm_sector_mask_t            victim_dirty;
  logic                        victim_has_dirty;
  rvm_sector_mask_t            victim_poison;
  logic                        evict_ok;
  rvm_line_t                   victim_line;
  logic                        victim_taken;

  // every way is looked up in the write-back buffer before the victim is known
  always_comb begin
    for (int w = 0; w < Ways; w++) way_line[w] = line_of(entry[w].tag, t_set);
  end

  // free entries open to the pass, a new request leaves those the replay head waits for
  logic new_request;
  logic mshr_free_pass;
  logic wb_free_pass;
  logic lock_free_pass;

  assign new_request    = t_kind == PASS_REQ && !t_replay;
  assign mshr_free_pass = mshr_free && !(new_request && replay_wants_mshr);
  assign wb_free_pass   = wb_free && !(new_request && replay_wants_wb);
  assign lock_free_pass = lock_free_valid && !(new_request && replay_wants_lock);

  // Hit. A line sits in one way at most, so the hit way and its fields are taken by AND-OR from
  // the compare vector and not through a priority encoder. They are zero without a hit.
  always_comb begin
    logic [Ways-1:0] sector_valid;
    for (int w = 0; w < Ways; w++) begin
      tag_match[w]    = entry[w].tag == tag_of(t_line);
      hit_vector[w]   = entry[w].valid != '0 && tag_match[w];
      sector_valid[w] = entry[w].valid[t_flit.sector];
      cover_ways[w]   = (t_flit.sectors & ~entry[w].valid) == '0;
      overlap_ways[w] = (t_flit.sectors & entry[w].valid) != '0;
    end
    hit         = hit_vector != '0;
    hit_present = (hit_vector & sector_valid) != '0;
    hit_way     = '0;
    hit_valid   = '0;
    hit_poison  = '0;
    for (int w = 0; w < Ways; w++) begin
      if (hit_vector[w]) begin
        hit_way    = hit_way | WayW'(w);
        hit_valid  = hit_valid | entry[w].valid;
        hit_poison = hit_poison | entry[w].poison;
      end
    end
  end

  // lowest set bit as a one-hot vector, through a prefix OR that synthesis builds as a tree
  function automatic logic [Ways-1:0] lowest_of(input logic [Ways-1:0] bits);
    logic [Ways-1:0] below;
    below[0] = 1'b0;
    for (int w = 1; w < Ways; w++) below[w] = below[w-1] | bits[w-1];
    return bits & ~below;
  endfunction

  // Victim: a free way, else the pseudo-lru choice, else the lowest way not held. The choice is
  // one-hot and its fields are selected by AND-OR, because the held ways arrive late.
  logic [Ways-1:0] victim_onehot;

  always_comb begin
    logic [Ways-1:0] empty;
    logic [Ways-1:0] lru_onehot;
    logic [Ways-1:0] way_dirty;
    logic [Ways-1:0] way_evictable;
    for (int w = 0; w < Ways; w++) begin
      empty[w]         = !held_ways[w] && entry[w].valid == '0;
      way_dirty[w]     = (entry[w].dirty & entry[w].valid) != '0;
      way_evictable[w] = !way_dirty[w] || (wb_free_pass && !wb_way_match[w]);
    end
    lru_onehot   = plru_victim(lru);
    victim_found = 1'b0;
    if (held_ways != '1) begin
      victim_found = 1'b1;
    end
    if (empty != '0) victim_onehot = lowest_of(empty);
    else if ((lru_onehot & ~held_ways) != '0) victim_onehot = lru_onehot;
    else victim_onehot = lowest_of(~held_ways);
    // a maintenance pass names its way
    if (t_kind == PASS_MAINT) victim_onehot = Ways'(1) << maint_way;

    // the eviction check is made per way and selected, so it does not wait for the dirty mask
    victim           = '0;
    victim_dirty     = '0;
    victim_has_dirty = 1'b0;
    victim_poison    = '0;
    victim_line      = '0;
    evict_ok         = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (victim_onehot[w]) begin
        victim           = victim | WayW'(w);
        victim_dirty     = victim_dirty | (entry[w].dirty & entry[w].valid);
        victim_has_dirty = victim_has_dirty | way_dirty[w];
        victim_poison    = victim_poison | entry[w].poison;
        victim_line      = victim_line | way_line[w];
        evict_ok         = evict_ok | way_evictable[w];
      end
    end
    evict_ok = evict_ok && victim_found;
  end


  localparam type decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t;

  decision_t            base;
  decision_t            by_request;
  /* verilator lint_off UNUSEDSIGNAL */  // only the allocation of the miss decision is used
  decision_t            by_miss;
  /* verilator lint_on UNUSEDSIGNAL */
  decision_t            by_lock;
  decision_t            by_install;
  decision_t            by_sweep;
  decision_t            by_scrub;
  decision_t            merged;
  logic      [TagW-1:0] line_tag;
  logic      [Ways-2:0] lru_hit;
  entry_t               fresh;
  logic                 allocate_victim;
  logic                 write_back;

  assign line_tag = tag_of(t_line);
  assign lru_hit  = plru_update(lru, hit_vector, 1'b0);

  // a pass that changes nothing
  always_comb begin
    logic force_memory;

    base                   = '0;
    base.next_entry        = entry;
    // a miss entry is allocated only for a line without one, so the index follows the match
    base.mshr_cmd_index    = mshr_match ? mshr_match_index : mshr_free_index;
    // a request allocates a miss entry for the hit way or the victim
    base.mshr_cmd_way      = hit ? hit_way : victim;
    base.wb_cmd_index      = wb_match_index;
    base.wb_cmd_line       = t_line;
    base.lock_alloc_clean  = !entry[hit_way].dirty[t_flit.sector];
    base.lock_alloc_sector = t_flit.sector;
    base.lock_alloc_way    = hit_way;
    base.fresh.tag         = line_tag;
    base.fresh.sys         = t_flit.sys_shared;
    base.t_next.set        = t_set;
    base.t_next.line       = t_line;
    base.t_next.sector     = t_flit.sector;
    base.t_next.clean      = base.lock_alloc_clean;
    base.t_next.byte_mask  = t_flit.byte_mask;
    base.t_next.job_dst    = t_flit.src;
    base.t_next.job_id     = t_flit.id;
    base.t_next.job_warp   = t_flit.warp;
    for (int s = 0; s < RVM_SECTORS; s++) base.t_write_data[s] = t_flit.data;

    // a read hits when no sector of it misses
    force_memory = t_flit.scope == RVM_SCOPE_SYS && t_flit.sys_shared;
    lookup_hit   = t_flit.kind == RVM_REQ_READ
        ? t_flit.sectors == '0 || (!force_memory && (hit_vector & cover_ways) != '0) : hit_present;
  end

  // decisions by pass kind
  rvm_l2_decide_request #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .LOCK_W    (LOCK_W)
  ) u_request (
      .t_replay          (t_replay),
      .t_fill_failed     (t_fill_failed),
      .t_flit            (t_flit),
      .hit               (hit),
      .hit_ways          (hit_vector),
      .hit_way           (hit_way),
      .hit_valid         (hit_valid),
      .hit_poison        (hit_poison),
      .present           (hit_present),
      .cover_ways        (cover_ways),
      .overlap_ways      (overlap_ways),
      .victim_found      (victim_found),
      .victim            (victim),
      .victim_has_dirty  (victim_has_dirty),
      .evict_ok          (evict_ok),
      .lock_line_hit     (lock_line_hit),
      .amo_line_hit      (amo_line_hit),
      .amo_follow_ways   (amo_follow_ways),
      .replay_hit        (replay_hit),
      .lock_merge_hit    (lock_merge_hit),
      .lock_merge_index  (lock_merge_index),
      .lock_sector_hit   (lock_sector_hit),
      .lock_line_stores  (lock_line_stores),
      .lock_free_valid   (lock_free_pass),
      .lock_free_index   (lock_free_index),
      .mshr_match        (mshr_match),
      .mshr_match_open   (mshr_match_open),
      .mshr_match_install(mshr_match_install),
      .mshr_match_sys    (mshr_match_sys),
      .mshr_match_full   (mshr_match_full),
      .mshr_match_readers(mshr_match_readers),
      .mshr_free         (mshr_free_pass),
      .mshr_free_index   (mshr_free_index),
      .wb_match          (wb_match),
      .wb_match_index    (wb_match_index),
      .wb_match_open     (wb_match_open),
      .wb_free           (wb_free_pass),
      .wb_free_index     (wb_free_index),
      .wb_match_mask     (wb_match_mask),
      .wb_match_poison   (wb_match_poison),
      .wb_match_awaiting (wb_match_awaiting),
      .sweep_active      (sweep_active),
      .sys_present       (sys_present),
      .mshr_sys_pending  (mshr_sys_pending),
      .base              (base),
      .decision          (by_request)
  );

  // The request decided as a miss. An allocation is made only on a miss, where the hit fields are
  // all zero, so it is taken from this copy and does not wait for the tag compare.
  rvm_l2_decide_request #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .LOCK_W    (LOCK_W)
  ) u_miss (
      .t_replay          (t_replay),
      .t_fill_failed     (t_fill_failed),
      .t_flit            (t_flit),
      .hit               (1'b0),
      .hit_ways          ('0),
      .hit_way           ('0),
      .hit_valid         ('0),
      .hit_poison        ('0),
      .present           (1'b0),
      .cover_ways        (cover_ways),
      .overlap_ways      (overlap_ways),
      .victim_found      (victim_found),
      .victim            (victim),
      .victim_has_dirty  (victim_has_dirty),
      .evict_ok          (evict_ok),
      .lock_line_hit     (lock_line_hit),
      .amo_line_hit      (amo_line_hit),
      .amo_follow_ways   (amo_follow_ways),
      .replay_hit        (replay_hit),
      .lock_merge_hit    (lock_merge_hit),
      .lock_merge_index  (lock_merge_index),
      .lock_sector_hit   (lock_sector_hit),
      .lock_line_stores  (lock_line_stores),
      .lock_free_valid   (lock_free_pass),
      .lock_free_index   (lock_free_index),
      .mshr_match        (mshr_match),
      .mshr_match_open   (mshr_match_open),
      .mshr_match_install(mshr_match_install),
      .mshr_match_sys    (mshr_match_sys),
      .mshr_match_full   (mshr_match_full),
      .mshr_match_readers(mshr_match_readers),
      .mshr_free         (mshr_free_pass),
      .mshr_free_index   (mshr_free_index),
      .wb_match          (wb_match),
      .wb_match_index    (wb_match_index),
      .wb_match_open     (wb_match_open),
      .wb_free           (wb_free_pass),
      .wb_free_index     (wb_free_index),
      .wb_match_mask     (wb_match_mask),
      .wb_match_poison   (wb_match_poison),
      .wb_match_awaiting (wb_match_awaiting),
      .sweep_active      (sweep_active),
      .sys_present       (sys_present),
      .mshr_sys_pending  (mshr_sys_pending),
      .base              (base),
      .decision          (by_miss)
  );

  rvm_l2_decide_lock #(
      .CFG   (CFG),
      .LOCK_W(LOCK_W)
  ) u_lock (
      .t_lock         (t_lock),
      .line_tag       (line_tag),
      .line_ways      (tag_match),
      .entry          (entry),
      .amo_line_hit   (amo_line_hit),
      .lock_reading   (lock_reading),
      .lock_way       (lock_way),
      .lock_sector    (lock_sector),
      .lock_allocate  (lock_allocate),
      .lock_fix       (lock_fix),
      .lock_dirty     (lock_dirty),
      .lock_clean     (lock_clean),
      .lock_poison    (lock_poison),
      .lock_refill    (lock_refill),
      .lock_data      (lock_data),
      .mshr_match     (mshr_match),
      .mshr_free      (mshr_free),
      .wb_match       (wb_match),
      .base           (base),
      .decision       (by_lock)
  );

  rvm_l2_decide_install #(
      .CFG   (CFG),
      .LOCK_W(LOCK_W)
  ) u_install (
      .line_tag            (line_tag),
      .line_ways           (tag_match),
      .install_enable      (install_enable),
      .install_failed_bytes(install_failed_bytes),
      .install_way         (install_way),
      .install_sys         (install_sys),
      .install_sectors     (install_sectors),
      .install_dirty       (install_dirty),
      .install_poison      (install_poison),
      .install_data        (install_data),
      .wb_match            (wb_match),
      .wb_free             (wb_free),
      .wb_free_index       (wb_free_index),
      .base                (base),
      .decision            (by_install)
  );

  rvm_l2_decide_sweep #(
      .CFG   (CFG),
      .LOCK_W(LOCK_W)
  ) u_sweep (
      .t_kind         (t_kind),
      .t_set          (t_set),
      .entry          (entry),
      .maint_way      (maint_way),
      .way_line       (way_line),
      .wb_way_match   (wb_way_match),
      .wb_free        (wb_free),
      .sweep_cmd      (sweep_cmd),
      .base           (base),
      .decision       (by_sweep)
  );

  rvm_l2_decide_scrub #(
      .CFG   (CFG),
      .LOCK_W(LOCK_W)
  ) u_scrub (
      .entry          (entry),
      .way_line       (way_line),
      .scrub_held_ways(scrub_held_ways),
      .scrub_way      (scrub_way),
      .scrub_sector   (scrub_sector),
      .base           (base),
      .decision       (by_scrub)
  );

  // merge
  always_comb begin
    merged = base;
    if (t_valid) begin
      unique case (t_kind)
        PASS_REQ: begin
          merged                 = by_request;
          merged.allocate_victim = !hit && by_miss.allocate_victim;
          merged.fresh           = by_miss.fresh;
        end
        PASS_LOCK:    merged = by_lock;
        PASS_INSTALL: merged = by_install;
        PASS_SCRUB:   merged = by_scrub;
        default:      merged = by_sweep;
      endcase
    end
  end

  always_comb begin
    next_entry              = merged.next_entry;
    lru_write               = merged.lru_write;
    do_replay               = merged.do_replay;
    do_park                 = merged.do_park;
    t_next_valid            = merged.t_next_valid;
    t_next                  = merged.t_next;
    t_write_data            = merged.t_write_data;
    mshr_cmd                = merged.mshr_cmd;
    mshr_cmd_alloc          = merged.mshr_cmd_alloc;
    mshr_cmd_index          = merged.mshr_cmd_index;
    mshr_cmd_way            = merged.mshr_cmd_way;
    mshr_cmd_install        = merged.mshr_cmd_install;
    mshr_cmd_need           = merged.mshr_cmd_need;
    mshr_cmd_waiter         = merged.mshr_cmd_waiter;
    mshr_cmd_waiter_sectors = merged.mshr_cmd_waiter_sectors;
    mshr_cmd_write          = merged.mshr_cmd_write;
    mshr_cmd_forward        = merged.mshr_cmd_forward;
    mshr_cmd_forward_mask   = merged.mshr_cmd_forward_mask;
    mshr_cmd_forward_poison = merged.mshr_cmd_forward_poison;
    wb_cmd                  = merged.wb_cmd;
    wb_cmd_alloc            = merged.wb_cmd_alloc;
    wb_cmd_index            = merged.wb_cmd_index;
    wb_cmd_line             = merged.wb_cmd_line;
    wb_cmd_line_mask        = merged.wb_cmd_line_mask;
    wb_cmd_write            = merged.wb_cmd_write;
    wb_cmd_poison           = merged.wb_cmd_poison;
    wb_cmd_ack              = merged.wb_cmd_ack;
    wb_cmd_ack_error        = merged.wb_cmd_ack_error;
    wb_cmd_atomic           = merged.wb_cmd_atomic;
    lock_alloc              = merged.lock_alloc;
    lock_alloc_fix          = merged.lock_alloc_fix;
    lock_alloc_allocate     = merged.lock_alloc_allocate;
    lock_alloc_dirty        = merged.lock_alloc_dirty;
    lock_alloc_clean        = merged.lock_alloc_clean;
    lock_alloc_ready        = merged.lock_alloc_ready;
    lock_alloc_sector       = merged.lock_alloc_sector;
    lock_alloc_way          = merged.lock_alloc_way;
    lock_merge              = merged.lock_merge;
    lock_done               = merged.lock_done;
    lock_park               = merged.lock_park;
    lock_retry              = merged.lock_retry;
    lock_rebuild            = merged.lock_rebuild;
    install_done            = merged.install_done;
    install_retry           = merged.install_retry;
    sysinv_start            = merged.sysinv_start;
    sysinv_queue            = merged.sysinv_queue;
    sysinv_now              = merged.sysinv_now;
    sweep_finish            = merged.sweep_finish;
    maint_retry             = merged.maint_retry;
    scrub_retry             = merged.scrub_retry;
    fresh                   = merged.fresh;
    allocate_victim         = merged.allocate_victim;
    write_back              = merged.write_back;

    // a new way for the line, and the write-back of the dirty sectors it held
    if (allocate_victim) begin
      for (int w = 0; w < Ways; w++) begin
        if (victim_onehot[w]) next_entry[w] = fresh;
      end
      lru_write = 1'b1;
    end

    // The tree is taken only with lru_write, which a hit or an allocation sets, so it is selected
    // by the hit alone and not by the decision.
    lru_new = hit ? lru_hit : plru_update(
        lru, victim_onehot, t_flit.kind != RVM_REQ_ATOMIC && t_flit.policy == RVM_POL_STREAM);

    if ((allocate_victim || write_back) && victim_has_dirty) begin
      t_next_valid      = 1'b1;
      t_next.op         = DOP_EVICT;
      t_next.access     = 1'b1;
      t_next.way        = victim;
      t_next.sectors    = '1;
      t_next.line       = victim_line;
      t_next.poison     = victim_poison;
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

    // A pass that read a tag error changes nothing and comes back through its source, which the
    // corrected set written by the tag unit then serves. A request goes back to the replay queue.
    sweep_retry = 1'b0;
    if (t_valid && tag_error) begin
      next_entry   = entry;
      lru_write    = 1'b0;
      t_next_valid = 1'b0;
      mshr_cmd     = 1'b0;
      wb_cmd       = 1'b0;
      lock_alloc   = 1'b0;
      lock_merge   = 1'b0;
      lock_done    = 1'b0;
      lock_park    = 1'b0;
      lock_rebuild = 1'b0;
      do_park      = 1'b0;
      install_done = 1'b0;
      sysinv_start = 1'b0;
      sysinv_queue = 1'b0;
      sysinv_now   = 1'b0;
      sweep_finish = 1'b0;
      do_replay    = t_kind == PASS_REQ;
      lock_retry   = t_kind == PASS_LOCK;
      install_retry = t_kind == PASS_INSTALL;
      maint_retry  = t_kind == PASS_MAINT;
      scrub_retry  = t_kind == PASS_SCRUB;
      sweep_retry  = t_kind == PASS_SWEEP;
    end
    victim_taken = allocate_victim && !do_replay && !tag_error;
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
        scrub_retry,
        sweep_retry
      }
  ))
  else $error("rvm_l2_decide: more than one outcome for a pass");

  // a pass with a tag error leaves no trace and always comes back
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && tag_error |->
      !mshr_cmd && !wb_cmd && !lock_alloc && !lock_merge && !t_next_valid && !lru_write
      && next_entry == entry && (do_replay || lock_retry || install_retry || maint_retry
      || scrub_retry || sweep_retry))
  else $error("rvm_l2_decide: pass with a tag error changed state or was dropped");

  // a line sits in one way, and a way that a miss, lock or atomic holds is never replaced
  assert property (@(posedge clk) disable iff (!rst_n) t_valid && !tag_error && t_kind == PASS_REQ |-> $onehot0(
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
