module rvm_xbar_net
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG         = RVM_CFG_DEFAULT,
    parameter  type         flit_t      = rvm_req_flit_t,
    parameter  int unsigned NUM_IN      = 16,
    parameter  int unsigned NUM_OUT     = 16,
    parameter  int unsigned OUT_CREDITS = 0,
    localparam int unsigned OutW        = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic  [NUM_IN-1:0]           in_valid,
    input  flit_t                        in_flit  [NUM_IN],
    input  logic  [NUM_IN-1:0][OutW-1:0] in_dest,
    output logic  [NUM_IN-1:0]           in_credit,

    output logic  [NUM_OUT-1:0] out_valid,
    output flit_t               out_flit  [NUM_OUT],
    input  logic  [NUM_OUT-1:0] out_credit,

    output logic stall
);

  localparam int unsigned Depth = CFG.xbar_buf_depth;
  localparam int unsigned InW = (NUM_IN > 1) ? $clog2(NUM_IN) : 1;
  localparam int unsigned AgeW = $clog2(CFG.xbar_starve_limit);
  localparam int unsigned CreditW = (OUT_CREDITS > 0) ? $clog2(OUT_CREDITS + 1) : 1;

  logic  [ NUM_IN-1:0][Depth-1:0]            head_valid;
  logic  [ NUM_IN-1:0][Depth-1:0][ OutW-1:0] entry_dest;
  logic  [ NUM_IN-1:0][Depth-1:0][ AgeW-1:0] entry_age;
  logic  [ NUM_IN-1:0][Depth-1:0][Depth-1:0] entry_older;
  logic  [ NUM_IN-1:0]                       in_grant;
  logic  [ NUM_IN-1:0][Depth-1:0]            in_pop;
  flit_t                                     read_flit     [ NUM_IN];

  logic  [NUM_OUT-1:0]                       out_ready;
  logic  [NUM_OUT-1:0]                       out_grant;
  logic  [NUM_OUT-1:0][  InW-1:0]            out_source;

  // traversal pipeline, read then switch
  logic  [NUM_OUT-1:0]                       read_fire;
  logic  [NUM_OUT-1:0][  InW-1:0]            read_source;
  logic  [NUM_OUT-1:0]                       switch_fire;
  logic  [NUM_OUT-1:0][  InW-1:0]            switch_source;
  logic  [NUM_OUT-1:0]                       out_valid_q;
  flit_t                                     out_flit_q    [NUM_OUT];

  // input buffers
  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    rvm_xbar_voq #(
        .CFG    (CFG),
        .flit_t (flit_t),
        .NUM_OUT(NUM_OUT)
    ) u_voq (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_valid[i]),
        .in_flit    (in_flit[i]),
        .in_dest    (in_dest[i]),
        .in_credit  (in_credit[i]),
        .head_valid (head_valid[i]),
        .entry_dest (entry_dest[i]),
        .entry_age  (entry_age[i]),
        .entry_older(entry_older[i]),
        .pop_valid  (in_grant[i]),
        .pop        (in_pop[i]),
        .read_flit  (read_flit[i])
    );
  end

  rvm_xbar_alloc #(
      .CFG    (CFG),
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_OUT)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (head_valid),
      .entry_dest (entry_dest),
      .entry_age  (entry_age),
      .entry_older(entry_older),
      .out_ready  (out_ready),
      .in_grant   (in_grant),
      .in_pop     (in_pop),
      .out_grant  (out_grant),
      .out_source (out_source)
  );

  // output credits
  if (OUT_CREDITS > 0) begin : g_credit
    logic [NUM_OUT-1:0][CreditW-1:0] credit_count;

    for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_count[o] <= CreditW'(OUT_CREDITS);
        end else if (out_grant[o] != out_credit[o]) begin
          credit_count[o] <= out_grant[o] ? credit_count[o] - 1'b1 : credit_count[o] + 1'b1;
        end
      end

      assign out_ready[o] = credit_count[o] != '0;
    end
  end else begin : g_sink
    logic unused_out_credit;

    // outputs without ready always sink
    assign out_ready         = '1;
    assign unused_out_credit = |out_credit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fire     <= '0;
      read_source   <= '0;
      switch_fire   <= '0;
      switch_source <= '0;
      out_valid_q   <= '0;
    end else begin
      read_fire     <= out_grant;
      read_source   <= out_source;
      switch_fire   <= read_fire;
      switch_source <= read_source;
      out_valid_q   <= switch_fire;
    end
  end

  // switch, payload not reset
  for (genvar o = 0; o < NUM_OUT; o++) begin : g_switch
    always_ff @(posedge clk) begin
      if (switch_fire[o]) out_flit_q[o] <= read_flit[switch_source[o]];
    end

    assign out_flit[o] = out_flit_q[o];
  end

  assign out_valid = out_valid_q;

  // An input with a queue head that wins nothing this cycle. It is registered, because the grant
  // comes late in the cycle and the counters can take it one cycle later.
  logic stall_now;

  always_comb begin
    stall_now = 1'b0;
    for (int i = 0; i < NUM_IN; i++) stall_now = stall_now | (|head_valid[i] && !in_grant[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= 1'b0;
    else stall <= stall_now;
  end

`ifndef SYNTHESIS
  logic grants_match;

  assign grants_match = $countones(in_grant) == $countones(out_grant);

  assert property (@(posedge clk) disable iff (!rst_n) in_valid == '0 || !$isunknown(in_dest))
  else $error("rvm_xbar_net: unknown destination");
  assert property (@(posedge clk) disable iff (!rst_n) grants_match)
  else $error("rvm_xbar_net: input and output grants differ");

  if (OUT_CREDITS > 0) begin : g_credit_check
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
      assert property (@(posedge clk) disable iff (!rst_n)
          g_credit.credit_count[o] <= CreditW'(OUT_CREDITS))
      else $error("rvm_xbar_net: output credit count above its reset value");
      assert property (@(posedge clk) disable iff (!rst_n)
          out_credit[o] |-> g_credit.credit_count[o] != CreditW'(OUT_CREDITS))
      else $error("rvm_xbar_net: credit returned for no flit");
    end
  end
`endif

endmodule
