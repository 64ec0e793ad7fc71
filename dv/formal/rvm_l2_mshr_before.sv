// reference copy of rtl/rvm_l2_mshr.sv at commit 9b2afd97bfa9ee6acb402560bab9fc993e6dfa83,
// the unit before its split into table, written-byte and fill units, renamed to sit beside it.
// The round-robin read issue of the table, the OR of the indices that hit in its lookup and the
// stager's request hold are applied here as well.
module rvm_l2_mshr_before
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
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
    input logic                                       cmd_valid,
    input logic                                       cmd_alloc,
    input logic             [      RVM_L2_MSHR_W-1:0] cmd_index,
    input rvm_line_t                                  cmd_line,
    input logic             [$clog2(CFG.l2_sets)-1:0] cmd_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] cmd_way,
    input logic                                       cmd_install,
    input logic                                       cmd_sys,
    input rvm_sector_mask_t                           cmd_need,
    input logic                                       cmd_waiter_valid,
    input logic             [           RVM_SM_W-1:0] cmd_waiter_src,
    input logic             [      RVM_FLIT_ID_W-1:0] cmd_waiter_id,
    input rvm_sector_mask_t                           cmd_waiter_sectors,
    input logic                                       cmd_write_valid,
    input logic             [                    1:0] cmd_write_sector,
    input rvm_sector_be_t                             cmd_write_mask,
    input rvm_sector_data_t                           cmd_write_data,
    input logic                                       cmd_forward,
    input logic             [     RVM_LINE_BYTES-1:0] cmd_forward_mask,
    input rvm_sector_mask_t                           cmd_forward_poison,
    input logic                                       forward_valid,
    input logic             [      RVM_L2_MSHR_W-1:0] forward_index,
    input rvm_sector_data_t [        RVM_SECTORS-1:0] forward_data,
    input logic                                       close_sys,
    input logic                                       issue_hold,

    // the stager's read has waited long for the line buffer, and requests are held
    output logic stage_urgent,

    // memory port
    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output rvm_mem_rd_req_t rd_req,
    input  logic            rd_rsp_valid,
    input  rvm_mem_rd_rsp_t rd_rsp,

    // install pass, one line at a time
    output logic                                       install_valid,
    input  logic                                       install_issue,
    input  logic                                       install_done,
    input  logic                                       install_retry,
    output rvm_line_t                                  install_line,
    output logic             [$clog2(CFG.l2_sets)-1:0] install_set,
    output logic             [$clog2(CFG.l2_ways)-1:0] install_way,
    output logic                                       install_enable,
    output logic                                       install_sys,
    output rvm_sector_mask_t                           install_sectors,
    output rvm_sector_mask_t                           install_dirty,
    output rvm_sector_mask_t                           install_poison,
    output logic             [     RVM_LINE_BYTES-1:0] install_failed_bytes,
    output rvm_sector_data_t [        RVM_SECTORS-1:0] install_data,

    // fill responses to the waiters
    output logic                                 fill_valid,
    input  logic                                 fill_ready,
    output logic             [     RVM_SM_W-1:0] fill_dst,
    output logic             [RVM_FLIT_ID_W-1:0] fill_id,
    output logic             [              1:0] fill_sector,
    output rvm_err_e                             fill_status,
    output rvm_sector_data_t                     fill_data,

    // read error records and freed entries
    output logic         err_valid,
    output rvm_err_rec_t err,
    output logic         released
);

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned Waiters = CFG.l2_waiters;
  localparam int unsigned IndexW = RVM_L2_MSHR_W;
  localparam int unsigned WaiterW = $clog2(Waiters);
  localparam int unsigned CountW = $clog2(Waiters + 1);
  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
  localparam int unsigned WaiterRecW = RVM_SM_W + RVM_FLIT_ID_W + RVM_SECTORS;
  localparam int unsigned DrainCycles = 2;
  localparam int unsigned StageWait = 16;
  localparam int unsigned StageWaitW = $clog2(StageWait + 1);
  localparam int unsigned Records = 4;
  localparam int unsigned RecordCountW = $clog2(Records + 1);

  typedef enum logic [2:0] {
    STAGE_IDLE,
    STAGE_READ,
    STAGE_LOAD,
    STAGE_INSTALL,
    STAGE_HOLD
  } stage_state_e;

  typedef struct packed {
    logic [RVM_SM_W-1:0]      src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_sector_mask_t         sectors;
  } waiter_rec_t;

  // entry state
  logic             [         Mshrs-1:0]                     valid;
  logic             [         Mshrs-1:0]                     installed;
  logic             [         Mshrs-1:0]                     closed;
  logic             [         Mshrs-1:0]                     owned;
  logic             [         Mshrs-1:0]                     install;
  logic             [         Mshrs-1:0]                     sys;
  rvm_line_t        [         Mshrs-1:0]                     line;
  logic             [         Mshrs-1:0][          SetW-1:0] set;
  logic             [         Mshrs-1:0][          WayW-1:0] way;
  rvm_sector_mask_t [         Mshrs-1:0]                     need;
  rvm_sector_mask_t [         Mshrs-1:0]                     requested;
  rvm_sector_mask_t [         Mshrs-1:0]                     arrived;
  rvm_sector_mask_t [         Mshrs-1:0]                     failed;
  rvm_sector_mask_t [         Mshrs-1:0]                     poison;
  logic             [         Mshrs-1:0][RVM_LINE_BYTES-1:0] written;
  logic             [         Mshrs-1:0][        CountW-1:0] waiters;
  rvm_sector_mask_t [         Mshrs-1:0]                     readers;

  // written bytes of the last command
  logic                                                      written_valid;
  logic                                                      written_alloc;
  logic             [        IndexW-1:0]                     written_index;
  logic                                                      written_forward;
  logic             [RVM_LINE_BYTES-1:0]                     written_forward_mask;
  logic                                                      written_write;
  logic             [               1:0]                     written_sector;
  rvm_sector_be_t                                            written_mask;

  // The count and masks of a command are applied one cycle late, because the command is decided
  // late in the update stage. A free entry holds them at zero, so an allocation need not clear
  // them, and the lookups add the late command to the entry it names.
  logic                                                      late_valid;
  logic             [        IndexW-1:0]                     late_index;
  rvm_sector_mask_t                                          late_need;
  logic                                                      late_waiter;
  rvm_sector_mask_t                                          late_sectors;
  logic                                                      late_match;
  logic             [        CountW-1:0]                     match_waiters;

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

  // responder. the picker owns a finished entry and waits out the merges already accepted, the
  // stager reads its line and installs it, and the walker answers its waiters, so three entries
  // are worked on at once. the stager and the walker each hold their line in one of two slots
  logic             [                Mshrs-1:0]                  finished;
  logic                                                          pick_found;
  logic             [               IndexW-1:0]                  pick_next;
  logic             [               IndexW-1:0]                  pick_rotate;
  logic                                                          pick_valid;
  logic             [               IndexW-1:0]                  pick_index;
  logic             [$clog2(DrainCycles+1)-1:0]                  pick_age;
  logic                                                          pick_drained;
  logic                                                          pick_missing;
  logic                                                          pick_missing_now;
  logic                                                          pick_drop;
  logic                                                          pick_new;
  logic                                                          take;
  logic                                                          merge_reading;
  logic                                                          install_pass_done;
  logic                                                          install_pass_retry;

  stage_state_e                                                  stage_state;
  logic             [               IndexW-1:0]                  stage_index;
  logic                                                          stage_slot;
  logic                                                          stage_reading;
  logic             [           StageWaitW-1:0]                  stage_waited;
  rvm_line_t                                                     stage_line;
  logic             [                 SetW-1:0]                  stage_set;
  logic             [                 WayW-1:0]                  stage_way;
  logic                                                          stage_sys;
  logic                                                          stage_install;
  logic                                                          stage_read;
  logic                                                          stage_enable;
  logic                                                          stage_finish;
  logic                                                          stage_free;
  logic                                                          handoff;
  logic                                                          install_issued;
  logic                                                          install_slot;
  rvm_sector_mask_t                                              staged_sectors;
  rvm_sector_mask_t                                              staged_dirty;
  logic             [       RVM_LINE_BYTES-1:0]                  staged_failed_bytes;
  rvm_sector_data_t [                      1:0][RVM_SECTORS-1:0] line_data;
  rvm_sector_mask_t [                      1:0]                  bad_sectors;

  logic                                                          walk_valid;
  logic             [               IndexW-1:0]                  walk_index;
  logic                                                          walk_slot;
  logic             [               CountW-1:0]                  walk_fetched;
  logic                                                          walk_all_fetched;
  logic                                                          walk_finish;
  logic                                                          fetch_first;
  logic                                                          fetch_next;
  logic                                                          fetch_pending;
  logic             [         RecordCountW-1:0]                  record_count;
  logic                                                          record_pop;
  waiter_rec_t                                                   record_head;
  rvm_sector_mask_t                                              head_sent;
  rvm_sector_mask_t                                              emit_left;
  logic             [                      1:0]                  emit_sector;
  logic                                                          emit_last;

  // entries kept from the picker by merges, counted once for every entry
  localparam int unsigned KeptWait = 16;
  localparam int unsigned KeptWaitW = $clog2(KeptWait) + 1;

  logic [    Mshrs-1:0] complete;
  logic                 kept;
  logic [   IndexW-1:0] kept_index;
  logic [KeptWaitW-1:0] kept_count;
  logic                 finish_urgent;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      complete[m] = valid[m] && !installed[m] && !owned[m]
                  && ((need[m] | requested[m]) & ~arrived[m]) == '0;
    end
  end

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

  assign finish_urgent = kept_count[KeptWaitW-1];

  // finished entries, taken round robin so that no index waits behind busy lower ones
  always_comb begin
    logic [Mshrs-1:0] upper;
    upper      = {Mshrs{1'b1}} << pick_rotate;
    pick_found = 1'b0;
    pick_next  = '0;
    for (int m = 0; m < Mshrs; m++) begin
      finished[m] = complete[m] && !(late_valid && late_index == IndexW'(m));
    end
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (finished[m]) begin
        pick_found = 1'b1;
        pick_next  = IndexW'(m);
      end
    end
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (finished[m] && upper[m]) pick_next = IndexW'(m);
    end
  end

  // a merge accepted in the cycle of the pick writes the line buffer two cycles later, and the
  // buffer forwards a write to a read in the same cycle, so the line is taken from the third cycle on
  assign pick_drained = pick_valid && pick_age == ($clog2(DrainCycles + 1))'(DrainCycles);
  assign pick_missing_now = ((need[pick_index] | requested[pick_index]) & ~arrived[pick_index]) != '0;

  // The missing check of the picked entry is registered, because its index selects from every
  // entry and the take is late in the cycle. It is one cycle old when used.
  // An owned entry takes no merge after the cycle of its pick and arrivals only clear it, so the
  // old value is never too low, and an arrival in that cycle only gives the entry back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_missing <= 1'b0;
    else pick_missing <= pick_missing_now;
  end

  assign pick_drop = pick_drained && pick_missing;
  assign take = pick_drained && !pick_missing && stage_free;
  assign pick_new = pick_found && (!pick_valid || pick_drop || take);

  // The line rams are read the cycle after the take, with an enable from registers only. A merge
  // read of the line buffer takes its banks first, so the stager waits in STAGE_READ until a
  // cycle without one.
  assign stage_read = stage_reading && !merge_reading;

  // Stores can merge into other entries in every cycle, so once the read has waited StageWait
  // cycles the issue stage holds requests until it is made, and so does a kept entry.
  assign stage_urgent = stage_waited == StageWaitW'(StageWait) || finish_urgent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_waited <= '0;
    else if (!stage_reading || !merge_reading) stage_waited <= '0;
    else if (!stage_urgent) stage_waited <= stage_waited + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid  <= 1'b0;
      pick_index  <= '0;
      pick_age    <= '0;
      pick_rotate <= '0;
    end else begin
      if (pick_valid && !pick_drained) pick_age <= pick_age + 1'b1;
      if (pick_drop || take) pick_valid <= 1'b0;
      if (pick_new) begin
        pick_valid  <= 1'b1;
        pick_index  <= pick_next;
        pick_age    <= '0;
        pick_rotate <= pick_next + 1'b1;
      end
    end
  end

  // merge buffer, read-modify-write of one sector, and the fill buffer
  rvm_sector_data_t [RVM_SECTORS-1:0] merge_ram_read;
  rvm_sector_data_t [RVM_SECTORS-1:0] fill_ram_read;

  // bytes forwarded from the write-back buffer fill every sector of a new entry
  rvm_l2_line_buffer #(
      .ENTRIES(Mshrs)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (cmd_valid && cmd_write_valid),
      .merge_index  (cmd_index),
      .merge_sector (cmd_write_sector),
      .merge_mask   (cmd_write_mask),
      .merge_data   (cmd_write_data),
      .merge_reading(merge_reading),
      .line_valid   (forward_valid),
      .line_index   (forward_index),
      .line_sectors ('1),
      .line_data    (forward_data),
      .read_valid   (stage_read),
      .read_index   (stage_index),
      .read_data    (merge_ram_read)
  );

  for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_fill
    rvm_sram_1r1w #(
        .DEPTH(Mshrs),
        .WIDTH(RVM_SECTOR_BITS)
    ) u_fill (
        .clk         (clk),
        .read_enable (stage_read),
        .read_addr   (stage_index),
        .read_data   (fill_ram_read[s]),
        .write_enable(rd_rsp_valid && rd_rsp.sector == 2'(s)),
        .write_addr  (rd_rsp.mshr),
        .write_data  (rd_rsp.data)
    );
  end

  // waiter lists
  logic                      waiter_write;
  logic [IndexW+WaiterW-1:0] waiter_write_addr;
  logic [    WaiterRecW-1:0] waiter_write_data;
  logic [    WaiterRecW-1:0] waiter_read_data;
  logic                      waiter_read;
  logic [IndexW+WaiterW-1:0] waiter_read_addr;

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

  // the first waiter of an entry is read in the cycle the walker takes it
  assign waiter_read = fetch_first || fetch_next;
  assign waiter_read_addr = fetch_first ? {stage_index, WaiterW'(0)}
                                        : {walk_index, walk_fetched[WaiterW-1:0]};

  rvm_sram_1r1w #(
      .DEPTH(Mshrs * Waiters),
      .WIDTH(WaiterRecW)
  ) u_waiters (
      .clk         (clk),
      .read_enable (waiter_read),
      .read_addr   (waiter_read_addr),
      .read_data   (waiter_read_data),
      .write_enable(waiter_write),
      .write_addr  (waiter_write_addr),
      .write_data  (waiter_write_data)
  );

  // read requests, one run of contiguous missing sectors at a time
  logic                          issue_found;
  logic             [IndexW-1:0] issue_index;
  logic             [ Mshrs-1:0] issue_waiting;
  logic             [ Mshrs-1:0] issue_after;
  rvm_sector_mask_t              issue_run;
  logic             [       1:0] issue_first;
  logic             [       1:0] issue_beats;
  logic                          issue_take;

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
      written   <= '0;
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
      if (written_valid && written_alloc) begin
        written[written_index] <= written_forward ? written_forward_mask : '0;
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
      if (written_valid && written_write) begin
        written[written_index][RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES] <=
            (written_alloc && !written_forward ? '0
              : (written_alloc
                 ? written_forward_mask[RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES]
                 : written[written_index][RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES]))
            | written_mask;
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
      if ((stage_state == STAGE_INSTALL && (install_pass_done || !stage_enable))
          || (stage_state == STAGE_LOAD && !stage_install)) begin
        installed[stage_index] <= 1'b1;
      end
      if (walk_finish) begin
        valid[walk_index]   <= 1'b0;
        need[walk_index]    <= '0;
        waiters[walk_index] <= '0;
        readers[walk_index] <= '0;
      end
    end
  end

  // The written bytes of a command are applied one cycle late, because the command is decided
  // late in the update stage and the byte masks of every entry are wide. The stager reads them
  // no earlier than the fourth cycle after the last command to its entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_valid <= 1'b0;
    else written_valid <= cmd_valid && (cmd_alloc || cmd_write_valid);
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      written_alloc        <= cmd_alloc;
      written_index        <= cmd_index;
      written_forward      <= cmd_forward;
      written_forward_mask <= cmd_forward_mask;
      written_write        <= cmd_write_valid;
      written_sector       <= cmd_write_sector;
      written_mask         <= cmd_write_mask;
    end
  end

  // staged line, merged writes over the fill
  always_ff @(posedge clk) begin
    if (stage_state == STAGE_LOAD) begin
      for (int s = 0; s < RVM_SECTORS; s++) begin
        logic full;
        logic any;
        full = &written[stage_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        any  = |written[stage_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
          line_data[stage_slot][s][8*b+:8] <= written[stage_index][RVM_SECTOR_BYTES*s+b]
              ? merge_ram_read[s][8*b+:8] : fill_ram_read[s][8*b+:8];
        end
        bad_sectors[stage_slot][s] <= (failed[stage_index][s] && !full) || poison[stage_index][s];
        staged_sectors[s] <= (arrived[stage_index][s] && !failed[stage_index][s]) || full;
        staged_dirty[s] <= any && !stage_sys
            && ((arrived[stage_index][s] && !failed[stage_index][s]) || full);
        staged_failed_bytes[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] <=
            (failed[stage_index][s] && !full)
            ? written[stage_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] : '0;
      end
    end
  end

  // The outcome of the install pass is registered before the stager acts on it, so nothing in the
  // miss handler waits for the update decision. The entry is marked installed a cycle later, and
  // a pass to its line in that cycle still matches it, but the entry is owned and takes no merge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_pass_done  <= 1'b0;
      install_pass_retry <= 1'b0;
    end else begin
      install_pass_done  <= install_done;
      install_pass_retry <= install_retry;
    end
  end

  // stager
  assign stage_enable = stage_install && (staged_sectors != '0 || staged_failed_bytes != '0);
  assign stage_finish = (stage_state == STAGE_LOAD && !stage_install)
                      || (stage_state == STAGE_INSTALL && (install_pass_done || !stage_enable))
                      || stage_state == STAGE_HOLD;
  assign handoff = stage_finish && (!walk_valid || walk_finish);
  assign stage_free = stage_state == STAGE_IDLE || handoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_state    <= STAGE_IDLE;
      stage_index    <= '0;
      stage_slot     <= 1'b0;
      stage_reading  <= 1'b0;
      install_issued <= 1'b0;
      install_slot   <= 1'b0;
    end else begin
      if (stage_state == STAGE_LOAD) install_issued <= 1'b0;
      if (install_pass_retry) install_issued <= 1'b0;
      if (install_issue) begin
        install_issued <= 1'b1;
        install_slot   <= stage_slot;
      end

      if (handoff) begin
        stage_state <= STAGE_IDLE;
        stage_slot  <= !stage_slot;
      end else if (stage_finish) begin
        stage_state <= STAGE_HOLD;
      end else if (stage_state == STAGE_LOAD) begin
        stage_state <= STAGE_INSTALL;
      end else if (stage_read) begin
        stage_state   <= STAGE_LOAD;
        stage_reading <= 1'b0;
      end
      if (take) begin
        stage_state   <= STAGE_READ;
        stage_index   <= pick_index;
        stage_reading <= 1'b1;
      end
    end
  end

  // The fields of the staged entry are copied at the take, so that the install request and the
  // arbiter's set select start at registers. An owned entry keeps its line, set, way and system
  // flag, and only a system invalidation can close it to installing meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_line    <= '0;
      stage_set     <= '0;
      stage_way     <= '0;
      stage_sys     <= 1'b0;
      stage_install <= 1'b0;
    end else begin
      if (close_sys && stage_sys) stage_install <= 1'b0;
      if (take) begin
        stage_line    <= line[pick_index];
        stage_set     <= set[pick_index];
        stage_way     <= way[pick_index];
        stage_sys     <= sys[pick_index];
        stage_install <= install[pick_index] && !(close_sys && sys[pick_index]);
      end
    end
  end

  // walker, waiter records read up to Records ahead of the fill flits
  assign walk_all_fetched = walk_fetched == waiters[walk_index];
  assign fetch_first = handoff && waiters[stage_index] != '0;
  assign fetch_next = walk_valid && !walk_all_fetched
                    && 32'(record_count) + 32'(fetch_pending) < Records;
  assign walk_finish = walk_valid && walk_all_fetched && !fetch_pending
                     && (record_count == '0 || (record_count == RecordCountW'(1) && record_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid    <= 1'b0;
      walk_index    <= '0;
      walk_slot     <= 1'b0;
      walk_fetched  <= '0;
      fetch_pending <= 1'b0;
      head_sent     <= '0;
    end else begin
      fetch_pending <= waiter_read;
      if (walk_finish) walk_valid <= 1'b0;
      if (fetch_next) walk_fetched <= walk_fetched + 1'b1;
      if (handoff) begin
        walk_valid   <= 1'b1;
        walk_index   <= stage_index;
        walk_slot    <= stage_slot;
        walk_fetched <= CountW'(fetch_first);
      end
      if (record_pop) head_sent <= '0;
      else if (fill_valid && fill_ready) head_sent <= head_sent | (RVM_SECTORS'(1) << emit_sector);
    end
  end

  rvm_fifo #(
      .T    (waiter_rec_t),
      .DEPTH(Records)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_pending),
      /* verilator lint_off PINCONNECTEMPTY */  // a read is issued only with room for its record
      .push_ready(),
      .pop_valid (),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (waiter_rec_t'(waiter_read_data)),
      .pop_ready (record_pop),
      .pop_data  (record_head),
      .count     (record_count)
  );

  assign emit_left = record_head.sectors & ~head_sent;
  assign emit_last = (emit_left & ~(RVM_SECTORS'(1) << emit_sector)) == '0;
  assign record_pop = record_count != '0 && (emit_left == '0 || (fill_ready && emit_last));

  // install pass request. the result stage of the pass reads the line two cycles after the update
  // stage, so the slot of the last issued install stays selected until the next one is issued
  assign install_valid = stage_state == STAGE_INSTALL && !install_issued && stage_enable;
  assign install_line = stage_line;
  assign install_set = stage_set;
  assign install_way = stage_way;
  assign install_sys = stage_sys;
  assign install_enable = stage_enable;
  assign install_sectors = staged_sectors;
  assign install_dirty = staged_dirty;
  assign install_poison = poison[stage_index] & staged_sectors;
  assign install_failed_bytes = staged_failed_bytes;
  assign install_data = line_data[install_slot];

  // fill flits
  always_comb begin
    emit_sector = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (emit_left[s]) emit_sector = 2'(s);
    end
  end

  assign fill_valid  = record_count != '0 && emit_left != '0;
  assign fill_dst    = record_head.src;
  assign fill_id     = record_head.id;
  assign fill_sector = emit_sector;
  assign fill_status = bad_sectors[walk_slot][emit_sector] ? RVM_ERR_DATA : RVM_ERR_NONE;
  assign fill_data   = line_data[walk_slot][emit_sector];
  assign released    = walk_finish;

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
  else $error("rvm_l2_mshr_before: fill beat for a sector that was not requested");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_waiter_valid && !cmd_alloc |-> match && match_index == cmd_index)
  else $error("rvm_l2_mshr_before: waiter added to an entry other than the matched one");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_alloc |-> free_valid && cmd_index == free_index)
  else $error("rvm_l2_mshr_before: allocation of an entry other than the first free one");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> !valid[cmd_index])
  else $error("rvm_l2_mshr_before: entry allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> valid[cmd_index])
  else $error("rvm_l2_mshr_before: merge into a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_waiter_valid && !cmd_alloc
                   |-> match_waiters < CountW'(Waiters));

  // a late count or mask lands on the entry of its command, before the entry is staged or freed
  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> valid[late_index])
  else $error("rvm_l2_mshr_before: late command update for a free entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !(late_valid && late_index == pick_index))
  else $error("rvm_l2_mshr_before: entry staged with a command update still pending");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_finish |-> !(late_valid && late_index == walk_index))
  else $error("rvm_l2_mshr_before: entry freed with a command update still pending");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_alloc |-> need[cmd_index] == '0 && waiters[cmd_index] == '0
      && readers[cmd_index] == '0)
  else $error("rvm_l2_mshr_before: new entry holds counts or masks of an earlier one");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_sector
  ));

  // responder stages
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_state == STAGE_LOAD |-> !(written_valid && written_index == stage_index))
  else $error("rvm_l2_mshr_before: staged line read while a command to its written bytes is pending");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !pick_missing_now)
  else $error("rvm_l2_mshr_before: entry taken on a registered missing check while a sector is missing");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> valid[pick_index] && owned[pick_index])
  else $error("rvm_l2_mshr_before: picked entry not owned");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> !owned[cmd_index])
  else $error("rvm_l2_mshr_before: merge into an entry the responder owns");
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_state != STAGE_IDLE && walk_valid |-> stage_index != walk_index && stage_slot != walk_slot)
  else $error("rvm_l2_mshr_before: stager and walker share an entry or a slot");
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_first && fetch_next))
  else $error("rvm_l2_mshr_before: two waiter reads in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending |-> record_count < RecordCountW'(Records))
  else $error("rvm_l2_mshr_before: waiter record queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> valid[walk_index] && installed[walk_index])
  else $error("rvm_l2_mshr_before: walked entry not finished");
  assert property (@(posedge clk) disable iff (!rst_n) record_count != '0 |-> record_head.sectors != '0)
  else $error("rvm_l2_mshr_before: waiter without a sector");

  assert property (@(posedge clk) disable iff (!rst_n) reserved_set == lookup_set)
  else $error("rvm_l2_mshr_before: reservation set differs from the set of the update stage");

  // registered take and install outcome
  assert property (@(posedge clk) disable iff (!rst_n) stage_state != STAGE_IDLE |->
      stage_line == line[stage_index] && stage_set == set[stage_index]
      && stage_way == way[stage_index] && stage_sys == sys[stage_index])
  else $error("rvm_l2_mshr_before: staged fields differ from the staged entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_state != STAGE_IDLE && !installed[stage_index] |-> stage_install == install[stage_index])
  else $error("rvm_l2_mshr_before: staged install flag differs from the staged entry");
  assert property (@(posedge clk) disable iff (!rst_n) stage_state == STAGE_LOAD |-> $past(
      stage_read && !merge_reading
  ) && $past(
      stage_index
  ) == stage_index)
  else $error("rvm_l2_mshr_before: staged line loaded without a read that the line buffer served");
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> !$past(
      cmd_valid && cmd_write_valid && cmd_index == stage_index
  ))
  else $error("rvm_l2_mshr_before: staged line read before a merge to it reached the line buffer");
  assert property (@(posedge clk) disable iff (!rst_n) install_pass_done |-> install_issued)
  else $error("rvm_l2_mshr_before: install outcome without an issued install");
  assert property (@(posedge clk) disable iff (!rst_n)
      install_pass_retry |-> install_issued && stage_state == STAGE_INSTALL)
  else $error("rvm_l2_mshr_before: install retry reached a stager that has moved on");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> !match)
  else $error("rvm_l2_mshr_before: second entry for a line that is not installed");
`endif

endmodule
