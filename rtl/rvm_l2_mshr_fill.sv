module rvm_l2_mshr_fill
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    localparam int unsigned WaiterW    = $clog2(CFG.l2_waiters),
    localparam int unsigned CountW     = $clog2(CFG.l2_waiters + 1),
    localparam int unsigned WaiterRecW = RVM_SM_W + RVM_FLIT_ID_W + RVM_SECTORS
) (
    input logic clk,
    input logic rst_n,

    // entries of the table
    input  logic             [       CFG.l2_mshrs-1:0] finished,
    input  logic             [       CFG.l2_mshrs-1:0] missing,
    output logic                                       pick_new,
    output logic             [      RVM_L2_MSHR_W-1:0] pick_next,
    output logic                                       pick_drop,
    output logic             [      RVM_L2_MSHR_W-1:0] pick_index,
    input  rvm_line_t                                  pick_line,
    input  logic             [$clog2(CFG.l2_sets)-1:0] pick_set,
    input  logic             [$clog2(CFG.l2_ways)-1:0] pick_way,
    input  logic                                       pick_sys,
    input  logic                                       pick_install,
    output logic                                       stage_installed,
    output logic             [      RVM_L2_MSHR_W-1:0] stage_index,
    input  logic             [     RVM_LINE_BYTES-1:0] stage_written,
    input  rvm_sector_mask_t                           stage_arrived,
    input  rvm_sector_mask_t                           stage_failed,
    input  rvm_sector_mask_t                           stage_poison,
    input  logic             [             CountW-1:0] stage_waiters,
    output logic                                       walk_finish,
    output logic             [      RVM_L2_MSHR_W-1:0] walk_index,
    input  logic             [             CountW-1:0] walk_waiters,
    input  logic                                       close_sys,

    // responder state for the table's checks
    output logic pick_valid,
    output logic take,
    output logic stage_busy,
    output logic stage_load,
    output logic stage_install,
    output logic walk_valid,

    // waiter list writes
    input logic                             waiter_write,
    input logic [RVM_L2_MSHR_W+WaiterW-1:0] waiter_write_addr,
    input logic [           WaiterRecW-1:0] waiter_write_data,

    // fill beats from memory
    input logic                                 rd_rsp_valid,
    input logic             [RVM_L2_MSHR_W-1:0] rd_rsp_mshr,
    input logic             [              1:0] rd_rsp_sector,
    input rvm_sector_data_t                     rd_rsp_data,

    // line buffer of the merged writes
    input  logic                               merge_reading,
    output logic                               stage_read,
    input  logic                               finish_urgent,
    output logic                               stage_urgent,
    input  rvm_sector_data_t [RVM_SECTORS-1:0] merge_read_data,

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
    output rvm_sector_data_t                     fill_data
);

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned Waiters = CFG.l2_waiters;
  localparam int unsigned IndexW = RVM_L2_MSHR_W;
  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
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

  // The picker owns a finished entry and waits out the merges already accepted, the stager reads
  // its line and installs it, and the walker answers its waiters, so three entries are worked on
  // at once. The stager and the walker each hold their line in one of two slots.
  logic                                                          pick_found;
  logic             [               IndexW-1:0]                  pick_rotate;
  logic             [$clog2(DrainCycles+1)-1:0]                  pick_age;
  logic                                                          pick_drained;
  logic                                                          pick_missing;
  logic                                                          pick_missing_now;
  logic                                                          install_pass_done;
  logic                                                          install_pass_retry;

  stage_state_e                                                  stage_state;
  logic                                                          stage_slot;
  logic                                                          stage_reading;
  logic             [           StageWaitW-1:0]                  stage_waited;
  rvm_line_t                                                     stage_line;
  logic             [                 SetW-1:0]                  stage_set;
  logic             [                 WayW-1:0]                  stage_way;
  logic                                                          stage_sys;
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

  logic                                                          walk_slot;
  logic             [               CountW-1:0]                  walk_fetched;
  logic                                                          walk_all_fetched;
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

  // finished entries, taken round robin so that no index waits behind busy lower ones
  always_comb begin
    logic [Mshrs-1:0] upper;
    upper      = {Mshrs{1'b1}} << pick_rotate;
    pick_found = 1'b0;
    pick_next  = '0;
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
  assign pick_missing_now = missing[pick_index];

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
  // cycles the issue stage holds requests until it is made. The table asks for the same hold for
  // a complete entry that merges keep from the picker.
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

  // fill buffer
  rvm_sector_data_t [RVM_SECTORS-1:0] fill_ram_read;

  for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_fill
    rvm_sram_1r1w #(
        .DEPTH(Mshrs),
        .WIDTH(RVM_SECTOR_BITS)
    ) u_fill (
        .clk         (clk),
        .read_enable (stage_read),
        .read_addr   (stage_index),
        .read_data   (fill_ram_read[s]),
        .write_enable(rd_rsp_valid && rd_rsp_sector == 2'(s)),
        .write_addr  (rd_rsp_mshr),
        .write_data  (rd_rsp_data)
    );
  end

  // waiter lists, the first waiter of an entry read in the cycle the walker takes it
  logic [    WaiterRecW-1:0] waiter_read_data;
  logic                      waiter_read;
  logic [IndexW+WaiterW-1:0] waiter_read_addr;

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

  // staged line, merged writes over the fill
  always_ff @(posedge clk) begin
    if (stage_state == STAGE_LOAD) begin
      for (int s = 0; s < RVM_SECTORS; s++) begin
        logic full;
        logic any;
        full = &stage_written[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        any  = |stage_written[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
          line_data[stage_slot][s][8*b+:8] <= stage_written[RVM_SECTOR_BYTES*s+b]
              ? merge_read_data[s][8*b+:8] : fill_ram_read[s][8*b+:8];
        end
        bad_sectors[stage_slot][s] <= (stage_failed[s] && !full) || stage_poison[s];
        staged_sectors[s] <= (stage_arrived[s] && !stage_failed[s]) || full;
        staged_dirty[s] <= any && !stage_sys && ((stage_arrived[s] && !stage_failed[s]) || full);
        staged_failed_bytes[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] <=
            (stage_failed[s] && !full) ? stage_written[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] : '0;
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
  assign stage_installed = (stage_state == STAGE_INSTALL && (install_pass_done || !stage_enable))
                         || (stage_state == STAGE_LOAD && !stage_install);
  assign stage_busy = stage_state != STAGE_IDLE;
  assign stage_load = stage_state == STAGE_LOAD;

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
        stage_line    <= pick_line;
        stage_set     <= pick_set;
        stage_way     <= pick_way;
        stage_sys     <= pick_sys;
        stage_install <= pick_install && !(close_sys && pick_sys);
      end
    end
  end

  // walker, waiter records read up to Records ahead of the fill flits
  assign walk_all_fetched = walk_fetched == walk_waiters;
  assign fetch_first = handoff && stage_waiters != '0;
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
  assign install_poison = stage_poison & staged_sectors;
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

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_sector
  ));
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !pick_missing_now)
  else
    $error("rvm_l2_mshr_fill: entry taken on a registered missing check while a sector is missing");
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_state != STAGE_IDLE && walk_valid |-> stage_index != walk_index && stage_slot != walk_slot)
  else $error("rvm_l2_mshr_fill: stager and walker share an entry or a slot");
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_first && fetch_next))
  else $error("rvm_l2_mshr_fill: two waiter reads in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending |-> record_count < RecordCountW'(Records))
  else $error("rvm_l2_mshr_fill: waiter record queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) record_count != '0 |-> record_head.sectors != '0)
  else $error("rvm_l2_mshr_fill: waiter without a sector");
  assert property (@(posedge clk) disable iff (!rst_n) stage_state == STAGE_LOAD |-> $past(
      stage_read && !merge_reading
  ) && $past(
      stage_index
  ) == stage_index)
  else $error("rvm_l2_mshr_fill: staged line loaded without a read that the line buffer served");
  assert property (@(posedge clk) disable iff (!rst_n) install_pass_done |-> install_issued)
  else $error("rvm_l2_mshr_fill: install outcome without an issued install");
  assert property (@(posedge clk) disable iff (!rst_n)
      install_pass_retry |-> install_issued && stage_state == STAGE_INSTALL)
  else $error("rvm_l2_mshr_fill: install retry reached a stager that has moved on");
`endif

endmodule
