module rvm_l2_decide_request
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  type         req_flit_t = rvm_req_flit_t,
    parameter  int unsigned LOCK_W     = 3,
    localparam type         entry_t    = rvm_l2_slice_types#(CFG, LOCK_W)::entry_t,
    localparam type         decision_t = rvm_l2_slice_types#(CFG, LOCK_W)::decision_t
) (
    input logic      t_replay,
    input logic      t_fill_failed,
    /* verilator lint_off UNUSEDSIGNAL */  // the flit is passed whole, its routing fields are used elsewhere
    input req_flit_t t_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // lookup of the set, with the hit way also one-hot and the fields of the hit zero without one
    input logic                                       hit,
    input logic             [        CFG.l2_ways-1:0] hit_ways,
    input logic             [$clog2(CFG.l2_ways)-1:0] hit_way,
    input rvm_sector_mask_t                           hit_valid,
    input rvm_sector_mask_t                           hit_poison,
    input logic                                       present,
    input logic             [        CFG.l2_ways-1:0] cover_ways,
    input logic             [        CFG.l2_ways-1:0] overlap_ways,
    input logic                                       victim_found,
    input logic             [$clog2(CFG.l2_ways)-1:0] victim,
    input logic                                       victim_has_dirty,
    input logic                                       evict_ok,

    // line hazards
    input logic                   lock_line_hit,
    input logic                   amo_line_hit,
    input logic [CFG.l2_ways-1:0] amo_follow_ways,
    input logic                   replay_hit,

    // lock of an earlier store to the same sector, open to a merge
    input logic              lock_merge_hit,
    input logic [LOCK_W-1:0] lock_merge_index,
    input logic              lock_sector_hit,
    input logic              lock_line_stores,
    input logic              lock_free_valid,
    input logic [LOCK_W-1:0] lock_free_index,

    // miss handler and write-back buffer lookups
    input logic                                  mshr_match,
    input logic                                  mshr_match_open,
    input logic                                  mshr_match_install,
    input logic                                  mshr_match_sys,
    input logic                                  mshr_match_full,
    input rvm_sector_mask_t                      mshr_match_readers,
    input logic                                  mshr_free,
    input logic             [ RVM_L2_MSHR_W-1:0] mshr_free_index,
    input logic                                  wb_match,
    input logic             [   RVM_L2_WB_W-1:0] wb_match_index,
    input logic                                  wb_match_open,
    input logic                                  wb_free,
    input logic             [   RVM_L2_WB_W-1:0] wb_free_index,
    input logic             [RVM_LINE_BYTES-1:0] wb_match_mask,
    input rvm_sector_mask_t                      wb_match_poison,
    input logic                                  wb_match_awaiting,

    // system invalidation state
    input logic sweep_active,
    input logic sys_present,
    input logic mshr_sys_pending,

    // decision of a pass that changes nothing, and this kind's decision
    input  decision_t base,
    output decision_t decision
);

  // bytes an atomic writes in its line
  logic             [RVM_LINE_BYTES-1:0] atomic_bytes;
  rvm_sector_mask_t                      buffered_full;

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

  always_comb begin
    for (int s = 0; s < RVM_SECTORS; s++) begin
      buffered_full[s] = &wb_match_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
    end
  end

  always_comb begin
    logic                   full;
    logic                   allocating;
    logic                   force_memory;
    rvm_sector_mask_t       hit_sectors;
    rvm_sector_mask_t       miss_sectors;
    logic                   hit_any;
    logic                   miss_any;
    logic             [1:0] sector;
    rvm_sector_mask_t       fill_sectors;

    decision = base;
    full = &t_flit.byte_mask;
    sector = t_flit.sector;
    allocating = t_flit.policy == RVM_POL_NORMAL || t_flit.policy == RVM_POL_STREAM;
    force_memory = t_flit.scope == RVM_SCOPE_SYS && t_flit.sys_shared;
    hit_sectors = force_memory ? '0 : t_flit.sectors & (hit ? hit_valid : '0);
    miss_sectors = t_flit.sectors & ~hit_sectors;

    // whether any sector hits or misses, from the ways that hold or overlap the sectors
    hit_any = !force_memory && (hit_ways & overlap_ways) != '0;
    miss_any = t_flit.sectors != '0 && (force_memory || (hit_ways & cover_ways) == '0);

    // Bytes forwarded from the write-back buffer into a new miss entry. A fill into a present line
    // takes none for the sectors valid there, because those are newer and the install would
    // overwrite them. The mask and poison are formed for every request, because the miss handler
    // reads them only with the forward.
    fill_sectors = hit && allocating && !force_memory ? ~hit_valid : '1;
    decision.mshr_cmd_forward_poison = wb_match_poison & fill_sectors;
    for (int s = 0; s < RVM_SECTORS; s++) begin
      decision.mshr_cmd_forward_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] =
          wb_match_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] & {RVM_SECTOR_BYTES{fill_sectors[s]}};
    end

    unique case (t_flit.kind)
      RVM_REQ_READ: begin
        if (lock_line_hit || amo_line_hit || (!t_replay && replay_hit)) begin
          decision.do_replay = 1'b1;
        end else if (miss_any && wb_match && wb_match_awaiting) begin
          decision.do_replay = 1'b1;
        end else if (miss_any && mshr_match && (wb_match || !mshr_match_open
                     || mshr_match_full || (force_memory && mshr_match_install))) begin
          decision.do_replay = 1'b1;
        end else if (miss_any && !mshr_match && !mshr_free) begin
          decision.do_replay = 1'b1;
        end else if (miss_any && !mshr_match && allocating && !force_memory
                     && !hit && victim_found && !evict_ok) begin
          decision.do_replay = 1'b1;
        end else begin
          // hit part from the array
          if (hit_any) begin
            decision.t_next_valid       = 1'b1;
            decision.t_next.op          = DOP_READ;
            decision.t_next.access      = 1'b1;
            decision.t_next.way         = hit_way;
            decision.t_next.sectors     = hit_sectors;
            decision.t_next.poison      = hit_poison;
            decision.t_next.job         = 1'b1;
            decision.t_next.job_kind    = RVM_RSP_FILL;
            decision.t_next.job_sectors = hit_sectors;
            for (int s = 0; s < RVM_SECTORS; s++) begin
              decision.t_next.job_status[s] = hit_poison[s] ? RVM_ERR_DATA : RVM_ERR_NONE;
            end
            decision.lru_write = t_flit.policy == RVM_POL_NORMAL;
          end
          // miss part through an entry
          if (miss_any) begin
            decision.mshr_cmd                = 1'b1;
            decision.mshr_cmd_need           = miss_sectors;
            decision.mshr_cmd_waiter         = 1'b1;
            decision.mshr_cmd_waiter_sectors = miss_sectors;
            if (!mshr_match) begin
              decision.mshr_cmd_alloc = 1'b1;
              // buffered bytes of the line are copied in, and a fully buffered sector is not read
              if (wb_match) begin
                decision.mshr_cmd_forward    = 1'b1;
                decision.mshr_cmd_need       = miss_sectors & ~buffered_full;
                decision.t_next_valid        = 1'b1;
                decision.t_next.forward      = 1'b1;
                decision.t_next.forward_wb   = wb_match_index;
                decision.t_next.forward_mshr = mshr_free_index;
              end
              // a miss whose set has every way held by pending misses, locks or atomics
              // is read without allocating, so it does not wait for one of them to finish
              decision.mshr_cmd_install = allocating && !force_memory && (hit || victim_found);
              decision.allocate_victim  = allocating && !force_memory && !hit && victim_found;
            end
          end
        end
      end

      RVM_REQ_WRITE: begin
        if (lock_merge_hit && present && !full && !t_flit.sys_shared && !amo_line_hit
            && (t_replay || !replay_hit)) begin
          // a partial store joins the pending write of an earlier store to its sector, and
          // its acknowledgment takes the lock's poison in the result stage
          decision.lock_merge        = 1'b1;
          decision.t_next_valid      = 1'b1;
          decision.t_next.way        = hit_way;
          decision.t_next.lock       = lock_merge_index;
          decision.t_next.lock_merge = 1'b1;
          decision.t_next.job        = 1'b1;
          decision.t_next.job_kind   = RVM_RSP_ACK;
          decision.lru_write         = t_flit.policy == RVM_POL_NORMAL;
        end else if ((lock_line_hit && !(lock_line_stores && !lock_sector_hit && present
                     && !full && !t_flit.sys_shared)) || amo_line_hit
                     || (!t_replay && replay_hit)) begin
          // a partial store to another sector of a line with store locks only takes its own
          decision.do_replay = 1'b1;
        end else if (t_flit.sys_shared) begin
          // written through: the array if present, and the buffer in every case
          if (mshr_match || (wb_match && !wb_match_open) || (!wb_match && !wb_free)
              || (present && !full && !lock_free_valid)) begin
            decision.do_replay = 1'b1;
          end else begin
            decision.wb_cmd           = 1'b1;
            decision.wb_cmd_alloc     = !wb_match;
            decision.wb_cmd_index     = wb_match ? wb_match_index : wb_free_index;
            decision.wb_cmd_write     = 1'b1;
            decision.wb_cmd_ack       = 1'b1;
            decision.wb_cmd_ack_error = present && !full && hit_poison[sector];
            decision.wb_cmd_poison    = present && !full && hit_poison[sector];
            if (present && full) begin
              for (int w = 0; w < CFG.l2_ways; w++) begin
                if (hit_ways[w]) decision.next_entry[w].poison[sector] = 1'b0;
              end
              decision.t_next_valid   = 1'b1;
              decision.t_next.op      = DOP_WRITE;
              decision.t_next.access  = 1'b1;
              decision.t_next.write   = 1'b1;
              decision.t_next.way     = hit_way;
              decision.t_next.sectors = RVM_SECTORS'(1) << sector;
            end else if (present) begin
              decision.lock_alloc     = 1'b1;
              decision.lock_alloc_way = hit_way;
              decision.t_next_valid   = 1'b1;
              decision.t_next.op      = DOP_RMW;
              decision.t_next.access  = 1'b1;
              decision.t_next.way     = hit_way;
              decision.t_next.sectors = RVM_SECTORS'(1) << sector;
              decision.t_next.poison  = hit_poison;
              decision.t_next.lock    = lock_free_index;
            end
          end
        end else if (present) begin
          // hit on a valid sector
          if (!full && !lock_free_valid) begin
            decision.do_replay = 1'b1;
          end else begin
            decision.t_next_valid    = 1'b1;
            decision.t_next.access   = 1'b1;
            decision.t_next.way      = hit_way;
            decision.t_next.sectors  = RVM_SECTORS'(1) << sector;
            decision.t_next.job      = 1'b1;
            decision.t_next.job_kind = RVM_RSP_ACK;
            decision.t_next.poison   = hit_poison;
            decision.lru_write       = t_flit.policy == RVM_POL_NORMAL;
            if (full) begin
              for (int w = 0; w < CFG.l2_ways; w++) begin
                if (hit_ways[w]) begin
                  decision.next_entry[w].dirty[sector]  = 1'b1;
                  decision.next_entry[w].poison[sector] = 1'b0;
                end
              end
              decision.t_next.op    = DOP_WRITE;
              decision.t_next.write = 1'b1;
            end else begin
              decision.lock_alloc       = 1'b1;
              decision.lock_alloc_way   = hit_way;
              decision.lock_alloc_dirty = 1'b1;
              decision.t_next.op        = DOP_RMW;
              decision.t_next.lock      = lock_free_index;
            end
          end
        end else if (mshr_match) begin
          // merged under the fill, but never into a system-shared miss, which an invalidation may
          // close and drop. a write to a sector that an older read waits on replays until the fill
          // has answered that read, because the fill carries every merged byte
          if (mshr_match_open && mshr_match_install && !mshr_match_sys
              && !mshr_match_readers[sector]) begin
            decision.mshr_cmd        = 1'b1;
            decision.mshr_cmd_write  = 1'b1;
            decision.mshr_cmd_need   = full ? '0 : RVM_SECTORS'(1) << sector;
            decision.t_next_valid    = 1'b1;
            decision.t_next.job      = 1'b1;
            decision.t_next.job_kind = RVM_RSP_ACK;
          end else begin
            decision.do_replay = 1'b1;
          end
        end else if (hit && full) begin
          // line present, sector filled by the write alone
          for (int w = 0; w < CFG.l2_ways; w++) begin
            if (hit_ways[w]) begin
              decision.next_entry[w].valid[sector]  = 1'b1;
              decision.next_entry[w].dirty[sector]  = 1'b1;
              decision.next_entry[w].poison[sector] = 1'b0;
            end
          end
          decision.t_next_valid    = 1'b1;
          decision.t_next.op       = DOP_WRITE;
          decision.t_next.access   = 1'b1;
          decision.t_next.write    = 1'b1;
          decision.t_next.way      = hit_way;
          decision.t_next.sectors  = RVM_SECTORS'(1) << sector;
          decision.t_next.job      = 1'b1;
          decision.t_next.job_kind = RVM_RSP_ACK;
        end else if (!allocating) begin
          // uncached miss to the buffer
          if ((wb_match && !wb_match_open) || (!wb_match && !wb_free)) begin
            decision.do_replay = 1'b1;
          end else begin
            decision.wb_cmd          = 1'b1;
            decision.wb_cmd_alloc    = !wb_match;
            decision.wb_cmd_index    = wb_match ? wb_match_index : wb_free_index;
            decision.wb_cmd_write    = 1'b1;
            decision.t_next_valid    = 1'b1;
            decision.t_next.job      = 1'b1;
            decision.t_next.job_kind = RVM_RSP_ACK;
          end
        end else if (wb_match || (!hit && !evict_ok) || (!full && !mshr_free)
                     || (full && !hit && victim_has_dirty && !lock_free_valid)) begin
          decision.do_replay = 1'b1;
        end else begin
          // a partial write fetches its sector into the present line or a new way
          decision.allocate_victim = !hit;
          decision.fresh.sys       = 1'b0;
          decision.t_next_valid    = 1'b1;
          decision.t_next.job      = 1'b1;
          decision.t_next.job_kind = RVM_RSP_ACK;
          if (!full) begin
            decision.mshr_cmd         = 1'b1;
            decision.mshr_cmd_alloc   = 1'b1;
            decision.mshr_cmd_install = 1'b1;
            decision.mshr_cmd_write   = 1'b1;
            decision.mshr_cmd_need    = RVM_SECTORS'(1) << sector;
          end else if (victim_has_dirty) begin
            // the sector is written by a second pass after the victim has been read
            decision.lock_alloc          = 1'b1;
            decision.lock_alloc_way      = victim;
            decision.lock_alloc_allocate = 1'b1;
            decision.lock_alloc_dirty    = 1'b1;
            decision.lock_alloc_ready    = 1'b1;
          end else begin
            decision.fresh.valid[sector] = 1'b1;
            decision.fresh.dirty[sector] = 1'b1;
            decision.t_next.op           = DOP_WRITE;
            decision.t_next.access       = 1'b1;
            decision.t_next.write        = 1'b1;
            decision.t_next.way          = victim;
            decision.t_next.sectors      = RVM_SECTORS'(1) << sector;
          end
        end
      end

      RVM_REQ_ATOMIC: begin
        // performed on a valid sector, a missing one is fetched first and the atomic waits.
        // An atomic in flight on the line does not hold back another one on a present
        // sector, because the atomic unit forwards its result by set, way and sector.
        if (lock_line_hit || (amo_line_hit && !present) || (!t_replay && replay_hit)
            || (wb_match && !(present && t_flit.sys_shared && wb_match_open)) || mshr_match) begin
          decision.do_replay = 1'b1;
        end else if (present && t_flit.sys_shared && !wb_match && !wb_free) begin
          decision.do_replay = 1'b1;
        end else if (present) begin
          // a system-shared line stays clean, its result goes to memory through a buffer entry
          // that the atomic unit fills and frees once the response has been sent. An open
          // entry of a store to the line takes the result as a merge
          if (t_flit.sys_shared) begin
            decision.wb_cmd           = 1'b1;
            decision.wb_cmd_alloc     = !wb_match;
            decision.wb_cmd_index     = wb_match ? wb_match_index : wb_free_index;
            decision.wb_cmd_atomic    = 1'b1;
            decision.wb_cmd_line_mask = atomic_bytes;
            decision.t_next.through   = 1'b1;
            decision.t_next.wb_index  = wb_match ? wb_match_index : wb_free_index;
          end else begin
            for (int w = 0; w < CFG.l2_ways; w++) begin
              if (hit_ways[w]) decision.next_entry[w].dirty[sector] = 1'b1;
            end
          end
          // an atomic right behind another on its sector takes the sector from the unit
          decision.t_next_valid     = 1'b1;
          decision.t_next.op        = DOP_ATOMIC;
          decision.t_next.access    = (amo_follow_ways & hit_ways) == '0 || t_flit.sys_shared;
          decision.t_next.way       = hit_way;
          decision.t_next.sectors   = decision.t_next.access ? RVM_SECTORS'(1) << sector : '0;
          decision.t_next.poison    = hit_poison;
          decision.t_next.amo       = t_flit.amo;
          decision.t_next.amo_wide  = t_flit.amo_wide;
          decision.t_next.amo_valid = t_flit.amo_valid;
          decision.t_next.amo_word  = t_flit.amo_word;
          decision.lru_write        = t_flit.policy == RVM_POL_NORMAL;
        end else if (t_replay && t_fill_failed) begin
          // a fill of its sector failed while it waited in the replay queue, so it is answered
          // with an error, without being performed or opening another miss
          decision.t_next_valid    = 1'b1;
          decision.t_next.job      = 1'b1;
          decision.t_next.job_kind = RVM_RSP_ATOMIC;
          for (int s = 0; s < RVM_SECTORS; s++) decision.t_next.job_status[s] = RVM_ERR_DATA;
        end else if (!mshr_free || (!hit && !evict_ok)) begin
          decision.do_replay = 1'b1;
        end else begin
          decision.do_park          = 1'b1;
          decision.mshr_cmd         = 1'b1;
          decision.mshr_cmd_alloc   = 1'b1;
          decision.mshr_cmd_install = 1'b1;
          decision.mshr_cmd_need    = RVM_SECTORS'(1) << sector;
          decision.allocate_victim  = !hit;
        end
      end

      default: begin
        // system invalidation
        if (!sweep_active && !sys_present && !mshr_sys_pending) begin
          decision.sysinv_now = 1'b1;
        end else if (!sweep_active) begin
          decision.sysinv_start = 1'b1;
        end else begin
          decision.sysinv_queue = 1'b1;
        end
      end
    endcase
  end

endmodule
