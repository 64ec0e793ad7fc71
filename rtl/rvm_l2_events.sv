module rvm_l2_events
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG  = RVM_CFG_DEFAULT,
    localparam int unsigned SetW = $clog2(CFG.l2_sets)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // update stage
    input logic                                 t_valid,
    input rvm_l2_pass_e                         t_kind,
    input logic                                 t_replay,
    input rvm_req_kind_e                        t_flit_kind,
    input logic          [       SetW-1:0]      t_set,
    input logic                                 lookup_hit,
    input logic                                 replay_push,
    input logic                                 tag_error,
    input logic          [CFG.l2_ways-1:0]      tag_single,
    input logic          [CFG.l2_ways-1:0]      tag_double,
    input logic          [CFG.l2_ways-1:0][7:0] tag_syndrome,

    // result stage
    input logic                                    r_valid,
    input rvm_l2_data_op_e                         r_op,
    input rvm_sector_mask_t                        r_poison,
    input rvm_line_t                               r_line,
    input rvm_sector_mask_t                        checked,
    input logic             [RVM_SECTORS-1:0]      array_single,
    input logic             [RVM_SECTORS-1:0]      array_double,
    input logic             [RVM_SECTORS-1:0][7:0] array_syndrome,
    input logic                                    lock_result_double,
    input logic                                    lock_result_scrub,

    // maintenance and the scrubber
    input logic             sweep_busy,
    input rvm_sector_mask_t wb_line_poison,
    input logic             wb_err_valid,
    input rvm_event_e       wb_err_type,
    input logic             scrub_walk_done,

    // error records and room in their queue
    input  logic         [RVM_SECTORS+2:0] record_room,
    output logic                           tag_rec_valid,
    output rvm_err_rec_t                   tag_rec,
    output logic         [RVM_SECTORS-1:0] data_rec_valid,
    output rvm_err_rec_t [RVM_SECTORS-1:0] data_rec,
    output logic                           pipe_ready,
    output logic                           mshr_issue_hold,
    output logic                           wb_issue_hold,

    output rvm_l2_events_t events
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned WayW = $clog2(Ways);

  logic [RVM_SECTORS-1:0] data_rec_double;
  logic                   tag_rec_double;
  logic                   tag_rec_scrub;
  logic                   data_rec_scrub;
  logic [            2:0] corrected_count;
  logic [            2:0] uncorrectable_count;
  logic [            2:0] scrub_corrected_count;
  logic [            2:0] scrub_uncorrectable_count;
  logic [            1:0] maint_error_count;
  logic                   maint_poisoned;
  logic                   maint_lost;
  logic                   lookup_event_hit;
  logic                   lookup_event_miss;
  logic                   lookup_event_replay;

  // room in the record queue
  assign pipe_ready      = record_room[RVM_SECTORS:0] == '1;
  assign mshr_issue_hold = !record_room[RVM_SECTORS+1];
  assign wb_issue_hold   = !record_room[RVM_SECTORS+2];

  // error records
  always_comb begin
    logic [WayW-1:0] way;
    logic [Ways-1:0] failing;
    logic [Ways-1:0] first;

    // every double-bit tag error is uncontained, because the dirty bits are part of the damaged
    // entry. a pass logs one way, so a double-bit way is logged ahead of a single-bit one
    failing = tag_double != '0 ? tag_double : tag_single;
    way     = '0;
    for (int w = 0; w < Ways; w++) begin
      first[w] = failing[w] && (failing & ((Ways'(1) << w) - Ways'(1))) == '0;
      if (first[w]) way = way | WayW'(w);
    end
    tag_rec_valid = t_valid && tag_error;
    tag_rec = '0;
    tag_rec.event_type = tag_double[way] ? RVM_EV_TAG_DOUBLE : RVM_EV_TAG_SINGLE;
    tag_rec.unit = RVM_UNIT_SLICE;
    tag_rec.index = slice_id;
    tag_rec.addr = RVM_ADDR_W'({t_set, way});
    tag_rec.syndrome = tag_syndrome[way];
    tag_rec.uncontained = tag_double != '0;

    // one record per failing sector. the correction read repeats an error that its first read has
    // logged, unless it finds a double-bit error where that read found a single one, and a
    // poisoned sector is not logged again
    for (int sector = 0; sector < RVM_SECTORS; sector++) begin
      data_rec_valid[sector] = r_valid && (r_op == DOP_READ || r_op == DOP_RMW
                                           || r_op == DOP_ATOMIC || r_op == DOP_EVICT
                                           || r_op == DOP_SCRUB)
          && checked[sector]
          && (array_single[sector] || (array_double[sector] && !r_poison[sector]));
      if (r_valid && r_op == DOP_FIX_READ && checked[sector] && array_double[sector]
          && !r_poison[sector] && !lock_result_double) begin
        data_rec_valid[sector] = 1'b1;
      end
      data_rec_double[sector] = array_double[sector];
      data_rec[sector] = '0;
      data_rec[sector].event_type = array_double[sector] ? RVM_EV_ECC_DOUBLE : RVM_EV_ECC_SINGLE;
      data_rec[sector].unit = RVM_UNIT_SLICE;
      data_rec[sector].index = slice_id;
      data_rec[sector].addr = {r_line, 2'(sector), 5'b0};
      data_rec[sector].syndrome = array_syndrome[sector];
    end
  end

  // events, one increment per cycle each. two records of a kind in one cycle are counted over two
  // cycles
  assign tag_rec_scrub  = t_kind == PASS_SCRUB;
  assign data_rec_scrub = r_op == DOP_SCRUB || (r_op == DOP_FIX_READ && lock_result_scrub);
  assign tag_rec_double = tag_rec.event_type == RVM_EV_TAG_DOUBLE;
  assign maint_poisoned = r_valid && r_op == DOP_EVICT && wb_line_poison != '0;
  assign maint_lost     = wb_err_valid && wb_err_type == RVM_EV_LOST_WRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count           <= '0;
      uncorrectable_count       <= '0;
      scrub_corrected_count     <= '0;
      scrub_uncorrectable_count <= '0;
      maint_error_count         <= '0;
    end else begin
      corrected_count <= corrected_count + 3'(tag_rec_valid && !tag_rec_scrub && !tag_rec_double)
                       + 3'($countones(
          data_rec_valid & ~data_rec_double & {RVM_SECTORS{!data_rec_scrub}}
      )) - 3'(corrected_count != '0);
      uncorrectable_count <= uncorrectable_count
                           + 3'(tag_rec_valid && !tag_rec_scrub && tag_rec_double)
                           + 3'($countones(
          data_rec_valid & data_rec_double & {RVM_SECTORS{!data_rec_scrub}}
      )) - 3'(uncorrectable_count != '0);
      scrub_corrected_count <= scrub_corrected_count
                             + 3'(tag_rec_valid && tag_rec_scrub && !tag_rec_double)
                             + 3'($countones(
          data_rec_valid & ~data_rec_double & {RVM_SECTORS{data_rec_scrub}}
      )) - 3'(scrub_corrected_count != '0);
      scrub_uncorrectable_count <= scrub_uncorrectable_count
                                 + 3'(tag_rec_valid && tag_rec_scrub && tag_rec_double)
                                 + 3'($countones(
          data_rec_valid & data_rec_double & {RVM_SECTORS{data_rec_scrub}}
      )) - 3'(scrub_uncorrectable_count != '0);
      maint_error_count <= maint_error_count + 2'(sweep_busy && maint_poisoned)
                         + 2'(sweep_busy && maint_lost) - 2'(maint_error_count != '0);
    end
  end

  // the lookup events leave through a register, because they are decided late in the update stage.
  // the others already come from counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_event_hit    <= 1'b0;
      lookup_event_miss   <= 1'b0;
      lookup_event_replay <= 1'b0;
    end else begin
      lookup_event_hit    <= t_valid && t_kind == PASS_REQ && t_flit_kind != RVM_REQ_SYSINV
                           && !t_replay && lookup_hit;
      lookup_event_miss   <= t_valid && t_kind == PASS_REQ && t_flit_kind != RVM_REQ_SYSINV
                           && !t_replay && !lookup_hit;
      lookup_event_replay <= replay_push;
    end
  end

  always_comb begin
    events = '0;
    // a request counts once, at its first lookup, so an atomic that waits for a fill is one miss
    events.hit = lookup_event_hit;
    events.miss = lookup_event_miss;
    events.ecc_corrected = corrected_count != '0;
    events.ecc_uncorrectable = uncorrectable_count != '0;
    events.replay = lookup_event_replay;
    events.maint_error = maint_error_count != '0;
    events.scrub_pass = scrub_walk_done;
    events.scrub_corrected = scrub_corrected_count != '0;
    events.scrub_uncorrectable = scrub_uncorrectable_count != '0;
  end

endmodule
