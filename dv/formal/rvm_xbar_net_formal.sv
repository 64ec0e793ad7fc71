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
  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end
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
    assert property (@(posedge clk) !rst_n || first_ok);
    assert property (@(posedge clk) !rst_n || second_ok);
  end

  if (CHECK == 0 || CHECK == 2) begin : g_credit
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
  assert property (@(posedge clk) disable iff (!rst_n) |out_valid |-> &sink_ok);
  if (OUT_CREDITS == 0) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n)
        at_head && !mark_out[0] |-> ##[1:Bound] mark_out[0]);
  end
`endif

endmodule
