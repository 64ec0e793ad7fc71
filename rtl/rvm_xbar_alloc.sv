module rvm_xbar_alloc
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter  int unsigned NUM_IN  = 16,
    parameter  int unsigned NUM_OUT = 16,
    localparam int unsigned Depth   = CFG.xbar_buf_depth,
    localparam int unsigned AgeW    = $clog2(CFG.xbar_starve_limit)
) (
    input logic clk,
    input logic rst_n,

    input logic [ NUM_IN-1:0][  Depth-1:0]              entry_head,
    input logic [ NUM_IN-1:0][  Depth-1:0]              entry_second,
    input logic [ NUM_IN-1:0][  Depth-1:0][NUM_OUT-1:0] entry_dest,
    input logic [ NUM_IN-1:0][  Depth-1:0][  Depth-1:0] entry_older,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0]              head_valid,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0][   AgeW-1:0] head_age,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0]              second_valid,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0][   AgeW-1:0] second_age,
    input logic [NUM_OUT-1:0]                           out_ready,

    output logic [ NUM_IN-1:0]             grant_valid,
    output logic [ NUM_IN-1:0][ Depth-1:0] grant_entry,
    output logic [NUM_OUT-1:0][NUM_IN-1:0] grant_in,
    output logic                           stall
);

  // grant registers, written at the end of the allocation cycle
  logic [ NUM_IN-1:0]                        grant_valid_q;
  logic [ NUM_IN-1:0][  Depth-1:0]           grant_entry_q;
  logic [ NUM_IN-1:0][NUM_OUT-1:0]           grant_out_q;
  logic [NUM_OUT-1:0][ NUM_IN-1:0]           grant_in_q;
  logic [ NUM_IN-1:0]                        waiting_q;

  // candidate of each input for each output, the head or, behind a granted head, the second
  logic [ NUM_IN-1:0][NUM_OUT-1:0]           candidate_valid;
  logic [ NUM_IN-1:0][NUM_OUT-1:0][AgeW-1:0] candidate_age;
  logic [ NUM_IN-1:0][  Depth-1:0]           candidate_entry;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_candidate
    always_comb begin
      for (int o = 0; o < NUM_OUT; o++) begin
        candidate_valid[i][o] = grant_out_q[i][o] ? second_valid[i][o] : head_valid[i][o];
        candidate_age[i][o]   = grant_out_q[i][o] ? second_age[i][o] : head_age[i][o];
      end
      for (int e = 0; e < Depth; e++) begin
        candidate_entry[i][e] = (entry_head[i][e] && !grant_entry_q[i][e]) ||
            (entry_second[i][e] && |(entry_dest[i][e] & grant_out_q[i]));
      end
    end
  end

  // requests and age order at each output
  logic [NUM_OUT-1:0][NUM_IN-1:0]             request;
  logic [NUM_OUT-1:0][NUM_IN-1:0]             saturated;
  logic [NUM_OUT-1:0][NUM_IN-1:0][NUM_IN-1:0] older;

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        request[o][i]   = candidate_valid[i][o] && out_ready[o];
        saturated[o][i] = candidate_age[i][o] == '1;
        for (int j = 0; j < NUM_IN; j++) older[o][i][j] = candidate_age[i][o] > candidate_age[j][o];
      end
    end
  end

  // first iteration offers
  logic [NUM_OUT-1:0][NUM_IN-1:0] offer;
  logic [NUM_OUT-1:0][NUM_IN-1:0] second_request;
  logic [NUM_OUT-1:0][NUM_IN-1:0] second_offer_raw;
  logic [NUM_OUT-1:0]             accepted;
  logic [NUM_OUT-1:0]             offer_saturated;
  logic [ NUM_IN-1:0]             offered;

  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      offered[i] = 1'b0;
      for (int o = 0; o < NUM_OUT; o++) offered[i] = offered[i] || offer[o][i];
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      second_request[o]  = request[o] & ~offered;
      offer_saturated[o] = |(offer[o] & saturated[o]);
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_arb
    rvm_age_arb #(
        .N(NUM_IN)
    ) u_arb (
        .clk           (clk),
        .rst_n         (rst_n),
        .request       (request[o]),
        .second_request(second_request[o]),
        .older         (older[o]),
        .advance       (accepted[o]),
        .grant         (offer[o]),
        .second_grant  (second_offer_raw[o])
    );
  end

  // each input accepts the offer whose entry arrived first
  function automatic logic [Depth-1:0] accept_first(input logic [Depth-1:0] offers,
                                                    input logic [Depth-1:0][Depth-1:0] order);
    logic [Depth-1:0] chosen;
    for (int e = 0; e < Depth; e++) begin
      logic beaten;
      beaten = 1'b0;
      for (int f = 0; f < Depth; f++) beaten = beaten || (offers[f] && order[f][e]);
      chosen[e] = offers[e] && !beaten;
    end
    return chosen;
  endfunction

  logic [ NUM_IN-1:0][  Depth-1:0] first_accept;
  logic [ NUM_IN-1:0][NUM_OUT-1:0] first_out;
  logic [NUM_OUT-1:0][ NUM_IN-1:0] second_offer;
  logic [ NUM_IN-1:0][  Depth-1:0] second_accept;
  logic [ NUM_IN-1:0][NUM_OUT-1:0] second_out;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_first_accept
    logic [Depth-1:0] offer_entry;

    always_comb begin
      for (int e = 0; e < Depth; e++) begin
        logic hit;
        hit = 1'b0;
        for (int o = 0; o < NUM_OUT; o++) hit = hit || (entry_dest[i][e][o] && offer[o][i]);
        offer_entry[e] = candidate_entry[i][e] && hit;
      end
      first_accept[i] = accept_first(offer_entry, entry_older[i]);
      for (int o = 0; o < NUM_OUT; o++) begin
        first_out[i][o] = 1'b0;
        for (int e = 0; e < Depth; e++) begin
          first_out[i][o] = first_out[i][o] || (first_accept[i][e] && entry_dest[i][e][o]);
        end
      end
    end
  end

  // An output whose declined first offer went to a saturated head sits out the second
  // iteration, so that a grant that moves no pointer never passes that head.
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      accepted[o] = 1'b0;
      for (int i = 0; i < NUM_IN; i++) accepted[o] = accepted[o] || first_out[i][o];
      second_offer[o] = (accepted[o] || offer_saturated[o]) ? '0 : second_offer_raw[o];
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_second_accept
    logic [Depth-1:0] offer_entry;

    always_comb begin
      for (int e = 0; e < Depth; e++) begin
        logic hit;
        hit = 1'b0;
        for (int o = 0; o < NUM_OUT; o++) hit = hit || (entry_dest[i][e][o] && second_offer[o][i]);
        offer_entry[e] = candidate_entry[i][e] && hit;
      end
      second_accept[i] = accept_first(offer_entry, entry_older[i]);
      for (int o = 0; o < NUM_OUT; o++) begin
        second_out[i][o] = 1'b0;
        for (int e = 0; e < Depth; e++) begin
          second_out[i][o] = second_out[i][o] || (second_accept[i][e] && entry_dest[i][e][o]);
        end
      end
    end
  end

  // grant registers
  logic [NUM_IN-1:0] candidate_any;

  always_comb begin
    for (int i = 0; i < NUM_IN; i++) candidate_any[i] = |candidate_entry[i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= '0;
      grant_entry_q <= '0;
      grant_out_q   <= '0;
      grant_in_q    <= '0;
      waiting_q     <= '0;
    end else begin
      for (int i = 0; i < NUM_IN; i++) begin
        grant_valid_q[i] <= |(first_accept[i] | second_accept[i]);
        grant_entry_q[i] <= first_accept[i] | second_accept[i];
        grant_out_q[i]   <= first_out[i] | second_out[i];
        for (int o = 0; o < NUM_OUT; o++) grant_in_q[o][i] <= first_out[i][o] || second_out[i][o];
      end
      waiting_q <= candidate_any;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant_entry = grant_entry_q;
  assign grant_in    = grant_in_q;

  // an input that had a candidate in the cycle before and was not granted
  assign stall       = |(waiting_q & ~grant_valid_q);

`ifndef SYNTHESIS
  logic [ NUM_IN-1:0] in_ok;
  logic [NUM_OUT-1:0] out_ok;
  logic [NUM_OUT-1:0] sit_out_ok;

  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      logic [NUM_OUT-1:0] seen;
      logic [NUM_OUT-1:0] granted_dest;
      granted_dest = '0;
      for (int e = 0; e < Depth; e++) begin
        if (grant_entry_q[i][e]) granted_dest = granted_dest | entry_dest[i][e];
      end
      for (int o = 0; o < NUM_OUT; o++) seen[o] = grant_in_q[o][i];
      in_ok[i] = $onehot0(grant_entry_q[i]) && grant_valid_q[i] == (grant_entry_q[i] != '0);
      in_ok[i] = in_ok[i] && seen == grant_out_q[i] && granted_dest == grant_out_q[i];
      in_ok[i] = in_ok[i] && (grant_entry_q[i] & ~entry_head[i]) == '0;
      in_ok[i] = in_ok[i] && (first_accept[i] == '0 || second_accept[i] == '0);
      in_ok[i] = in_ok[i] && $onehot0(first_accept[i] | second_accept[i]);
      in_ok[i] = in_ok[i] && (!offered[i] || first_accept[i] != '0);
      in_ok[i] = in_ok[i] && ((first_accept[i] | second_accept[i]) & ~candidate_entry[i]) == '0;
      in_ok[i] = in_ok[i] && ((first_accept[i] | second_accept[i]) & grant_entry_q[i]) == '0;
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      logic [NUM_IN-1:0] first_in;
      logic [NUM_IN-1:0] second_in;
      for (int i = 0; i < NUM_IN; i++) begin
        first_in[i]  = first_out[i][o];
        second_in[i] = second_out[i][o];
      end
      out_ok[o] = $onehot0(grant_in_q[o]) && $onehot0(first_in | second_in) &&
          (first_in == '0 || second_in == '0) && (first_in & ~offer[o]) == '0 &&
          (second_in & ~second_offer[o]) == '0 && ((first_in | second_in) == '0 || out_ready[o]);
      sit_out_ok[o] = !(offer_saturated[o] && !accepted[o]) || second_in == '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &in_ok)
  else $error("rvm_xbar_alloc: input grant not one of its candidates or granted twice");
  assert property (@(posedge clk) disable iff (!rst_n) &out_ok)
  else $error("rvm_xbar_alloc: output granted twice, without an offer or without credit");
  assert property (@(posedge clk) disable iff (!rst_n) &sit_out_ok)
  else $error("rvm_xbar_alloc: second grant after a declined saturated offer");
  assert property (@(posedge clk) disable iff (!rst_n) (offered & ~candidate_any) == '0)
  else $error("rvm_xbar_alloc: offer to an input without a candidate");
`endif

endmodule
