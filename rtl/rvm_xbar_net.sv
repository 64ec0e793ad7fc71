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
  localparam int unsigned AgeW = $clog2(CFG.xbar_starve_limit);
  localparam int unsigned CreditW = (OUT_CREDITS > 0) ? $clog2(OUT_CREDITS + 1) : 1;
  localparam int unsigned FlitW = $bits(flit_t);

  logic  [ NUM_IN-1:0][  Depth-1:0]              entry_head;
  logic  [ NUM_IN-1:0][  Depth-1:0]              entry_second;
  logic  [ NUM_IN-1:0][  Depth-1:0][NUM_OUT-1:0] entry_dest;
  logic  [ NUM_IN-1:0][  Depth-1:0][  Depth-1:0] entry_older;
  logic  [ NUM_IN-1:0][NUM_OUT-1:0]              head_valid;
  logic  [ NUM_IN-1:0][NUM_OUT-1:0][   AgeW-1:0] head_age;
  logic  [ NUM_IN-1:0][NUM_OUT-1:0]              second_valid;
  logic  [ NUM_IN-1:0][NUM_OUT-1:0][   AgeW-1:0] second_age;
  logic  [ NUM_IN-1:0]                           grant_valid;
  logic  [ NUM_IN-1:0][  Depth-1:0]              grant_entry;
  logic  [NUM_OUT-1:0][ NUM_IN-1:0]              grant_in;
  logic  [NUM_OUT-1:0]                           grant_in_valid;
  logic  [NUM_OUT-1:0]                           out_ready;
  flit_t                                         read_flit      [NUM_IN];

  // input buffers
  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    rvm_xbar_voq #(
        .CFG    (CFG),
        .flit_t (flit_t),
        .NUM_OUT(NUM_OUT)
    ) u_voq (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid[i]),
        .in_flit     (in_flit[i]),
        .in_dest     (in_dest[i]),
        .in_credit   (in_credit[i]),
        .entry_head  (entry_head[i]),
        .entry_second(entry_second[i]),
        .entry_dest  (entry_dest[i]),
        .entry_older (entry_older[i]),
        .head_valid  (head_valid[i]),
        .head_age    (head_age[i]),
        .second_valid(second_valid[i]),
        .second_age  (second_age[i]),
        .pop_valid   (grant_valid[i]),
        .pop         (grant_entry[i]),
        .read_flit   (read_flit[i])
    );
  end

  rvm_xbar_alloc #(
      .CFG    (CFG),
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_OUT)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .entry_head  (entry_head),
      .entry_second(entry_second),
      .entry_dest  (entry_dest),
      .entry_older (entry_older),
      .head_valid  (head_valid),
      .head_age    (head_age),
      .second_valid(second_valid),
      .second_age  (second_age),
      .out_ready   (out_ready),
      .grant_valid (grant_valid),
      .grant_entry (grant_entry),
      .grant_in    (grant_in),
      .stall       (stall)
  );

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) grant_in_valid[o] = |grant_in[o];
  end

  // output credits, less the one a grant of the cycle before has spent
  if (OUT_CREDITS > 0) begin : g_credit
    logic [NUM_OUT-1:0][CreditW-1:0] credit_count;
    logic [NUM_OUT-1:0][CreditW-1:0] credit_next;
    logic [NUM_OUT-1:0]              credit_ge1;
    logic [NUM_OUT-1:0]              credit_ge2;

    always_comb begin
      for (int o = 0; o < NUM_OUT; o++) begin
        credit_next[o] = credit_count[o] - CreditW'(grant_in_valid[o]) + CreditW'(out_credit[o]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_count <= {NUM_OUT{CreditW'(OUT_CREDITS)}};
        credit_ge1   <= '1;
        credit_ge2   <= (OUT_CREDITS >= 2) ? '1 : '0;
      end else begin
        for (int o = 0; o < NUM_OUT; o++) begin
          credit_count[o] <= credit_next[o];
          credit_ge1[o]   <= credit_next[o] >= CreditW'(1);
          credit_ge2[o]   <= credit_next[o] >= CreditW'(2);
        end
      end
    end

    assign out_ready = credit_ge2 | (credit_ge1 & ~grant_in_valid);
  end else begin : g_sink
    logic unused_out_credit;

    // outputs without ready always sink
    assign out_ready         = '1;
    assign unused_out_credit = |out_credit;
  end

  // select register, the grant of the cycle before
  logic [NUM_OUT-1:0][NUM_IN-1:0] select_in;
  logic [NUM_OUT-1:0]             out_valid_q;
  logic [NUM_OUT-1:0][ FlitW-1:0] out_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_in   <= '0;
      out_valid_q <= '0;
    end else begin
      select_in <= grant_in;
      for (int o = 0; o < NUM_OUT; o++) out_valid_q[o] <= |select_in[o];
    end
  end

  // one-hot and-or switch, payload not reset
  for (genvar o = 0; o < NUM_OUT; o++) begin : g_switch
    logic [FlitW-1:0] switched;

    always_comb begin
      switched = '0;
      for (int i = 0; i < NUM_IN; i++) begin
        switched = switched | ({FlitW{select_in[o][i]}} & FlitW'(read_flit[i]));
      end
    end

    always_ff @(posedge clk) out_data_q[o] <= switched;

    assign out_flit[o] = flit_t'(out_data_q[o]);
  end

  assign out_valid = out_valid_q;

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0]              select_ok;
  logic [        1:0][NUM_OUT-1:0] grant_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_history <= '0;
    else grant_history <= {grant_history[0], grant_in_valid};
  end

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      select_ok[o] = $onehot0(select_in[o]) && $onehot0(grant_in[o]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_valid == '0 || !$isunknown(in_dest))
  else $error("rvm_xbar_net: unknown destination");
  assert property (@(posedge clk) disable iff (!rst_n) &select_ok)
  else $error("rvm_xbar_net: output select or grant of more than one input");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q == grant_history[1])
  else $error("rvm_xbar_net: output valid is not the grant of two cycles before");

  if (OUT_CREDITS > 0) begin : g_credit_check
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
      assert property (@(posedge clk) disable iff (!rst_n)
          g_credit.credit_count[o] <= CreditW'(OUT_CREDITS))
      else $error("rvm_xbar_net: output credit count above its reset value");
      assert property (@(posedge clk) disable iff (!rst_n)
          out_credit[o] |-> g_credit.credit_count[o] != CreditW'(OUT_CREDITS))
      else $error("rvm_xbar_net: credit returned for no flit");
      assert property (@(posedge clk) disable iff (!rst_n)
          grant_in_valid[o] |-> g_credit.credit_count[o] != '0)
      else $error("rvm_xbar_net: grant spent a credit the output did not hold");
      assert property (@(posedge clk) disable iff (!rst_n)
          g_credit.credit_ge1[o] == (g_credit.credit_count[o] >= CreditW'(1)) &&
          g_credit.credit_ge2[o] == (g_credit.credit_count[o] >= CreditW'(2)))
      else $error("rvm_xbar_net: credit flags differ from the count");
    end
  end
`endif

endmodule
