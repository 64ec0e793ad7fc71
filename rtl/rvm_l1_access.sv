module rvm_l1_access
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned BEAT_DEPTH = 8,
    localparam type plan_t = rvm_l1_pipe_types#(CFG)::plan_t,
    localparam int unsigned Ways = CFG.l1_ways,
    localparam int unsigned Banks = CFG.l1_banks,
    localparam int unsigned BeatCountW = $clog2(BEAT_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,
    input logic [         2:0] carve_ways,
    input logic                pipe_busy,

    // waiver: the head, pass and plan structs come whole and only some of their fields are read here
    // verilator lint_off UNUSEDSIGNAL

    // tag parity found in H
    input rvm_l1_pass_head_t            h_head,
    input logic              [Ways-1:0] tag_bad,

    // passes in D and R
    input logic              d_valid,
    input plan_t             d_plan,
    input logic              r_valid,
    input rvm_l1_bank_pass_t r_pass,
    // verilator lint_on UNUSEDSIGNAL
    input logic              r_hit,
    input rvm_sector_mask_t  r_failed,
    input plan_t             r_plan,

    // shared-memory result of the pass in R
    input logic           [RVM_PRT_W-1:0]       shared_prt,
    input rvm_lane_mask_t                       shared_lanes,
    input rvm_err_e       [RVM_LANES-1:0]       shared_err,
    input logic           [RVM_LANES-1:0][63:0] shared_data,
    input logic                                 shared_parity,

    output logic [Banks-1:0][31:0] bank_read_data,
    output logic [Banks-1:0][ 1:0] bank_read_error,
    output logic                   sweeping,
    output logic                   merge_pending,
    output logic                   retry_push,

    // beats toward the response assembly, those of the queue and those of the sender
    output logic                          beat_valid,
    input  logic                          beat_ready,
    output rvm_l1_beat_t                  beat,
    output logic         [BeatCountW-1:0] beat_count,
    input  logic                          store_beat_valid,
    output logic                          store_beat_ready,
    input  rvm_l1_store_beat_t            store_beat,
    input  logic                          amo_beat_valid,
    output logic                          amo_beat_ready,
    input  rvm_l1_amo_beat_t              amo_beat,
    output logic                          beat_offered,
    output logic                          beat_locked,

    // parity records
    output logic          err_valid,
    input  logic          err_ready,
    output rvm_err_rec_t  err,
    output logic          parity_event,
    output rvm_err_drop_t err_dropped,
    output logic          records_idle
);

  localparam int unsigned SetW = $clog2(CFG.l1_sets);
  localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets);
  localparam int unsigned WordsPerSector = Banks / RVM_SECTORS;
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordCountW = $clog2(RecordDepth + 1);
  localparam int unsigned RecordIndexW = $clog2(RecordDepth);

  logic                               merge_valid;
  logic                               merge_write;
  logic         [Banks-1:0]           write_enable;
  logic         [Banks-1:0][RowW-1:0] write_row;
  logic         [Banks-1:0][    31:0] write_data;
  logic         [Banks-1:0][     1:0] write_poison;
  logic         [      2:0]           carve_seen;
  logic         [ RowW-1:0]           sweep_row;
  logic                               sweep_step;
  logic                               d_banks;
  logic         [Banks-1:0][    31:0] merge_data;
  logic         [Banks-1:0][     1:0] merge_poison;
  logic         [Banks-1:0]           bank_enable;
  logic         [Banks-1:0]           bank_write;
  logic         [Banks-1:0][RowW-1:0] bank_row;
  logic         [Banks-1:0][    31:0] bank_write_data;
  logic         [Banks-1:0][     1:0] bank_poison;

  logic                               r_parity;
  logic                               r_beat;
  rvm_l1_beat_t                       r_beat_data;
  logic                               beat_push_ready;
  logic                               queue_beat_valid;
  logic                               queue_beat_ready;
  rvm_l1_beat_t                       queue_beat;
  rvm_l1_beat_t                       store_beat_out;
  rvm_l1_beat_t                       amo_beat_out;
  logic         [      2:0]           request;
  logic         [      2:0]           grant;
  logic         [      1:0]           last_grant;
  logic                               locked;
  logic         [      2:0]           locked_grant;

  logic                               tag_err_push;
  rvm_err_rec_t                       tag_err;
  logic                               data_err_push;
  rvm_err_rec_t                       data_err;
  logic                               tag_err_valid;
  logic                               tag_err_ready;
  rvm_err_rec_t                       tag_err_head;
  logic                               data_err_valid;
  logic                               data_err_ready;
  rvm_err_rec_t                       data_err_head;
  logic                               tag_err_room;
  logic                               data_err_room;
  logic         [      1:0]           tag_err_count;
  logic         [      1:0]           data_err_count;
  logic         [      2:0]           parity_total;
  logic         [      1:0]           parity_backlog;

  // shared rows are zeroed after a carve-out change, because a partial store merging into a word
  // with random parity would poison the bytes it wrote. The sweep writes a row only in a cycle in
  // which neither D nor a merge write uses the banks, so cache passes go on meanwhile.
  assign d_banks = d_valid && d_plan.enable != '0;
  assign sweep_step = sweeping && !merge_write && !d_banks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carve_seen <= 3'(Ways);
      sweeping   <= 1'b0;
      sweep_row  <= '0;
    end else if (carve_ways != carve_seen) begin
      carve_seen <= carve_ways;
      sweeping   <= carve_ways < 3'(Ways);
      sweep_row  <= RowW'(carve_ways) << SetW;
    end else if (sweep_step) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == RowW'(Ways * CFG.l1_sets - 1)) sweeping <= 1'b0;
    end
  end

  // r: merge of a read-modify-write pass under its byte mask
  assign merge_valid = r_valid && r_pass.rmw;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int half = 0; half < 2; half++) begin
        logic [1:0] bytes;
        bytes = r_plan.byte_enable[bank][2*half+:2];
        merge_poison[bank][half] = bank_read_error[bank][half] && bytes != 2'b11;
      end
      for (int index = 0; index < 4; index++) begin
        merge_data[bank][8*index+:8] = r_plan.byte_enable[bank][index]
            ? r_plan.data[bank][8*index+:8] : bank_read_data[bank][8*index+:8];
      end
    end
  end

  // the merged words are written one cycle after R, so the read, merge and write of a bank word
  // are not one path; admission keeps the two slots behind the pass empty for this write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_write <= 1'b0;
    end else begin
      merge_write <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      write_enable <= r_plan.enable;
      write_row    <= r_plan.row;
      write_data   <= merge_data;
      write_poison <= merge_poison;
    end
  end

  // d: bank access, the merge write of W, or a sweep row
  always_comb begin
    if (merge_write) begin
      bank_enable = write_enable;
      bank_write = write_enable;
      bank_row = write_row;
      bank_write_data = write_data;
      bank_poison = write_poison;
    end else if (sweep_step) begin
      bank_enable = '1;
      bank_write = '1;
      bank_row = {Banks{sweep_row}};
      bank_write_data = '0;
      bank_poison = '0;
    end else begin
      bank_enable = d_valid ? d_plan.enable : '0;
      bank_write = d_plan.write;
      bank_row = d_plan.row;
      bank_write_data = d_plan.data;
      bank_poison = '0;
    end
  end

  rvm_l1_banks #(
      .CFG(CFG)
  ) u_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (bank_enable),
      .write       (bank_write),
      .row         (bank_row),
      .write_data  (bank_write_data),
      .write_poison(bank_poison),
      .read_data   (bank_read_data),
      .read_error  (bank_read_error)
  );

  // r: parity check and beat out
  always_comb begin
    r_parity = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (r_pass.req.sectors[bank/WordsPerSector] && bank_read_error[bank] != '0) r_parity = 1'b1;
    end
  end

  always_comb begin
    r_beat = 1'b0;
    r_beat_data = '0;
    r_beat_data.prt = r_pass.req.prt;
    r_beat_data.lanes = r_pass.req.lanes;
    r_beat_data.kind = RVM_BEAT_LINE;
    if (r_valid) begin
      case (r_pass.kind)
        PASS_LOAD: begin
          r_beat = r_hit && !r_parity;
          r_beat_data.data[RVM_LINE_BITS-1:0] = bank_read_data;
        end
        // a fill's plan carries its line, as H plans the install from it
        PASS_FILL: begin
          r_beat = 1'b1;
          r_beat_data.data[RVM_LINE_BITS-1:0] = r_plan.data;
          r_beat_data.sector_err = r_failed;
        end
        PASS_SHARED: begin
          r_beat = r_pass.last;
          r_beat_data.kind = RVM_BEAT_SHARED;
          r_beat_data.prt = shared_prt;
          r_beat_data.lanes = shared_lanes;
          r_beat_data.lane_err = shared_err;
          r_beat_data.data = shared_data;
        end
        default: ;
      endcase
    end
  end

  rvm_l1_queue #(
      .T    (rvm_l1_beat_t),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_beat),
      .push_ready(beat_push_ready),
      .push_data (r_beat_data),
      .pop_valid (queue_beat_valid),
      .pop_ready (queue_beat_ready),
      .pop_data  (queue_beat),
      .count     (beat_count)
  );

  // sender beats
  always_comb begin
    store_beat_out = '0;
    store_beat_out.prt = store_beat.prt;
    store_beat_out.kind = RVM_BEAT_STORE;
    store_beat_out.lanes = store_beat.lanes;
  end

  always_comb begin
    amo_beat_out = '0;
    amo_beat_out.prt = amo_beat.prt;
    amo_beat_out.kind = RVM_BEAT_LANES;
    amo_beat_out.lanes = amo_beat.lanes;
    amo_beat_out.amo_lane = amo_beat.amo_lane;
    amo_beat_out.amo_valid = amo_beat.amo_valid;
    amo_beat_out.data[127:0] = amo_beat.data;
    for (int index = 0; index < 2; index++) begin
      if (amo_beat.amo_valid[index]) amo_beat_out.lane_err[amo_beat.amo_lane[index]] = amo_beat.status;
    end
  end

  // beat arbiter, round robin over the queue, stores and atomics, held while the beat waits
  assign request = {amo_beat_valid, store_beat_valid, queue_beat_valid};

  always_comb begin
    if (locked) begin
      grant = locked_grant;
    end else begin
      case (last_grant)
        2'd0: grant = request[1] ? 3'b010 : request[2] ? 3'b100 : request[0] ? 3'b001 : 3'b000;
        2'd1: grant = request[2] ? 3'b100 : request[0] ? 3'b001 : request[1] ? 3'b010 : 3'b000;
        default: grant = request[0] ? 3'b001 : request[1] ? 3'b010 : request[2] ? 3'b100 : 3'b000;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant   <= 2'd2;
      locked       <= 1'b0;
      locked_grant <= '0;
    end else begin
      locked <= beat_valid && !beat_ready;
      if (beat_valid) locked_grant <= grant;
      if (beat_valid && beat_ready) begin
        last_grant <= grant[0] ? 2'd0 : grant[1] ? 2'd1 : 2'd2;
      end
    end
  end

  assign beat_valid = grant != '0;
  assign beat = grant[0] ? queue_beat : grant[1] ? store_beat_out : amo_beat_out;
  assign queue_beat_ready = beat_ready && grant[0];
  assign store_beat_ready = beat_ready && grant[1];
  assign amo_beat_ready = beat_ready && grant[2];
  assign beat_offered = beat_valid;
  assign beat_locked = locked;

  assign retry_push   = r_valid && r_pass.kind == PASS_LOAD && r_hit && r_parity;

  // error records
  assign tag_err_push = tag_bad != '0;

  always_comb begin
    tag_err = '0;
    tag_err.event_type = RVM_EV_L1_PARITY;
    tag_err.unit = RVM_UNIT_L1;
    tag_err.index = sm_id;
    tag_err.warp_valid = h_head.kind != PASS_FILL;
    tag_err.warp = h_head.warp;
    tag_err.addr = {h_head.line, 7'd0};
    tag_err.syndrome = 8'(tag_bad);
  end

  assign data_err_push = retry_push
      || (r_valid && r_pass.kind == PASS_SHARED && r_pass.last && shared_parity);

  always_comb begin
    data_err = '0;
    data_err.unit = RVM_UNIT_L1;
    data_err.index = sm_id;
    data_err.warp_valid = 1'b1;
    data_err.warp = r_pass.req.warp;
    if (r_pass.kind == PASS_SHARED) begin
      data_err.event_type = RVM_EV_SHM_PARITY;
      data_err.addr = '0;
      data_err.syndrome = 8'(r_plan.row[0]);
    end else begin
      data_err.event_type = RVM_EV_L1_PARITY;
      data_err.addr = {r_pass.req.line, 7'd0};
      data_err.syndrome = 8'(r_plan.row[0] >> SetW) | 8'h80;
    end
  end

  // a parity record that finds its queue full is dropped and reported in err_dropped
  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(2)
  ) u_tag_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tag_err_push && tag_err_room),
      .push_ready(tag_err_room),
      .push_data (tag_err),
      .pop_valid (tag_err_valid),
      .pop_ready (tag_err_ready),
      .pop_data  (tag_err_head),
      .count     (tag_err_count)
  );

  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(2)
  ) u_data_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_err_push && data_err_room),
      .push_ready(data_err_room),
      .push_data (data_err),
      .pop_valid (data_err_valid),
      .pop_ready (data_err_ready),
      .pop_data  (data_err_head),
      .count     (data_err_count)
  );

  // events, a second parity error of one cycle is reported in the next free cycle
  assign parity_total = 3'(tag_err_push) + 3'(data_err_push) + 3'(parity_backlog);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_backlog <= '0;
    end else if (parity_total != '0) begin
      parity_backlog <= 2'(parity_total - 1'b1);
    end
  end

  assign parity_event = parity_total != '0;
  assign err_dropped = RVM_ERR_DROP_W'(tag_err_push && !tag_err_room)
      + RVM_ERR_DROP_W'(data_err_push && !data_err_room);

  // order of the records in both queues, oldest first, a bit set for a tag record
  logic                    tag_err_kept;
  logic                    data_err_kept;
  logic                    record_pop;
  logic [ RecordDepth-1:0] record_order;
  logic [ RecordDepth-1:0] record_order_next;
  logic [RecordCountW-1:0] record_count;

  // Records leave in the order they were made, a data record ahead of a tag record of the same
  // cycle. A fixed preference for one queue would let a stream of its records hold the other.
  assign tag_err_kept = tag_err_push && tag_err_room;
  assign data_err_kept = data_err_push && data_err_room;
  assign record_pop = err_valid && err_ready;

  always_comb begin
    logic [RecordIndexW-1:0] place;
    record_order_next = record_pop ? record_order >> 1 : record_order;
    place = RecordIndexW'(record_count - RecordCountW'(record_pop));
    if (data_err_kept) begin
      record_order_next[place] = 1'b0;
      place = place + 1'b1;
    end
    if (tag_err_kept) record_order_next[place] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_order <= '0;
      record_count <= '0;
    end else begin
      record_order <= record_order_next;
      record_count <= record_count - RecordCountW'(record_pop) + RecordCountW'(data_err_kept)
          + RecordCountW'(tag_err_kept);
    end
  end

  assign err_valid = tag_err_valid || data_err_valid;
  assign err = record_order[0] ? tag_err_head : data_err_head;
  assign data_err_ready = err_ready && data_err_valid && !record_order[0];
  assign tag_err_ready = err_ready && tag_err_valid && record_order[0];

  assign merge_pending = merge_write;

  assign records_idle = tag_err_count == '0 && data_err_count == '0 && parity_backlog == '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) r_beat |-> beat_push_ready)
  else $error("rvm_l1_access: beat queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid)
  else $error("rvm_l1_access: beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> r_plan.write == '0)
  else $error("rvm_l1_access: read-modify-write pass wrote in D");
  assert property (@(posedge clk) disable iff (!rst_n) carve_ways != carve_seen |-> !pipe_busy)
  else $error("rvm_l1_access: carve-out changed under traffic");
  assert property (@(posedge clk) disable iff (!rst_n) merge_write |-> !d_valid)
  else $error("rvm_l1_access: bank access under a merge write");
  assert property (@(posedge clk) disable iff (!rst_n) parity_total <= 3'd4)
  else $error("rvm_l1_access: parity event count overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_count == RecordCountW'(tag_err_count) + RecordCountW'(data_err_count))
  else $error("rvm_l1_access: record order count differs from the queues");
  assert property (@(posedge clk) disable iff (!rst_n)
                   record_count != '0 |-> (record_order[0] ? tag_err_valid : data_err_valid))
  else $error("rvm_l1_access: oldest record not at the head of its queue");
`endif

endmodule
