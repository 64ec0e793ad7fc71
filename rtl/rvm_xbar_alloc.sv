module rvm_xbar_alloc
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter  int unsigned NUM_IN  = 16,
    parameter  int unsigned NUM_OUT = 16,
    localparam int unsigned Depth   = CFG.xbar_buf_depth,
    localparam int unsigned EntryW  = $clog2(Depth),
    localparam int unsigned InW     = (NUM_IN > 1) ? $clog2(NUM_IN) : 1,
    localparam int unsigned OutW    = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1,
    localparam int unsigned AgeW    = $clog2(CFG.xbar_starve_limit)
) (
    input logic clk,
    input logic rst_n,

    input logic [ NUM_IN-1:0][Depth-1:0]            head_valid,
    input logic [ NUM_IN-1:0][Depth-1:0][ OutW-1:0] entry_dest,
    input logic [ NUM_IN-1:0][Depth-1:0][ AgeW-1:0] entry_age,
    input logic [ NUM_IN-1:0][Depth-1:0][Depth-1:0] entry_older,
    input logic [NUM_OUT-1:0]                       out_ready,

    output logic [ NUM_IN-1:0]             in_grant,
    output logic [ NUM_IN-1:0][EntryW-1:0] in_entry,
    output logic [NUM_OUT-1:0]             out_grant,
    output logic [NUM_OUT-1:0][   InW-1:0] out_source
);

  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic [OutW-1:0]   dest;
    logic [AgeW-1:0]   age;
  } proposal_t;

  // oldest eligible head of one input, by arrival order
  function automatic proposal_t propose(
      input logic [Depth-1:0] eligible, input logic [Depth-1:0][OutW-1:0] dest,
      input logic [Depth-1:0][AgeW-1:0] age, input logic [Depth-1:0][Depth-1:0] older);
    proposal_t                         result;
    logic      [ Depth-1:0]            oldest;
    logic      [EntryW-1:0]            index;
    logic      [EntryW-1:0][Depth-1:0] entry_bits;
    logic      [  OutW-1:0][Depth-1:0] dest_bits;
    logic      [  AgeW-1:0][Depth-1:0] age_bits;
    for (int e = 0; e < Depth; e++) begin
      oldest[e] = eligible[e] && (eligible & older[e]) == '0;
    end

    // one-hot select as balanced or trees
    for (int e = 0; e < Depth; e++) begin
      index = EntryW'(e);
      for (int b = 0; b < EntryW; b++) entry_bits[b][e] = oldest[e] && index[b];
      for (int b = 0; b < OutW; b++) dest_bits[b][e] = oldest[e] && dest[e][b];
      for (int b = 0; b < AgeW; b++) age_bits[b][e] = oldest[e] && age[e][b];
    end
    result.valid = |eligible;
    for (int b = 0; b < EntryW; b++) result.entry[b] = |entry_bits[b];
    for (int b = 0; b < OutW; b++) result.dest[b] = |dest_bits[b];
    for (int b = 0; b < AgeW; b++) result.age[b] = |age_bits[b];
    return result;
  endfunction

  // one age comparison per input pair, shared by every output
  function automatic logic [NUM_IN-1:0][NUM_IN-1:0] compare_ages(input proposal_t [NUM_IN-1:0] bid);
    logic [NUM_IN-1:0][NUM_IN-1:0] older;
    for (int i = 0; i < NUM_IN; i++) begin
      for (int j = 0; j < NUM_IN; j++) older[i][j] = bid[i].age > bid[j].age;
    end
    return older;
  endfunction

  function automatic logic [InW-1:0] encode_input(input logic [NUM_IN-1:0] onehot);
    logic [InW-1:0]             index;
    logic [InW-1:0]             position;
    logic [InW-1:0][NUM_IN-1:0] index_bits;
    for (int i = 0; i < NUM_IN; i++) begin
      position = InW'(i);
      for (int b = 0; b < InW; b++) index_bits[b][i] = onehot[i] && position[b];
    end
    for (int b = 0; b < InW; b++) index[b] = |index_bits[b];
    return index;
  endfunction

  proposal_t [ NUM_IN-1:0]             first;
  proposal_t [ NUM_IN-1:0]             second;
  logic      [ NUM_IN-1:0][NUM_IN-1:0] first_older;
  logic      [ NUM_IN-1:0][NUM_IN-1:0] second_older;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] first_request;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] second_request;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] first_grant;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] second_grant;
  logic      [NUM_OUT-1:0]             first_taken;
  logic      [NUM_OUT-1:0]             second_taken;
  logic      [NUM_OUT-1:0]             second_ready;
  logic      [ NUM_IN-1:0]             first_won;
  logic      [ NUM_IN-1:0]             second_won;

  // first pass over outputs with credit
  for (genvar i = 0; i < NUM_IN; i++) begin : g_first
    logic [Depth-1:0] eligible;
    always_comb begin
      for (int e = 0; e < Depth; e++) begin
        eligible[e] = head_valid[i][e] && out_ready[entry_dest[i][e]];
      end
    end
    assign first[i] = propose(eligible, entry_dest[i], entry_age[i], entry_older[i]);
  end

  assign first_older = compare_ages(first);

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_first_arb
    for (genvar i = 0; i < NUM_IN; i++) begin : g_request
      assign first_request[o][i] = first[i].valid && first[i].dest == OutW'(o);
    end

    rvm_age_arb #(
        .N(NUM_IN)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(first_request[o]),
        .older  (first_older),
        .advance(1'b1),
        .grant  (first_grant[o])
    );

    assign first_taken[o] = |first_request[o];
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_first_won
    assign first_won[i] = first[i].valid && first_grant[first[i].dest][i];
  end

  // Second pass over the outputs nobody asked for in the first. It proposes for every
  // input and drops the first-pass winners only at the arbiters, so it does not wait for
  // the first-pass grants.
  assign second_ready = out_ready & ~first_taken;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_second
    logic [Depth-1:0] eligible;
    always_comb begin
      for (int e = 0; e < Depth; e++) begin
        eligible[e] = head_valid[i][e] && second_ready[entry_dest[i][e]];
      end
    end
    assign second[i] = propose(eligible, entry_dest[i], entry_age[i], entry_older[i]);
  end

  assign second_older = compare_ages(second);

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_second_arb
    for (genvar i = 0; i < NUM_IN; i++) begin : g_request
      assign second_request[o][i] = second[i].valid && !first_won[i] && second[i].dest == OutW'(o);
    end

    rvm_age_arb #(
        .N(NUM_IN)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(second_request[o]),
        .older  (second_older),
        .advance(1'b1),
        .grant  (second_grant[o])
    );

    assign second_taken[o] = |second_request[o];
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_result
    assign second_won[i] = second[i].valid && !first_won[i] && second_grant[second[i].dest][i];
    assign in_grant[i]   = first_won[i] || second_won[i];
    assign in_entry[i]   = first_won[i] ? first[i].entry : second[i].entry;
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    assign out_grant[o]  = first_taken[o] || second_taken[o];
    assign out_source[o] = encode_input(first_grant[o] | second_grant[o]);
  end

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0] out_single;
  logic [ NUM_IN-1:0] in_single;

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      out_single[o] = $onehot0(first_grant[o] | second_grant[o]) &&
          (first_grant[o] & second_grant[o]) == '0;
    end
    for (int i = 0; i < NUM_IN; i++) begin
      logic [NUM_OUT-1:0] column;
      for (int o = 0; o < NUM_OUT; o++) column[o] = first_grant[o][i] || second_grant[o][i];
      in_single[i] = $onehot0(column) && (column != '0) == in_grant[i];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &out_single)
  else $error("rvm_xbar_alloc: more than one grant at an output");
  assert property (@(posedge clk) disable iff (!rst_n) &in_single)
  else $error("rvm_xbar_alloc: input granted more than once or grant lost");
  assert property (@(posedge clk) disable iff (!rst_n) (out_grant & ~out_ready) == '0)
  else $error("rvm_xbar_alloc: grant to an output without credit");
  assert property (@(posedge clk) disable iff (!rst_n) (second_taken & first_taken) == '0)
  else $error("rvm_xbar_alloc: second pass reuses a first-pass output");
`endif

endmodule
