module rvm_l2_amo_path
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter rvm_cfg_t    CFG   = RVM_CFG_DEFAULT,
    parameter int unsigned SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    // admission and issue
    output logic admit_ok,
    output logic admit_sys_ok,
    output logic bubble,
    input  logic issue,
    input  logic issue_pair,
    input  logic issue_sys,
    input  logic dropped,

    // follower of the atomic whose result owns this cycle's data slot
    output rvm_line_t       bubble_line,
    output logic      [1:0] bubble_sector,
    output logic            bubble_pass,

    // line and way hazards of the pass in the update stage
    input  rvm_line_t                           lookup_line,
    input  logic      [$clog2(CFG.l2_sets)-1:0] lookup_set,
    input  logic      [$clog2(CFG.l2_sets)-1:0] next_set,
    input  logic      [                    1:0] lookup_sector,
    input  logic                                update_valid,
    input  logic      [$clog2(CFG.l2_ways)-1:0] update_way,
    output logic                                line_hit,
    output logic      [        CFG.l2_ways-1:0] held_ways,
    output logic      [        CFG.l2_ways-1:0] follow_ways,

    // operation in the result stage
    input logic                                            op_valid,
    input logic             [$clog2(CFG.l2_sets)-1:0]      op_set,
    input logic             [$clog2(CFG.l2_ways)-1:0]      op_way,
    input logic             [                    1:0]      op_sector,
    input rvm_line_t                                       op_line,
    input rvm_amo_e                                        op_amo,
    input logic                                            op_wide,
    input logic             [                    1:0]      op_lanes,
    input logic             [                    1:0][2:0] op_word,
    input rvm_sector_data_t                                op_operands,
    input rvm_sector_data_t                                op_sector_data,
    input logic                                            op_read,
    input logic                                            op_poison,
    input logic                                            op_read_double,
    input logic                                            op_clean,
    input logic             [           RVM_SM_W-1:0]      op_src,
    input logic             [      RVM_FLIT_ID_W-1:0]      op_id,
    input rvm_warp_t                                       op_warp,
    input logic                                            op_through,
    input logic             [        RVM_L2_WB_W-1:0]      op_wb_index,

    // result written back into the array
    output logic                                       result_valid,
    output logic             [$clog2(CFG.l2_sets)-1:0] result_set,
    output logic             [$clog2(CFG.l2_ways)-1:0] result_way,
    output logic             [                    1:0] result_sector,
    output rvm_sector_data_t                           result_data,
    output logic             [                    3:0] busy_valid,
    output rvm_l2_amo_key_t                            busy_key     [4],

    // correction asked for by the read in the result stage, of op_line, op_set and op_way
    input logic       read_correct_valid,
    input logic [1:0] read_correct_sector,
    input logic       read_correct_poison,
    input logic       read_correct_clean,
    input logic       read_correct_double,
    input logic       read_correct_scrub,
    input logic       scrub_read,

    // correction toward the lock table, the read's or an atomic's that waits for a lock
    output logic                                correct_valid,
    output rvm_line_t                           correct_line,
    output logic      [$clog2(CFG.l2_sets)-1:0] correct_set,
    output logic      [$clog2(CFG.l2_ways)-1:0] correct_way,
    output logic      [                    1:0] correct_sector,
    output logic                                correct_poison,
    output logic                                correct_clean,
    output logic                                correct_double,
    output logic                                correct_scrub,
    input  logic                                correct_dropped,

    // array access of the data stage, read by assertions only
    input logic                                       access_valid,
    input logic             [$clog2(CFG.l2_sets)-1:0] access_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] access_way,
    input rvm_sector_mask_t                           access_sectors,

    // result of a system-shared atomic toward its write-back buffer entry
    output logic                                     through_valid,
    output logic             [      RVM_L2_WB_W-1:0] through_index,
    output logic             [                  1:0] through_sector,
    output rvm_sector_data_t                         through_data,
    output logic                                     through_poison,
    output logic                                     through_drop,
    input  logic             [CFG.l2_wb_entries-1:0] through_done,
    input  logic             [CFG.l2_wb_entries-1:0] through_failed,
    output logic                                     through_release,
    output logic             [      RVM_L2_WB_W-1:0] through_release_index,

    // response toward the sender
    output logic                                rsp_valid,
    input  logic                                rsp_ready,
    output logic      [     RVM_SM_W-1:0]       rsp_src,
    output logic      [RVM_FLIT_ID_W-1:0]       rsp_id,
    output rvm_warp_t                           rsp_warp,
    output logic      [              1:0][63:0] rsp_old,
    output logic                                rsp_poison,
    output logic                                rsp_write_error,
    output logic                                idle
);

  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);

  // an op reads its sector in the data stage and is presented to the unit one cycle later, so the
  // unit forwards over a window of one cycle
  localparam int unsigned Window = 1;
  localparam int unsigned Slots = SLOTS;
  localparam int unsigned Held = 8;
  localparam int unsigned History = 6;
  localparam int unsigned Follow = 5;
  localparam int unsigned BubbleAge = 3;
  localparam int unsigned Fixes = 4;
  localparam int unsigned FixW = $clog2(Fixes);
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned HeldW = $clog2(Held + 1);

  typedef struct packed {
    logic                   through;
    logic                   clean;
    logic [RVM_L2_WB_W-1:0] wb_index;
  } through_t;

  typedef struct packed {
    logic [RVM_SM_W-1:0]      src;
    logic [RVM_FLIT_ID_W-1:0] id;
    rvm_warp_t                warp;
    logic [1:0][63:0]         old_value;
    logic                     poison;
  } response_t;

  typedef struct packed {
    logic [RVM_L2_WB_W-1:0] wb_index;
    response_t              response;
  } held_t;

  rvm_l2_amo_op_t                             op;
  logic                                       finished;
  rvm_l2_amo_result_t                         result;
  logic               [History-1:0]           recent;
  rvm_line_t          [History-1:0]           recent_line;
  logic               [History-1:0][SetW-1:0] recent_set;
  logic               [History-1:0][WayW-1:0] recent_way;
  logic               [History-1:0][     1:0] recent_sector;
  logic               [        4:0]           bubbles;
  logic                                       pair_block;
  logic               [ CountW-1:0]           outstanding;
  logic               [  HeldW-1:0]           held_count;
  logic                                       issued_sys;
  logic                                       dropped_late;
  logic                                       dropped_sys_late;
  logic                                       push_ready;
  response_t                                  result_response;
  response_t                                  response;
  logic                                       response_valid;
  logic                                       held_push_ready;
  held_t                                      held;
  logic                                       held_valid;
  logic                                       held_ready;
  logic                                       pick_held;
  logic                                       prefer_held;
  logic                                       rsp_sent;
  logic                                       through_push_ready;
  through_t                                   result_through;
  logic               [  Fixes-1:0]           fix_held;
  rvm_line_t          [  Fixes-1:0]           fix_held_line;
  logic               [  Fixes-1:0][SetW-1:0] fix_held_set;
  logic               [  Fixes-1:0][WayW-1:0] fix_held_way;
  logic               [  Fixes-1:0][     1:0] fix_held_sector;
  logic               [   FixW-1:0]           fix_head;
  logic               [   FixW-1:0]           fix_tail;
  logic                                       fix_any;
  logic                                       fix_valid;
  logic                                       fix_push;
  logic                                       fix_pop;
  logic               [History-1:0]           recent_match;
  logic               [  Fixes-1:0]           fix_match;

  // the result of an atomic takes the data stage of the pass issued five cycles after it
  // a system-shared atomic also holds one of the held slots from its issue until its response is
  // sent, because that response waits for the write outside the unit's slots
  // No atomic is admitted while a correction waits for a lock, so that none reads its sector and
  // at most the atomics already issued can add one each.
  assign bubble       = bubbles[0];
  assign idle         = outstanding == '0 && !response_valid && held_count == '0 && !fix_any;
  assign admit_ok     = !pair_block && 32'(outstanding) < Slots && !fix_any;
  assign admit_sys_ok = 32'(held_count) < Held;

  // A line stays busy from the update stage of its atomic until the result is in the array, and
  // longer while the correction of its sector waits for a lock, so that no load, store, lock pass,
  // eviction or scrub reaches the sector before the correction holds it.
  always_comb begin
    line_hit  = 1'b0;
    held_ways = '0;
    for (int i = 0; i < History; i++) begin
      if (recent[i] && recent_line[i] == lookup_line) line_hit = 1'b1;
      if (recent[i] && recent_match[i]) held_ways[recent_way[i]] = 1'b1;
    end
    for (int i = 0; i < Fixes; i++) begin
      if (fix_held[i] && fix_held_line[i] == lookup_line) line_hit = 1'b1;
      if (fix_held[i] && fix_match[i]) held_ways[fix_held_way[i]] = 1'b1;
    end
  end

  // The held ways feed the victim choice, so the set compares are made a cycle early against the
  // set being issued, with the entries as they will be in the update stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_match <= '0;
      fix_match    <= '0;
    end else begin
      recent_match[0] <= lookup_set == next_set;
      for (int i = 1; i < History; i++) recent_match[i] <= recent_set[i-1] == next_set;
      for (int i = 0; i < Fixes; i++) begin
        if (FixW'(i) == fix_tail && !fix_held[i]) fix_match[i] <= op_set == next_set;
        else fix_match[i] <= fix_held_set[i] == next_set;
      end
    end
  end

  // corrections of clean sectors
  // A correction that carries an atomic's clean mark is kept until the lock table takes it,
  // because an atomic to a line that is not system-shared has already marked its sector dirty and
  // only the mark lets the fix pass invalidate the sector. It is offered in every cycle without an
  // atomic or a scrub read in the result stage, ahead of a load's correction there, which is then
  // dropped as for a full table. The scrubber reads the drop of its own correction, so a scrub
  // read is never displaced. Scrub reads are at least three cycles apart, so they cannot hold it
  // off.
  assign fix_any = fix_held != '0;
  assign fix_push = op_valid && op_read && op_read_double && !op_poison && op_clean
                  && correct_dropped;
  assign fix_valid = fix_held[fix_head] && !op_valid && !scrub_read;
  assign fix_pop = fix_valid && !correct_dropped;

  always_comb begin
    correct_valid  = read_correct_valid;
    correct_line   = op_line;
    correct_set    = op_set;
    correct_way    = op_way;
    correct_sector = read_correct_sector;
    correct_poison = read_correct_poison;
    correct_clean  = read_correct_clean;
    correct_double = read_correct_double;
    correct_scrub  = read_correct_scrub;
    if (fix_valid) begin
      correct_valid  = 1'b1;
      correct_line   = fix_held_line[fix_head];
      correct_set    = fix_held_set[fix_head];
      correct_way    = fix_held_way[fix_head];
      correct_sector = fix_held_sector[fix_head];
      correct_poison = 1'b0;
      correct_clean  = 1'b1;
      correct_double = 1'b1;
      correct_scrub  = 1'b0;
    end
  end

  // The drop is known late in the cycle, so only the valid bits and pointers take it. The free
  // entry at the tail takes the result stage's op in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_held <= '0;
      fix_head <= '0;
      fix_tail <= '0;
    end else if (fix_push) begin
      fix_held[fix_tail] <= 1'b1;
      fix_tail           <= fix_tail + 1'b1;
    end else if (fix_pop) begin
      fix_held[fix_head] <= 1'b0;
      fix_head           <= fix_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!fix_held[fix_tail]) begin
      fix_held_line[fix_tail]   <= op_line;
      fix_held_set[fix_tail]    <= op_set;
      fix_held_way[fix_tail]    <= op_way;
      fix_held_sector[fix_tail] <= op_sector;
    end
  end

  // An atomic whose sector entered the unit in one of the five update stages before its own finds
  // the older result in the unit, in execute, result, delay or history, so it skips its array read.
  // The slot it leaves takes the result of the atomic issued five cycles before it.
  always_comb begin
    follow_ways = '0;
    for (int i = 0; i < Follow; i++) begin
      if (recent[i] && recent_line[i] == lookup_line && recent_sector[i] == lookup_sector) begin
        follow_ways[recent_way[i]] = 1'b1;
      end
    end
  end

  // the atomic that owns the bubble was in the update stage four cycles ago
  assign bubble_line   = recent_line[BubbleAge];
  assign bubble_sector = recent_sector[BubbleAge];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent           <= '0;
      recent_line      <= '0;
      recent_set       <= '0;
      recent_way       <= '0;
      recent_sector    <= '0;
      bubbles          <= '0;
      bubble_pass      <= 1'b0;
      pair_block       <= 1'b0;
      outstanding      <= '0;
      held_count       <= '0;
      issued_sys       <= 1'b0;
      dropped_late     <= 1'b0;
      dropped_sys_late <= 1'b0;
    end else begin
      recent <= {recent[History-2:0], update_valid};
      recent_line <= {recent_line[History-2:0], lookup_line};
      recent_set <= {recent_set[History-2:0], lookup_set};
      recent_way <= {recent_way[History-2:0], update_way};
      recent_sector <= {recent_sector[History-2:0], lookup_sector};
      // An atomic that did not enter the unit gives its slots back one cycle after its update
      // stage, because the drop is decided late there. The counts are high for that cycle only.
      dropped_late <= dropped;
      dropped_sys_late <= dropped && issued_sys;
      bubbles <= {issue, bubbles[4], bubbles[3] && !dropped_late, bubbles[2:1]};
      bubble_pass <= bubbles[0];
      pair_block <= issue && issue_pair;
      issued_sys <= issue && issue_sys;
      outstanding <= outstanding + CountW'(issue) - CountW'(dropped_late)
                   - CountW'(rsp_sent && !pick_held) - CountW'(finished && result_through.through);
      held_count <= held_count + HeldW'(issue && issue_sys) - HeldW'(dropped_sys_late)
                  - HeldW'(rsp_sent && pick_held);
    end
  end

  // unit
  always_comb begin
    op            = '0;
    op.key.set    = 7'(op_set);
    op.key.way    = 4'(op_way);
    op.key.sector = op_sector;
    op.amo        = op_amo;
    op.wide       = op_wide;
    op.lane_valid = op_lanes;
    op.word       = op_word;
    for (int k = 0; k < 2; k++) begin
      op.operand[k] = op_operands[128*k+:64];
      op.compare[k] = op_operands[128*k+64+:64];
    end
    op.sector_data = op_sector_data;
    // an op that did not read the array takes data and poison from the older result
    op.poison      = op_poison || (op_read && op_read_double);
    op.src         = op_src;
    op.id          = op_id;
    op.warp        = op_warp;
  end

  rvm_l2_atomic #(
      .CFG       (CFG),
      .FWD_WINDOW(Window)
  ) u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .result_valid(finished),
      .result      (result),
      .busy_valid  (busy_valid),
      .busy_key    (busy_key)
  );

  // A result computed from a sector with a double-bit error or poison is not written, so the
  // array keeps the faulty codeword. The correction that the read started then finds the error
  // again and poisons or drops the sector, and a poisoned sector keeps its old data.
  assign result_valid  = finished && !result.poison;
  assign result_set    = SetW'(result.key.set);
  assign result_way    = WayW'(result.key.way);
  assign result_sector = result.key.sector;
  assign result_data   = result.sector_data;

  // write-through tags, in op order as the results. every op in the unit holds one of the slots,
  // and the queue is sized for all of them because a push does not see a pop of the same cycle
  rvm_fifo #(
      .T    (through_t),
      .DEPTH(Slots)
  ) u_through (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(op_valid),
      .push_ready(through_push_ready),
      .push_data ({op_through, op_clean, op_wb_index}),
      /* verilator lint_off PINCONNECTEMPTY */  // the result always pops a tag pushed earlier
      .pop_valid (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_ready (finished),
      .pop_data  (result_through),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The entry is written one cycle after the result, when the result stage is empty. A poisoned
  // result from a clean sector is not written, because memory holds the good copy, and the entry
  // drops the atomic's bytes instead. A dirty sector's result goes with its poison.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      through_valid <= 1'b0;
      through_drop  <= 1'b0;
    end else begin
      through_valid <= finished && result_through.through
                     && !(result.poison && result_through.clean);
      through_drop <= finished && result_through.through && result.poison && result_through.clean;
    end
  end

  always_ff @(posedge clk) begin
    if (finished) begin
      through_index  <= result_through.wb_index;
      through_sector <= result.key.sector;
      through_data   <= result.sector_data;
      through_poison <= result.poison;
    end
  end

  // responses, a write-through one in its own queue until its write has its final response
  always_comb begin
    result_response.src          = result.src;
    result_response.id           = result.id;
    result_response.warp         = result.warp;
    result_response.old_value[1] = result.old_value[1] & {64{result.lane_valid[1]}};
    result_response.old_value[0] = result.old_value[0] & {64{result.lane_valid[0]}};
    result_response.poison       = result.poison;
  end

  rvm_fifo #(
      .T    (response_t),
      .DEPTH(Slots)
  ) u_response (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(finished && !result_through.through),
      .push_ready(push_ready),
      .push_data (result_response),
      .pop_valid (response_valid),
      .pop_ready (rsp_sent && !pick_held),
      .pop_data  (response),
      /* verilator lint_off PINCONNECTEMPTY */  // admission counts the queue with the ops in flight
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  rvm_fifo #(
      .T    (held_t),
      .DEPTH(Held)
  ) u_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(finished && result_through.through),
      .push_ready(held_push_ready),
      .push_data ({result_through.wb_index, result_response}),
      .pop_valid (held_valid),
      .pop_ready (rsp_sent && pick_held),
      .pop_data  (held),
      /* verilator lint_off PINCONNECTEMPTY */  // the held slots count the queue from issue
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the two queues take turns when both have a response ready
  assign held_ready = held_valid && through_done[held.wb_index];
  assign pick_held  = held_ready && (!response_valid || prefer_held);
  assign rsp_valid  = response_valid || held_ready;
  assign rsp_sent   = rsp_valid && rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_held <= 1'b0;
    end else if (rsp_sent) begin
      prefer_held <= !pick_held;
    end
  end

  assign through_release = rsp_sent && pick_held;
  assign through_release_index = held.wb_index;
  assign rsp_write_error = pick_held && through_failed[held.wb_index];
  assign rsp_src = pick_held ? held.response.src : response.src;
  assign rsp_id = pick_held ? held.response.id : response.id;
  assign rsp_warp = pick_held ? held.response.warp : response.warp;
  assign rsp_old = pick_held ? held.response.old_value : response.old_value;
  assign rsp_poison = pick_held ? held.response.poison : response.poison;

`ifndef SYNTHESIS
  // ops presented in the five cycles before, the reach of the unit's forwarding
  logic            [Follow-1:0] presented;
  rvm_l2_amo_key_t              presented_key [Follow];
  logic                         presented_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) presented <= '0;
    else presented <= {presented[Follow-2:0], op_valid};
  end

  always_ff @(posedge clk) begin
    presented_key[0] <= op.key;
    for (int i = 1; i < Follow; i++) presented_key[i] <= presented_key[i-1];
  end

  always_comb begin
    presented_hit = 1'b0;
    for (int i = 0; i < Follow; i++) begin
      if (presented[i] && presented_key[i] == op.key) presented_hit = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op_read |-> presented_hit)
  else $error("rvm_l2_amo_path: op without an array read has no older op on its sector in reach");
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op_read |-> !op_through)
  else $error("rvm_l2_amo_path: system-shared atomic skipped its array read");
  assert property (@(posedge clk) disable iff (!rst_n)
      finished && !result_through.through |-> push_ready)
  else $error("rvm_l2_amo_path: atomic response queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      finished && result_through.through |-> held_push_ready)
  else $error("rvm_l2_amo_path: write-through response queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_sys |-> admit_sys_ok);
  assert property (@(posedge clk) disable iff (!rst_n)
      through_release |-> through_done[through_release_index])
  else $error("rvm_l2_amo_path: system-shared atomic answered before its write response");
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> $past(issue))
  else $error("rvm_l2_amo_path: dropped atomic was not issued the cycle before");
  assert property (@(posedge clk) disable iff (!rst_n) dropped_late |-> outstanding != '0)
  else $error("rvm_l2_amo_path: late drop of an atomic that holds no slot");
  assert property (@(posedge clk) disable iff (!rst_n) dropped_sys_late |-> held_count != '0)
  else $error("rvm_l2_amo_path: late drop of a system-shared atomic that holds no held slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      finished && result_through.through |-> held_count != '0)
  else $error("rvm_l2_amo_path: write-through result without a held slot");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> admit_ok);
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> through_push_ready)
  else $error("rvm_l2_amo_path: write-through tag queue overflow");

  // a waiting correction keeps its sector untouched until the lock table holds it
  logic fix_access;

  always_comb begin
    fix_access = 1'b0;
    for (int i = 0; i < Fixes; i++) begin
      if (fix_held[i] && access_valid && access_set == fix_held_set[i]
          && access_way == fix_held_way[i] && access_sectors[fix_held_sector[i]]) begin
        fix_access = 1'b1;
      end
    end
  end

  // the early set compares, and the held ways they give
  logic [CFG.l2_ways-1:0] direct_ways;

  always_comb begin
    direct_ways = '0;
    for (int i = 0; i < History; i++) begin
      if (recent[i] && recent_set[i] == lookup_set) direct_ways[recent_way[i]] = 1'b1;
    end
    for (int i = 0; i < Fixes; i++) begin
      if (fix_held[i] && fix_held_set[i] == lookup_set) direct_ways[fix_held_way[i]] = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_ways == direct_ways)
  else $error("rvm_l2_amo_path: held ways differ from the direct set compares");
  for (genvar i = 0; i < History; i++) begin : g_recent_match
    assert property (@(posedge clk) disable iff (!rst_n)
        recent[i] |-> recent_match[i] == (recent_set[i] == lookup_set))
    else $error("rvm_l2_amo_path: early set compare of an atomic differs from its set");
  end
  for (genvar i = 0; i < Fixes; i++) begin : g_fix_match
    assert property (@(posedge clk) disable iff (!rst_n)
        fix_held[i] |-> fix_match[i] == (fix_held_set[i] == lookup_set))
    else $error("rvm_l2_amo_path: early set compare of a waiting correction differs from its set");
  end

  assert property (@(posedge clk) disable iff (!rst_n) fix_push |-> !fix_held[fix_tail])
  else $error("rvm_l2_amo_path: waiting corrections overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !fix_access)
  else $error("rvm_l2_amo_path: array access to a sector whose correction waits for a lock");
  assert property (@(posedge clk) disable iff (!rst_n) fix_any |-> !issue)
  else $error("rvm_l2_amo_path: atomic issued while a correction waits for a lock");
`endif

endmodule
