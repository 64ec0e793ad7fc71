module rvm_l2_mshr_table
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    localparam int unsigned WaiterW    = $clog2(CFG.l2_waiters),
    localparam int unsigned CountW     = $clog2(CFG.l2_waiters + 1),
    localparam int unsigned WaiterRecW = RVM_SM_W + RVM_FLIT_ID_W + RVM_SECTORS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // set of the pass issued this cycle, and the lookup by the update stage
    input  logic             [$clog2(CFG.l2_sets)-1:0] next_set,
    input  rvm_line_t                                  lookup_line,
    input  logic             [$clog2(CFG.l2_sets)-1:0] lookup_set,
    output logic                                       match,
    output logic             [      RVM_L2_MSHR_W-1:0] match_index,
    output logic                                       match_open,
    output logic                                       match_install,
    output logic                                       match_sys,
    output logic                                       match_waiters_full,
    output rvm_sector_mask_t                           match_readers,
    output logic                                       free_valid,
    output logic             [      RVM_L2_MSHR_W-1:0] free_index,
    output logic             [        CFG.l2_ways-1:0] way_reserved,
    output logic                                       sys_pending,

    // command from the update stage
    input  logic                                       cmd_valid,
    input  logic                                       cmd_alloc,
    input  logic             [      RVM_L2_MSHR_W-1:0] cmd_index,
    input  rvm_line_t                                  cmd_line,
    input  logic             [$clog2(CFG.l2_sets)-1:0] cmd_set,
    input  logic             [$clog2(CFG.l2_ways)-1:0] cmd_way,
    input  logic                                       cmd_install,
    input  logic                                       cmd_sys,
    input  rvm_sector_mask_t                           cmd_need,
    input  logic                                       cmd_waiter_valid,
    input  logic             [           RVM_SM_W-1:0] cmd_waiter_src,
    input  logic             [      RVM_FLIT_ID_W-1:0] cmd_waiter_id,
    input  rvm_sector_mask_t                           cmd_waiter_sectors,
    input  logic                                       cmd_write_valid,
    input  logic                                       cmd_forward,
    input  rvm_sector_mask_t                           cmd_forward_poison,
    input  logic                                       close_sys,
    input  logic                                       issue_hold,
    output logic                                       merge_valid,

    // memory port
    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output rvm_mem_rd_req_t rd_req,
    input  logic            rd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the fill data goes to the fill unit's rams
    input  rvm_mem_rd_rsp_t rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // waiter list writes, one cycle after the command
    output logic                             waiter_write,
    output logic [RVM_L2_MSHR_W+WaiterW-1:0] waiter_write_addr,
    output logic [           WaiterRecW-1:0] waiter_write_data,

    // entries for the responder
    output logic             [       CFG.l2_mshrs-1:0] finished,
    output logic             [       CFG.l2_mshrs-1:0] missing,
    output logic                                       finish_urgent,
    input  logic                                       pick_new,
    input  logic             [      RVM_L2_MSHR_W-1:0] pick_next,
    input  logic                                       pick_drop,
    input  logic             [      RVM_L2_MSHR_W-1:0] pick_index,
    output rvm_line_t                                  pick_line,
    output logic             [$clog2(CFG.l2_sets)-1:0] pick_set,
    output logic             [$clog2(CFG.l2_ways)-1:0] pick_way,
    output logic                                       pick_sys,
    output logic                                       pick_install,
    input  logic                                       stage_installed,
    input  logic             [      RVM_L2_MSHR_W-1:0] stage_index,
    output rvm_sector_mask_t                           stage_arrived,
    output rvm_sector_mask_t                           stage_failed,
    output rvm_sector_mask_t                           stage_poison,
    output logic             [             CountW-1:0] stage_waiters,
    input  logic                                       walk_finish,
    input  logic             [      RVM_L2_MSHR_W-1:0] walk_index,
    output logic             [             CountW-1:0] walk_waiters,

    // responder state, read by the checks only
    input logic                                pick_valid,
    input logic                                take,
    input logic                                stage_busy,
    input logic                                stage_read,
    input logic                                stage_install,
    input logic                                walk_valid,
    input rvm_line_t                           install_line,
    input logic      [$clog2(CFG.l2_sets)-1:0] install_set,
    input logic      [$clog2(CFG.l2_ways)-1:0] install_way,
    input logic                                install_sys,

    // read error records
    output logic         err_valid,
    output rvm_err_rec_t err
);

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned Waiters = CFG.l2_waiters;
  localparam int unsigned IndexW = RVM_L2_MSHR_W;
  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);

  // entry state
  logic             [ Mshrs-1:0]             valid;
  logic             [ Mshrs-1:0]             installed;
  logic             [ Mshrs-1:0]             closed;
  logic             [ Mshrs-1:0]             owned;
  logic             [ Mshrs-1:0]             install;
  logic             [ Mshrs-1:0]             sys;
  rvm_line_t        [ Mshrs-1:0]             line;
  logic             [ Mshrs-1:0][  SetW-1:0] set;
  logic             [ Mshrs-1:0][  WayW-1:0] way;
  rvm_sector_mask_t [ Mshrs-1:0]             need;
  rvm_sector_mask_t [ Mshrs-1:0]             requested;
  rvm_sector_mask_t [ Mshrs-1:0]             arrived;
  rvm_sector_mask_t [ Mshrs-1:0]             failed;
  rvm_sector_mask_t [ Mshrs-1:0]             poison;
  logic             [ Mshrs-1:0][CountW-1:0] waiters;
  rvm_sector_mask_t [ Mshrs-1:0]             readers;

  // The count and masks of a command are applied one cycle late, because the command is decided
  // late in the update stage. A free entry holds them at zero, so an allocation need not clear
  // them, and the lookups add the late command to the entry it names.
  logic                                      late_valid;
  logic             [IndexW-1:0]             late_index;
  rvm_sector_mask_t                          late_need;
  logic                                      late_waiter;
  rvm_sector_mask_t                          late_sectors;
  logic                                      late_match;
  logic             [CountW-1:0]             match_waiters;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_valid <= 1'b0;
    else late_valid <= cmd_valid;
  end

  always_ff @(posedge clk) begin
    late_index   <= cmd_index;
    late_need    <= cmd_need;
    late_waiter  <= cmd_waiter_valid;
    late_sectors <= cmd_waiter_sectors;
  end

  // lookup
  // At most one entry that is not installed holds a line, so the matched index is the OR of the
  // indices that hit, which is shallower than a priority search.
  logic [Mshrs-1:0] lookup_hits;

  always_comb begin
    match       = 1'b0;
    match_index = '0;
    free_valid  = 1'b0;
    free_index  = '0;
    sys_pending = 1'b0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      lookup_hits[m] = valid[m] && !installed[m] && line[m] == lookup_line;
      if (lookup_hits[m]) begin
        match       = 1'b1;
        match_index = match_index | IndexW'(m);
      end
      if (!valid[m]) begin
        free_valid = 1'b1;
        free_index = IndexW'(m);
      end
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (valid[m] && !installed[m] && install[m] && sys[m]) sys_pending = 1'b1;
    end
    match_open         = !closed[match_index] && !owned[match_index];
    match_install      = install[match_index];
    match_sys          = sys[match_index];
    late_match         = late_valid && late_index == match_index;
    match_waiters      = waiters[match_index] + CountW'(late_match && late_waiter);
    match_waiters_full = match_waiters == CountW'(Waiters);
    match_readers      = readers[match_index] | (late_match && late_waiter ? late_sectors : '0);
  end

  // The set of the update stage is held in a register of its own here, because t_set drives many
  // units and reaches the reservation compare late.
  logic [SetW-1:0] reserved_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reserved_set <= '0;
    else reserved_set <= next_set;
  end

  always_comb begin
    way_reserved = '0;
    for (int m = 0; m < Mshrs; m++) begin
      if (valid[m] && !installed[m] && install[m] && set[m] == reserved_set) begin
        way_reserved[way[m]] = 1'b1;
      end
    end
  end

  // entries for the responder
  logic [Mshrs-1:0] complete;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      missing[m]  = ((need[m] | requested[m]) & ~arrived[m]) != '0;
      complete[m] = valid[m] && !installed[m] && !owned[m] && !missing[m];
      finished[m] = complete[m] && !(late_valid && late_index == IndexW'(m));
    end
  end

  // entries kept from the picker by merges
  // A complete entry is not finished in the cycle after a command to it, so stores that merge in
  // every cycle would keep it from the picker for as long as they come. One count serves every
  // entry. It follows the first kept entry until that entry is picked or is no longer complete,
  // and counts every cycle in which any entry is kept, because only one entry can be kept per
  // cycle. At KeptWait the issue stage holds requests, the merges already issued end within three
  // cycles, and the followed entry is then finished in every cycle until the picker takes it.
  localparam int unsigned KeptWait = 16;
  localparam int unsigned KeptWaitW = $clog2(KeptWait) + 1;

  logic                 kept;
  logic [   IndexW-1:0] kept_index;
  logic [KeptWaitW-1:0] kept_count;

  assign kept = late_valid && complete[late_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      kept_index <= '0;
    end else if (kept_count != '0 && !complete[kept_index]) begin
      kept_count <= '0;
    end else if (kept_count == '0) begin
      if (kept) begin
        kept_count <= KeptWaitW'(1);
        kept_index <= late_index;
      end
    end else if (kept && !finish_urgent) begin
      kept_count <= kept_count + 1'b1;
    end
  end

  // the count stops at KeptWait, a power of two, so its top bit is the flag itself
  assign finish_urgent = kept_count[KeptWaitW-1];

  assign pick_line     = line[pick_index];
  assign pick_set      = set[pick_index];
  assign pick_way      = way[pick_index];
  assign pick_sys      = sys[pick_index];
  assign pick_install  = install[pick_index];
  assign stage_arrived = arrived[stage_index];
  assign stage_failed  = failed[stage_index];
  assign stage_poison  = poison[stage_index];
  assign stage_waiters = waiters[stage_index];
  assign walk_waiters  = waiters[walk_index];

  // merges go to the line buffer as they come
  assign merge_valid   = cmd_valid && cmd_write_valid;

  // waiter lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiter_write <= 1'b0;
    end else begin
      waiter_write <= cmd_valid && cmd_waiter_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_waiter_valid) begin
      waiter_write_addr <= {cmd_index, WaiterW'(cmd_alloc ? '0 : match_waiters)};
      waiter_write_data <= {cmd_waiter_src, cmd_waiter_id, cmd_waiter_sectors};
    end
  end

  // read requests, one run of contiguous missing sectors at a time
  logic                          issue_found;
  logic             [IndexW-1:0] issue_index;
  logic             [ Mshrs-1:0] issue_waiting;
  logic             [ Mshrs-1:0] issue_after;
  rvm_sector_mask_t              issue_run;
  logic             [       1:0] issue_first;
  logic             [       1:0] issue_beats;
  logic                          issue_take;

  // Entries are searched round robin from the one after the last read issued. A miss takes the
  // lowest free entry, so under a stream of misses a fixed order would always find a low entry
  // waiting and never reach the highest. The mask of the entries after the last one is kept in
  // flops to keep the search shallow.
  always_comb begin
    rvm_sector_mask_t pending;
    logic             running;
    for (int m = 0; m < Mshrs; m++) begin
      issue_waiting[m] = valid[m] && (need[m] & ~requested[m]) != '0;
    end
    issue_found = 1'b0;
    issue_index = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (issue_waiting[m]) begin
        issue_found = 1'b1;
        issue_index = IndexW'(m);
      end
    end
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (issue_waiting[m] && issue_after[m]) issue_index = IndexW'(m);
    end
    pending     = need[issue_index] & ~requested[issue_index];
    issue_run   = '0;
    issue_first = '0;
    issue_beats = '0;
    running     = 1'b0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (pending[s]) issue_first = 2'(s);
    end
    for (int s = 0; s < RVM_SECTORS; s++) begin
      if (2'(s) == issue_first) running = 1'b1;
      if (running && !pending[s]) running = 1'b0;
      if (running) issue_run[s] = 1'b1;
    end
    for (int s = 0; s < RVM_SECTORS; s++) begin
      if (issue_run[s] && 2'(s) != issue_first) issue_beats = issue_beats + 1'b1;
    end
  end

  assign issue_take = issue_found && !issue_hold && (!rd_req_valid || rd_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_after <= '1;
    else if (issue_take) issue_after <= {Mshrs{1'b1}} << issue_index << 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req       <= '0;
    end else if (!rd_req_valid || rd_req_ready) begin
      rd_req_valid <= issue_found && !issue_hold;
      rd_req.mshr  <= issue_index;
      rd_req.line  <= line[issue_index];
      rd_req.first <= issue_first;
      rd_req.beats <= issue_beats;
    end
  end

  // entry updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid     <= '0;
      installed <= '0;
      closed    <= '0;
      owned     <= '0;
      install   <= '0;
      sys       <= '0;
      line      <= '0;
      set       <= '0;
      way       <= '0;
      need      <= '0;
      requested <= '0;
      arrived   <= '0;
      failed    <= '0;
      poison    <= '0;
      waiters   <= '0;
      readers   <= '0;
    end else begin
      // an allocation always takes the first free entry, so its fields are enabled by the early
      // free index and only the late command valid
      if (cmd_valid && cmd_alloc) begin
        valid[free_index]     <= 1'b1;
        installed[free_index] <= 1'b0;
        closed[free_index]    <= 1'b0;
        owned[free_index]     <= 1'b0;
        install[free_index]   <= cmd_install;
        way[free_index]       <= cmd_way;
        requested[free_index] <= '0;
        arrived[free_index]   <= '0;
        failed[free_index]    <= '0;
        poison[free_index]    <= cmd_forward ? cmd_forward_poison : '0;
      end
      // The first free entry takes the line, set and system flag of every pass, so that an
      // allocation, which always takes that entry, needs no late enable on them. A free entry's
      // fields are read by nothing.
      if (free_valid) begin
        sys[free_index]  <= cmd_sys;
        line[free_index] <= cmd_line;
        set[free_index]  <= cmd_set;
      end
      for (int m = 0; m < Mshrs; m++) begin
        if (late_valid && late_index == IndexW'(m)) begin
          need[m]    <= need[m] | late_need;
          waiters[m] <= waiters[m] + CountW'(late_waiter);
          readers[m] <= readers[m] | (late_waiter ? late_sectors : '0);
        end
      end
      if (issue_take && issue_found) begin
        requested[issue_index] <= requested[issue_index] | issue_run;
      end
      if (rd_rsp_valid) begin
        arrived[rd_rsp.mshr][rd_rsp.sector] <= 1'b1;
        failed[rd_rsp.mshr][rd_rsp.sector]  <= rd_rsp.error || rd_rsp.poison;
      end
      if (close_sys) begin
        for (int m = 0; m < Mshrs; m++) begin
          if (valid[m] && !installed[m] && sys[m]) begin
            closed[m]  <= 1'b1;
            install[m] <= 1'b0;
          end
        end
      end
      // the picker owns an entry from its pick, which closes it to merging
      if (pick_new) owned[pick_next] <= 1'b1;
      if (pick_drop) owned[pick_index] <= 1'b0;
      if (stage_installed) installed[stage_index] <= 1'b1;
      if (walk_finish) begin
        valid[walk_index]   <= 1'b0;
        need[walk_index]    <= '0;
        waiters[walk_index] <= '0;
        readers[walk_index] <= '0;
      end
    end
  end

  // read error records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= rd_rsp_valid && (rd_rsp.error || rd_rsp.poison);
      err       <= '0;
      if (rd_rsp_valid) begin
        err.event_type <= rd_rsp.error ? RVM_EV_AXI_READ : RVM_EV_POISON_READ;
        err.unit       <= RVM_UNIT_SLICE;
        err.index      <= slice_id;
        err.addr       <= {line[rd_rsp.mshr], rd_rsp.sector, 5'b0};
        err.syndrome   <= rd_rsp.error ? 8'(rd_rsp.resp) : 8'd0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> valid[rd_rsp.mshr] && requested[rd_rsp.mshr][rd_rsp.sector]
                       && !arrived[rd_rsp.mshr][rd_rsp.sector])
  else $error("rvm_l2_mshr_table: fill beat for a sector that was not requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_waiter_valid && !cmd_alloc |-> match && match_index == cmd_index)
  else $error("rvm_l2_mshr_table: waiter added to an entry other than the matched one");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_alloc |-> free_valid && cmd_index == free_index)
  else $error("rvm_l2_mshr_table: allocation of an entry other than the first free one");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> !valid[cmd_index])
  else $error("rvm_l2_mshr_table: entry allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> valid[cmd_index])
  else $error("rvm_l2_mshr_table: merge into a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_waiter_valid && !cmd_alloc
                   |-> match_waiters < CountW'(Waiters));
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> !match)
  else $error("rvm_l2_mshr_table: second entry for a line that is not installed");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_hits))
  else $error("rvm_l2_mshr_table: two entries that are not installed hold the looked-up line");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) reserved_set == lookup_set)
  else $error("rvm_l2_mshr_table: reservation set differs from the set of the update stage");

  // an entry with a read to issue is passed over at most once by every other entry
  logic [Mshrs-1:0][IndexW:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        if (!issue_waiting[m] || (issue_take && issue_index == IndexW'(m))) passed_over[m] <= '0;
        else if (issue_take) passed_over[m] <= passed_over[m] + 1'b1;
      end
    end
  end

  for (genvar m = 0; m < Mshrs; m++) begin : gen_issue_bound
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[m] < (IndexW + 1)'(Mshrs))
    else $error("rvm_l2_mshr_table: entry %0d passed over by more reads than there are entries", m);
  end

  // a late count or mask lands on the entry of its command, before the entry is staged or freed
  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> valid[late_index])
  else $error("rvm_l2_mshr_table: late command update for a free entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !(late_valid && late_index == pick_index))
  else $error("rvm_l2_mshr_table: entry staged with a command update still pending");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_finish |-> !(late_valid && late_index == walk_index))
  else $error("rvm_l2_mshr_table: entry freed with a command update still pending");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_alloc |-> need[cmd_index] == '0 && waiters[cmd_index] == '0
      && readers[cmd_index] == '0)
  else $error("rvm_l2_mshr_table: new entry holds counts or masks of an earlier one");

  // entries of the responder
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> valid[pick_index] && owned[pick_index])
  else $error("rvm_l2_mshr_table: picked entry not owned");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> !owned[cmd_index])
  else $error("rvm_l2_mshr_table: merge into an entry the responder owns");
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> valid[walk_index] && installed[walk_index])
  else $error("rvm_l2_mshr_table: walked entry not finished");
  assert property (@(posedge clk) disable iff (!rst_n) stage_busy |->
      install_line == line[stage_index] && install_set == set[stage_index]
      && install_way == way[stage_index] && install_sys == sys[stage_index])
  else $error("rvm_l2_mshr_table: staged fields differ from the staged entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_busy && !installed[stage_index] |-> stage_install == install[stage_index])
  else $error("rvm_l2_mshr_table: staged install flag differs from the staged entry");
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> !$past(
      cmd_valid && cmd_write_valid && cmd_index == stage_index
  ))
  else $error("rvm_l2_mshr_table: staged line read before a merge to it reached the line buffer");

  // entries kept from the picker
  assert property (@(posedge clk) disable iff (!rst_n) kept_count <= KeptWaitW'(KeptWait))
  else $error("rvm_l2_mshr_table: kept count beyond its limit");
  assert property (@(posedge clk) disable iff (!rst_n) finish_urgent [* 4] |-> !kept)
  else $error("rvm_l2_mshr_table: entry still kept by merges while requests are held");
`endif

endmodule
