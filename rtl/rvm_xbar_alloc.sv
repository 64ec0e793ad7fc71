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

  // heads after the oldest that the second pass looks at
  localparam int unsigned Later = 4;

  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic [OutW-1:0]   dest;
    logic [AgeW-1:0]   age;
  } proposal_t;

  // fields of the head that a one-hot vector selects, as balanced or trees
  function automatic proposal_t select_head(input logic [Depth-1:0] onehot,
                                            input logic [Depth-1:0][OutW-1:0] dest,
                                            input logic [Depth-1:0][AgeW-1:0] age);
    proposal_t                         result;
    logic      [EntryW-1:0]            index;
    logic      [EntryW-1:0][Depth-1:0] entry_bits;
    logic      [  OutW-1:0][Depth-1:0] dest_bits;
    logic      [  AgeW-1:0][Depth-1:0] age_bits;
    for (int e = 0; e < Depth; e++) begin
      index = EntryW'(e);
      for (int b = 0; b < EntryW; b++) entry_bits[b][e] = onehot[e] && index[b];
      for (int b = 0; b < OutW; b++) dest_bits[b][e] = onehot[e] && dest[e][b];
      for (int b = 0; b < AgeW; b++) age_bits[b][e] = onehot[e] && age[e][b];
    end
    result.valid = onehot != '0;
    for (int b = 0; b < EntryW; b++) result.entry[b] = |entry_bits[b];
    for (int b = 0; b < OutW; b++) result.dest[b] = |dest_bits[b];
    for (int b = 0; b < AgeW; b++) result.age[b] = |age_bits[b];
    return result;
  endfunction

  // oldest eligible head of one input, by arrival order
  function automatic proposal_t propose(
      input logic [Depth-1:0] eligible, input logic [Depth-1:0][OutW-1:0] dest,
      input logic [Depth-1:0][AgeW-1:0] age, input logic [Depth-1:0][Depth-1:0] older);
    proposal_t             result;
    logic      [Depth-1:0] oldest;
    for (int e = 0; e < Depth; e++) begin
      oldest[e] = eligible[e] && (eligible & older[e]) == '0;
    end
    result       = select_head(oldest, dest, age);
    result.valid = |eligible;
    return result;
  endfunction

  // count of set bits as a thermometer code saturating at Later + 1, added in a balanced tree so
  // that its depth grows with the log of the queue depth and not with a carry chain
  function automatic logic [Later:0] count_at_least(input logic [Depth-1:0] bits);
    logic [Depth-1:0][Later:0] node;
    logic [  Later:0]          sum;
    for (int e = 0; e < Depth; e++) node[e] = (Later + 1)'(bits[e]);
    for (int width = 1; width < Depth; width *= 2) begin
      for (int e = 0; e + width < Depth; e += 2 * width) begin
        for (int k = 0; k <= Later; k++) begin
          sum[k] = node[e][k] || node[e+width][k];
          for (int j = 0; j < k; j++) sum[k] = sum[k] || (node[e][j] && node[e+width][k-1-j]);
        end
        node[e] = sum;
      end
    end
    return node[0];
  endfunction

  // eligible head with exactly rank eligible heads older than it, for a rank of 1 to Later
  function automatic proposal_t propose_rank(
      input logic [Depth-1:0] eligible, input int unsigned rank,
      input logic [Depth-1:0][OutW-1:0] dest, input logic [Depth-1:0][AgeW-1:0] age,
      input logic [Depth-1:0][Depth-1:0] older);
    logic [Depth-1:0] chosen;
    for (int e = 0; e < Depth; e++) begin
      logic [Later:0] ahead;
      ahead     = count_at_least(eligible & older[e]);
      chosen[e] = eligible[e] && ahead[rank-1] && !ahead[rank];
    end
    return select_head(chosen, dest, age);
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
  proposal_t [ NUM_IN-1:0][ Later-1:0] later;
  logic      [ NUM_IN-1:0][NUM_IN-1:0] first_older;
  logic      [ NUM_IN-1:0][NUM_IN-1:0] second_older;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] first_request;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] second_request;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] first_grant;
  logic      [NUM_OUT-1:0][NUM_IN-1:0] second_grant;
  logic      [NUM_OUT-1:0]             first_taken;
  logic      [NUM_OUT-1:0]             second_taken;
  logic      [ NUM_IN-1:0]             first_won;
  logic      [NUM_OUT-1:0]             first_alone;
  logic      [ NUM_IN-1:0]             first_sure;
  logic      [ NUM_IN-1:0]             first_beaten;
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
    for (genvar k = 0; k < Later; k++) begin : g_later
      assign later[i][k] = propose_rank(
          eligible, k + 1, entry_dest[i], entry_age[i], entry_older[i]
      );
    end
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
    assign first_alone[o] = first_taken[o] && (first_request[o] & (first_request[o] - 1'b1)) == '0;
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_first_won
    assign first_won[i] = first[i].valid && first_grant[first[i].dest][i];
  end

  // The second pass runs beside the first. Each input offers the oldest of its next four heads
  // whose output has no first-pass offer, and an input alone at its first-pass output stays out.
  // The pass needs the first-pass offers and age comparisons but not the first-pass grants, and a
  // second-pass grant to an input that wins the first pass is dropped after both arbiters.
  for (genvar i = 0; i < NUM_IN; i++) begin : g_sure
    assign first_sure[i] = first[i].valid && first_alone[first[i].dest];
    always_comb begin
      first_beaten[i] = 1'b0;
      for (int j = 0; j < NUM_IN; j++) begin
        if (first_request[first[i].dest][j] && first_older[j][i]) first_beaten[i] = 1'b1;
      end
    end
    always_comb begin
      second[i] = later[i][Later-1];
      for (int k = Later - 2; k >= 0; k--) begin
        if (!(later[i][k].valid && first_taken[later[i][k].dest])) second[i] = later[i][k];
      end
    end
  end

  // inputs that an older first-pass offer beats go first, because their grants are never dropped
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int j = 0; j < NUM_IN; j++) begin
        second_older[i][j] = (first_beaten[i] && !first_beaten[j])
            || (first_beaten[i] == first_beaten[j] && second[i].age > second[j].age);
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_second_arb
    for (genvar i = 0; i < NUM_IN; i++) begin : g_request
      assign second_request[o][i] = second[i].valid && second[i].dest == OutW'(o)
          && !first_taken[o] && !first_sure[i];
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

    assign second_taken[o] = |(second_grant[o] & ~first_won);
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_result
    assign second_won[i] = second[i].valid && second_grant[second[i].dest][i] && !first_won[i];
    assign in_grant[i]   = first_won[i] || second_won[i];
    assign in_entry[i]   = first_won[i] ? first[i].entry : second[i].entry;
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    assign out_grant[o]  = first_taken[o] || second_taken[o];
    assign out_source[o] = encode_input(first_taken[o] ? first_grant[o] : second_grant[o]);
  end

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0][NUM_IN-1:0] second_kept;
  logic [NUM_OUT-1:0]             out_single;
  logic [ NUM_IN-1:0]             in_single;

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      second_kept[o] = second_taken[o] ? second_grant[o] & ~first_won : '0;
      out_single[o] = $onehot0(first_grant[o] | second_kept[o]) &&
          (first_grant[o] & second_kept[o]) == '0;
    end
    for (int i = 0; i < NUM_IN; i++) begin
      logic [NUM_OUT-1:0] column;
      for (int o = 0; o < NUM_OUT; o++) column[o] = first_grant[o][i] || second_kept[o][i];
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
