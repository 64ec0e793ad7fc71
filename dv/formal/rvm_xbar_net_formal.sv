module rvm_xbar_net_formal
  import rvm_pkg::*;
#(
    parameter  int unsigned NUM_IN       = 2,
    parameter  int unsigned NUM_OUT      = 4,
    parameter  int unsigned DEPTH        = 2,
    parameter  int unsigned OUT_CREDITS  = 0,
    parameter  int unsigned STARVE_LIMIT = 4,
    parameter  int unsigned CHECK        = 0,
    localparam int unsigned InW          = (NUM_IN > 1) ? $clog2(NUM_IN) : 1,
    localparam int unsigned OutW         = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [NUM_IN-1:0]           send,
    input logic [NUM_IN-1:0][OutW-1:0] send_dest,
    input logic [NUM_OUT-1:0]          release_credit,
    input logic                        pick,
    input logic [InW-1:0]              watched_source,
    input logic [OutW-1:0]             watched_dest
);

  // stated starvation bound of a queue head, in cycles without a grant
  localparam int unsigned AgeMax = (1 << $clog2(STARVE_LIMIT)) - 1;
  localparam int unsigned Bound = AgeMax + DEPTH * NUM_IN;
  localparam int unsigned Latency = 4;
  localparam int unsigned CountW = $clog2(DEPTH + 8) + 1;
  localparam int unsigned WaitW = $clog2(Bound + 2);
  localparam int unsigned SinkW = (OUT_CREDITS > 0) ? $clog2(OUT_CREDITS + 1) + 1 : 1;

  function automatic rvm_cfg_t formal_cfg();
    rvm_cfg_t cfg;
    cfg                   = RVM_CFG_SMALL;
    cfg.xbar_buf_depth    = DEPTH;
    cfg.xbar_starve_limit = STARVE_LIMIT;
    return cfg;
  endfunction

  localparam rvm_cfg_t Cfg = formal_cfg();

  // source index and the two token tags
  typedef struct packed {
    logic [InW-1:0] source;
    logic [1:0]     mark;
  } flit_t;

  logic  [ NUM_IN-1:0]           in_valid;
  flit_t                         in_flit   [ NUM_IN];
  logic  [ NUM_IN-1:0][OutW-1:0] in_dest;
  logic  [ NUM_IN-1:0]           in_credit;
  logic  [NUM_OUT-1:0]           out_valid;
  flit_t                         out_flit  [NUM_OUT];
  logic  [NUM_OUT-1:0]           out_credit;
  logic                          stall;

  rvm_xbar_net #(
      .CFG        (Cfg),
      .flit_t     (flit_t),
      .NUM_IN     (NUM_IN),
      .NUM_OUT    (NUM_OUT),
      .OUT_CREDITS(OUT_CREDITS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_flit   (in_flit),
      .in_dest   (in_dest),
      .in_credit (in_credit),
      .out_valid (out_valid),
      .out_flit  (out_flit),
      .out_credit(out_credit),
      .stall     (stall)
  );

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // watched source and destination taken in reset
  logic [InW-1:0]  source;
  logic [OutW-1:0] dest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source <= (int'(watched_source) < NUM_IN) ? watched_source : '0;
      dest   <= (int'(watched_dest) < NUM_OUT) ? watched_dest : '0;
    end
  end

  // sources send only with a credit
  logic [NUM_IN-1:0][CountW-1:0] credits;
  logic [NUM_IN-1:0][CountW-1:0] undelivered;
  logic [NUM_IN-1:0][CountW-1:0] delivered_now;
  logic                          pair_in;
  logic                          take;
  logic                          take_second;
  logic                          tracked;
  logic                          tracked_done;
  logic                          second;
  logic                          second_done;

  // two tokens of the watched pair, the second sent after the first
  assign pair_in     = in_valid[source] && in_dest[source] == dest;
  assign take        = pick && pair_in && !tracked && !tracked_done;
  assign take_second = pick && pair_in && (tracked || tracked_done) && !second && !second_done;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_source
    assign in_valid[i]       = send[i] && credits[i] != '0;
    assign in_dest[i]        = send_dest[i];
    assign in_flit[i].source = InW'(i);
    assign in_flit[i].mark   = (source == InW'(i)) ? {take_second, take} : 2'b00;

    always_comb begin
      delivered_now[i] = '0;
      for (int o = 0; o < NUM_OUT; o++) begin
        if (out_valid[o] && out_flit[o].source == InW'(i)) delivered_now[i] = delivered_now[i] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits[i]     <= CountW'(DEPTH);
        undelivered[i] <= '0;
      end else begin
        credits[i]     <= credits[i] - CountW'(in_valid[i]) + CountW'(in_credit[i]);
        undelivered[i] <= undelivered[i] + CountW'(in_valid[i]) - delivered_now[i];
      end
    end
  end

  // slices hold a flit until they return its credit
  logic [NUM_OUT-1:0][SinkW-1:0] held;

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_sink
    if (OUT_CREDITS > 0) begin : g_credit
      assign out_credit[o] = release_credit[o] && held[o] != '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) held[o] <= '0;
        else held[o] <= held[o] + SinkW'(out_valid[o]) - SinkW'(out_credit[o]);
      end
    end else begin : g_free
      assign out_credit[o] = 1'b0;
      assign held[o]       = '0;
    end
  end

  // flits of the watched pair in flight, and those ahead of the first token
  logic [CountW-1:0] pair_undelivered;
  logic [CountW-1:0] ahead;
  logic              pair_out;
  logic [       1:0] mark_out;
  logic [       1:0] mark_stray;
  logic [       2:0] since_take;
  logic              at_head;
  logic [ WaitW-1:0] waited;

  assign pair_out = out_valid[dest] && out_flit[dest].source == source;

  always_comb begin
    mark_out   = '0;
    mark_stray = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      if (out_valid[o]) mark_out = mark_out | out_flit[o].mark;
      if (out_valid[o] && o != int'(dest)) mark_stray = mark_stray | out_flit[o].mark;
    end
  end

  assign at_head = tracked && ahead == '0 && since_take >= 3'(Latency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_undelivered <= '0;
      tracked          <= 1'b0;
      tracked_done     <= 1'b0;
      second           <= 1'b0;
      second_done      <= 1'b0;
      ahead            <= '0;
      since_take       <= '0;
      waited           <= '0;
    end else begin
      pair_undelivered <= pair_undelivered + CountW'(pair_in) - CountW'(pair_out);
      if (take_second) second <= 1'b1;
      if (mark_out[1]) begin
        second      <= 1'b0;
        second_done <= 1'b1;
      end
      if (take) begin
        tracked    <= 1'b1;
        ahead      <= pair_undelivered - CountW'(pair_out);
        since_take <= '0;
        waited     <= '0;
      end else if (tracked) begin
        if (since_take != '1) since_take <= since_take + 1'b1;
        if (mark_out[0]) begin
          tracked      <= 1'b0;
          tracked_done <= 1'b1;
        end else if (pair_out && ahead != '0) begin
          ahead <= ahead - 1'b1;
        end
        if (at_head && !mark_out[0] && waited != '1) waited <= waited + 1'b1;
      end
    end
  end


  // Queue, pipeline and credit state of the network, stated as invariants so that induction
  // closes in a few steps. They name the unit's own registers, so they must follow the RTL.
  localparam int unsigned EntryW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [NUM_IN-1:0]  queue_ok;
  logic [NUM_IN-1:0]  count_ok;
  logic [NUM_OUT-1:0] out_count_ok;
  logic               alloc_ok;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_queue
    logic [DEPTH-1:0]                     valid;
    logic [DEPTH-1:0]                     is_head;
    logic [DEPTH-1:0]                     is_second;
    logic [DEPTH-1:0]                     has_next;
    logic [DEPTH-1:0][EntryW-1:0]         next_entry;
    logic [DEPTH-1:0][OutW-1:0]           entry_dest;
    logic [DEPTH-1:0][NUM_OUT-1:0]        dest_onehot;
    logic [DEPTH-1:0][DEPTH-1:0]          older;
    logic [NUM_OUT-1:0]                   busy;
    logic [NUM_OUT-1:0][EntryW-1:0]       tail;
    logic [NUM_OUT-1:0]                   queue_head;
    logic [NUM_OUT-1:0]                   queue_second;
    logic                                 grant_valid;
    logic [DEPTH-1:0]                     grant_entry;
    logic [NUM_OUT-1:0]                   grant_out;
    logic                                 credit_q;
    logic [DEPTH-1:0]                     linked;
    logic [DEPTH-1:0]                     behind_head;
    flit_t                                stored;
    flit_t                                memory     [DEPTH];
    int unsigned                          held_now;
    int unsigned                          reading;
    int unsigned                          switching;
    int unsigned                          leaving;

    assign valid        = u_dut.g_in[i].u_voq.valid;
    assign is_head      = u_dut.g_in[i].u_voq.is_head;
    assign is_second    = u_dut.g_in[i].u_voq.is_second;
    assign has_next     = u_dut.g_in[i].u_voq.has_next;
    assign next_entry   = u_dut.g_in[i].u_voq.next_entry;
    assign entry_dest   = u_dut.g_in[i].u_voq.dest;
    assign dest_onehot  = u_dut.g_in[i].u_voq.dest_onehot;
    assign older        = u_dut.g_in[i].u_voq.older;
    assign busy         = u_dut.g_in[i].u_voq.voq_busy;
    assign tail         = u_dut.g_in[i].u_voq.voq_tail;
    assign queue_head   = u_dut.g_in[i].u_voq.queue_head;
    assign queue_second = u_dut.g_in[i].u_voq.queue_second;
    assign grant_valid  = u_dut.u_alloc.grant_valid_q[i];
    assign grant_entry  = u_dut.u_alloc.grant_entry_q[i];
    assign grant_out    = u_dut.u_alloc.grant_out_q[i];
    assign credit_q     = u_dut.g_in[i].u_voq.credit_q;
    assign stored       = flit_t'(u_dut.g_in[i].u_voq.u_buffer.g_model.stored);

    for (genvar e = 0; e < DEPTH; e++) begin : g_row
      assign memory[e] = flit_t'(u_dut.g_in[i].u_voq.u_buffer.memory[e]);
    end

    // entries that another entry links to, and those linked from a head
    always_comb begin
      linked      = '0;
      behind_head = '0;
      for (int f = 0; f < DEPTH; f++) begin
        if (valid[f] && has_next[f]) linked[next_entry[f]] = 1'b1;
        if (valid[f] && has_next[f] && is_head[f]) behind_head[next_entry[f]] = 1'b1;
      end
    end

    always_comb begin
      queue_ok[i] = (is_head & ~valid) == '0 && (is_second & ~valid) == '0
          && (is_head & is_second) == '0 && is_second == behind_head;
      if (credit_q && stored.source != InW'(i)) queue_ok[i] = 1'b0;

      // the grant register names one head, its output and nothing else
      if ((grant_entry & (grant_entry - 1'b1)) != '0 || grant_valid != (grant_entry != '0)
          || (grant_entry & ~is_head) != '0) begin
        queue_ok[i] = 1'b0;
      end
      for (int o = 0; o < NUM_OUT; o++) begin
        if (u_dut.u_alloc.grant_in_q[o][i] != grant_out[o]) queue_ok[i] = 1'b0;
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (grant_entry[e] && grant_out != dest_onehot[e]) queue_ok[i] = 1'b0;
      end
      if (!grant_valid && grant_out != '0) queue_ok[i] = 1'b0;

      for (int e = 0; e < DEPTH; e++) begin
        if (valid[e] && memory[e].source != InW'(i)) queue_ok[i] = 1'b0;
        if (valid[e] && dest_onehot[e] != (NUM_OUT'(1) << entry_dest[e])) queue_ok[i] = 1'b0;
        if (older[e][e]) queue_ok[i] = 1'b0;
        for (int f = 0; f < DEPTH; f++) begin
          if (e != f && valid[e] && valid[f] && older[e][f] == older[f][e]) queue_ok[i] = 1'b0;
        end
        if (valid[e] && has_next[e] && (int'(next_entry[e]) == e || !valid[next_entry[e]]
            || is_head[next_entry[e]] || entry_dest[next_entry[e]] != entry_dest[e]
            || !older[e][next_entry[e]])) begin
          queue_ok[i] = 1'b0;
        end
        if (valid[e] && !busy[entry_dest[e]]) queue_ok[i] = 1'b0;
        if (valid[e] && !is_head[e] && !linked[e]) queue_ok[i] = 1'b0;
        for (int f = 0; f < DEPTH; f++) begin
          if (e != f && valid[e] && valid[f] && is_head[f] && entry_dest[e] == entry_dest[f]
              && (!older[f][e] || is_head[e])) begin
            queue_ok[i] = 1'b0;
          end
        end
      end
      for (int d = 0; d < NUM_OUT; d++) begin
        logic second_here;
        second_here = 1'b0;
        for (int e = 0; e < DEPTH; e++) begin
          if (is_second[e] && entry_dest[e] == OutW'(d)) second_here = 1'b1;
        end
        if (busy[d] && (!valid[tail[d]] || has_next[tail[d]] || entry_dest[tail[d]] != OutW'(d))) begin
          queue_ok[i] = 1'b0;
        end
        if (queue_head[d] != busy[d] || queue_second[d] != second_here) queue_ok[i] = 1'b0;
      end
    end

    // every flit of the source is in its buffer, read, switched or at an output
    always_comb begin
      held_now  = 0;
      reading   = 0;
      switching = 0;
      leaving   = 0;
      for (int e = 0; e < DEPTH; e++) held_now += int'(valid[e]);
      for (int o = 0; o < NUM_OUT; o++) begin
        if (u_dut.u_alloc.grant_in_q[o][i]) reading++;
        if (u_dut.select_in[o][i]) switching++;
        if (u_dut.out_valid_q[o] && out_flit[o].source == InW'(i)) leaving++;
      end
      count_ok[i] = int'(credits[i]) + held_now + int'(credit_q) == DEPTH
          && int'(undelivered[i]) == held_now + switching + leaving
          && reading == int'(grant_valid) && switching == int'(credit_q);
    end
  end

  // Each token is in exactly one place while it is tracked: a buffer row of the watched source,
  // the switch stage or an output. The first is ahead of the second, and only the watched pair
  // carries marks.
  logic [NUM_IN-1:0][1:0][CountW-1:0] row_marks;
  logic [NUM_IN-1:0][1:0]             switch_marks;
  logic [NUM_IN-1:0]                  marks_placed;
  logic [NUM_IN-1:0]                  marks_ordered;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_marks
    always_comb begin
      marks_placed[i]  = 1'b1;
      marks_ordered[i] = 1'b1;
      for (int b = 0; b < 2; b++) begin
        row_marks[i][b]    = '0;
        switch_marks[i][b] = g_queue[i].credit_q && g_queue[i].stored.mark[b];
        for (int e = 0; e < DEPTH; e++) begin
          if (g_queue[i].valid[e] && g_queue[i].memory[e].mark[b]) begin
            row_marks[i][b] = row_marks[i][b] + 1'b1;
            if (InW'(i) != source || g_queue[i].entry_dest[e] != dest) marks_placed[i] = 1'b0;
          end
        end
        if (switch_marks[i][b]) begin
          if (InW'(i) != source) marks_placed[i] = 1'b0;
          for (int o = 0; o < NUM_OUT; o++) begin
            if (u_dut.select_in[o][i] && OutW'(o) != dest) marks_placed[i] = 1'b0;
          end
        end
      end
      for (int e = 0; e < DEPTH; e++) begin
        for (int f = 0; f < DEPTH; f++) begin
          if (g_queue[i].valid[e] && g_queue[i].memory[e].mark[0] && g_queue[i].valid[f]
              && g_queue[i].memory[f].mark[1] && (e == f || !g_queue[i].older[e][f])) begin
            marks_ordered[i] = 1'b0;
          end
        end
      end
    end
  end

  logic [1:0] token_ok;
  logic [1:0][CountW-1:0] in_row;
  logic [1:0][CountW-1:0] in_switch;
  logic [1:0][CountW-1:0] at_out;
  logic order_ok;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      in_row[b]    = '0;
      in_switch[b] = '0;
      at_out[b]    = '0;
      token_ok[b]  = &marks_placed;
      for (int i = 0; i < NUM_IN; i++) begin
        in_row[b]    = in_row[b] + row_marks[i][b];
        in_switch[b] = in_switch[b] + CountW'(switch_marks[i][b]);
      end
      for (int o = 0; o < NUM_OUT; o++) begin
        if (u_dut.out_valid_q[o] && out_flit[o].mark[b]) begin
          at_out[b] = at_out[b] + 1'b1;
          if (OutW'(o) != dest || out_flit[o].source != source) token_ok[b] = 1'b0;
        end
      end
      if (in_row[b] + in_switch[b] + at_out[b] != CountW'((b == 0) ? tracked : second)) token_ok[b] = 1'b0;
    end
    order_ok = (!second || tracked || tracked_done) && &marks_ordered;
    if (second && tracked && (at_out[1] != '0 || (in_switch[1] != '0 && at_out[0] == '0))) order_ok = 1'b0;
  end

  // Credits of each output: held by the slice, in the switch or output stage, or still counted.
  // A grant of the cycle before is not yet taken from the count, which still covers it.
  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_count
    if (OUT_CREDITS > 0) begin : g_credit
      logic [SinkW:0] count;

      assign count = (SinkW + 1)'(u_dut.g_credit.credit_count[o]);
      assign out_count_ok[o] = int'(held[o]) + int'(count)
          + int'(u_dut.select_in[o] != '0) + int'(u_dut.out_valid_q[o]) == OUT_CREDITS
          && (u_dut.u_alloc.grant_in_q[o] == '0 || count != '0)
          && u_dut.g_credit.credit_ge1[o] == (count >= 1)
          && u_dut.g_credit.credit_ge2[o] == (count >= 2);
    end else begin : g_free
      assign out_count_ok[o] = 1'b1;
    end
  end

  // one input at most behind each output grant and select
  always_comb begin
    alloc_ok = 1'b1;
    for (int o = 0; o < NUM_OUT; o++) begin
      if ((u_dut.u_alloc.grant_in_q[o] & (u_dut.u_alloc.grant_in_q[o] - 1'b1)) != '0
          || (u_dut.select_in[o] & (u_dut.select_in[o] - 1'b1)) != '0) begin
        alloc_ok = 1'b0;
      end
    end
  end

  // one-expression forms of the checks
  logic [NUM_IN-1:0] credit_ok;
  logic [NUM_IN-1:0] drain_ok;
  logic [NUM_OUT-1:0] sink_ok;
  logic first_ok;
  logic second_ok;

  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      credit_ok[i] = credits[i] <= CountW'(DEPTH);
      drain_ok[i]  = (CountW'(DEPTH) - credits[i]) <= undelivered[i]
          && delivered_now[i] <= undelivered[i];
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      sink_ok[o] = OUT_CREDITS == 0 || !out_valid[o] || held[o] < SinkW'(OUT_CREDITS);
    end
  end

  // a token leaves once, at its own output and from its source, the second after the first
  assign first_ok  = !mark_out[0] || (tracked && !mark_stray[0] && out_flit[dest].source == source);
  assign second_ok = !mark_out[1] ||
      (second && tracked_done && !mark_stray[1] && out_flit[dest].source == source);

`ifdef FORMAL
  // CHECK picks one group per proof run, 0 keeps all of them
  if (CHECK == 0 || CHECK == 1) begin : g_order
    assert property (@(posedge clk) !rst_n || &queue_ok);
    assert property (@(posedge clk) !rst_n || &count_ok);
    assert property (@(posedge clk) !rst_n || alloc_ok);
    assert property (@(posedge clk) !rst_n || &token_ok);
    assert property (@(posedge clk) !rst_n || order_ok);
    assert property (@(posedge clk) !rst_n || first_ok);
    assert property (@(posedge clk) !rst_n || second_ok);
  end

  if (CHECK == 0 || CHECK == 2) begin : g_credit
    assert property (@(posedge clk) !rst_n || &queue_ok);
    assert property (@(posedge clk) !rst_n || &count_ok);
    assert property (@(posedge clk) !rst_n || &out_count_ok);
    assert property (@(posedge clk) !rst_n || alloc_ok);
    assert property (@(posedge clk) !rst_n || &credit_ok);
    assert property (@(posedge clk) !rst_n || &drain_ok);
    assert property (@(posedge clk) !rst_n || &sink_ok);
  end

  // starvation bound, only where every output always sinks
  if (OUT_CREDITS == 0 && (CHECK == 0 || CHECK == 3)) begin : g_bound
    assert property (@(posedge clk) !rst_n || waited <= WaitW'(Bound));
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) mark_out[0] |-> first_ok);
  assert property (@(posedge clk) disable iff (!rst_n) mark_out[1] |-> second_ok);
  assert property (@(posedge clk) disable iff (!rst_n) |in_credit |-> &credit_ok);
  assert property (@(posedge clk) disable iff (!rst_n) &drain_ok);
  assert property (@(posedge clk) disable iff (!rst_n) &queue_ok && &count_ok && alloc_ok);
  assert property (@(posedge clk) disable iff (!rst_n) &out_count_ok);
  assert property (@(posedge clk) disable iff (!rst_n) &token_ok && order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) |out_valid |-> &sink_ok);
  if (OUT_CREDITS == 0) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n)
        at_head && !mark_out[0] |-> ##[1:Bound] mark_out[0]);
  end
`endif

endmodule
