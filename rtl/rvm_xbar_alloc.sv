module rvm_xbar_alloc
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter  int unsigned NUM_IN  = 16,
    parameter  int unsigned NUM_OUT = 16,
    localparam int unsigned Depth   = CFG.xbar_buf_depth,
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

    output logic [ NUM_IN-1:0]            in_grant,
    output logic [ NUM_IN-1:0][Depth-1:0] in_pop,
    output logic [NUM_OUT-1:0]            out_grant,
    output logic [NUM_OUT-1:0][  InW-1:0] out_source
);

  // eligible heads of an input ranked by arrival, the oldest and the four after it
  localparam int unsigned Ranks = (Depth < 5) ? Depth : 5;

  // the ranked heads and one head that is new in the grant cycle
  localparam int unsigned Slots = Ranks + 1;

  typedef struct packed {
    logic             valid;
    logic [Depth-1:0] entry;
    logic [OutW-1:0]  dest;
  } candidate_t;

  // count of set bits as a thermometer code saturating at Ranks, added in a balanced tree so that
  // its depth grows with the log of the queue depth and not with a carry chain
  function automatic logic [Ranks-1:0] count_at_least(input logic [Depth-1:0] bits);
    logic [Depth-1:0][Ranks-1:0] node;
    logic [Ranks-1:0]            sum;
    for (int e = 0; e < Depth; e++) node[e] = Ranks'(bits[e]);
    for (int width = 1; width < Depth; width *= 2) begin
      for (int e = 0; e + width < Depth; e += 2 * width) begin
        for (int k = 0; k < Ranks; k++) begin
          sum[k] = node[e][k] || node[e+width][k];
          for (int j = 0; j < k; j++) sum[k] = sum[k] || (node[e][j] && node[e+width][k-1-j]);
        end
        node[e] = sum;
      end
    end
    return node[0];
  endfunction

  // fields of the entry that a one-hot vector selects, as balanced or trees
  function automatic logic [OutW-1:0] select_dest(input logic [Depth-1:0] onehot,
                                                  input logic [Depth-1:0][OutW-1:0] dest);
    logic [OutW-1:0][Depth-1:0] bits;
    logic [OutW-1:0]            result;
    for (int e = 0; e < Depth; e++) begin
      for (int b = 0; b < OutW; b++) bits[b][e] = onehot[e] && dest[e][b];
    end
    for (int b = 0; b < OutW; b++) result[b] = |bits[b];
    return result;
  endfunction

  function automatic logic [AgeW-1:0] select_age(input logic [Depth-1:0] onehot,
                                                 input logic [Depth-1:0][AgeW-1:0] age);
    logic [AgeW-1:0][Depth-1:0] bits;
    logic [AgeW-1:0]            result;
    for (int e = 0; e < Depth; e++) begin
      for (int b = 0; b < AgeW; b++) bits[b][e] = onehot[e] && age[e][b];
    end
    for (int b = 0; b < AgeW; b++) result[b] = |bits[b];
    return result;
  endfunction

  // lowest set bit, through a prefix or and not an adder
  function automatic logic [Depth-1:0] lowest(input logic [Depth-1:0] bits);
    logic [Depth-1:0] below;
    below[0] = 1'b0;
    for (int e = 1; e < Depth; e++) below[e] = below[e-1] || bits[e-1];
    return bits & ~below;
  endfunction

  function automatic logic [Slots-1:0] lowest_slot(input logic [Slots-1:0] bits);
    logic [Slots-1:0] below;
    below[0] = 1'b0;
    for (int k = 1; k < Slots; k++) below[k] = below[k-1] || bits[k-1];
    return bits & ~below;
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

  // select stage, from the queue and credit state of this cycle
  candidate_t [ NUM_IN-1:0][ Ranks-1:0] ranked;
  logic       [ NUM_IN-1:0][  AgeW-1:0] oldest_age;
  logic       [ NUM_IN-1:0][NUM_IN-1:0] older;
  logic       [NUM_OUT-1:0]             named;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_rank
    logic [Depth-1:0]            eligible;
    logic [Depth-1:0][Ranks-1:0] ahead;
    logic [Ranks-1:0][Depth-1:0] chosen;

    always_comb begin
      for (int e = 0; e < Depth; e++) eligible[e] = head_valid[i][e] && out_ready[entry_dest[i][e]];
      for (int e = 0; e < Depth; e++) ahead[e] = count_at_least(eligible & entry_older[i][e]);
      for (int k = 0; k < Ranks; k++) begin
        for (int e = 0; e < Depth; e++) begin
          chosen[k][e] = eligible[e] && (k == 0 ? !ahead[e][0] : ahead[e][k-1] && !ahead[e][k]);
        end
        ranked[i][k].valid = chosen[k] != '0;
        ranked[i][k].entry = chosen[k];
        ranked[i][k].dest  = select_dest(chosen[k], entry_dest[i]);
      end
    end

    assign oldest_age[i] = select_age(chosen[0], entry_age[i]);
  end

  // inputs are ordered by their oldest eligible head, and an input with none has age zero
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int j = 0; j < NUM_IN; j++) older[i][j] = oldest_age[i] > oldest_age[j];
    end
  end

  // The head granted in this cycle leaves the ranks and the later ranks move up. The outputs
  // that the oldest remaining head of some input names go to the first pass.
  candidate_t [NUM_IN-1:0][  Ranks-1:0] ranked_next;
  logic       [NUM_IN-1:0][NUM_OUT-1:0] named_by;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_next
    logic [Ranks-1:0] hit;
    logic [Ranks-1:0] gone;

    for (genvar k = 0; k < Ranks; k++) begin : g_hit
      assign hit[k] = (ranked[i][k].entry & in_pop[i]) != '0;
    end

    assign gone[0] = hit[0];
    for (genvar k = 1; k < Ranks; k++) begin : g_gone
      assign gone[k] = gone[k-1] || hit[k];
    end

    always_comb begin
      for (int k = 0; k < Ranks - 1; k++) begin
        ranked_next[i][k] = gone[k] ? ranked[i][k+1] : ranked[i][k];
      end
      ranked_next[i][Ranks-1] = gone[Ranks-1] ? '0 : ranked[i][Ranks-1];
      for (int o = 0; o < NUM_OUT; o++) begin
        named_by[i][o] = gone[0] ? ranked[i][1].valid && ranked[i][1].dest == OutW'(o)
                                 : ranked[i][0].valid && ranked[i][0].dest == OutW'(o);
      end
    end
  end

  // outputs named by two inputs or more, from a tree of any and many pairs
  logic [NUM_OUT-1:0] crowded;

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_crowd
    always_comb begin
      logic [NUM_IN-1:0] any;
      logic [NUM_IN-1:0] many;
      for (int i = 0; i < NUM_IN; i++) begin
        any[i]  = named_by[i][o];
        many[i] = 1'b0;
      end
      for (int width = 1; width < NUM_IN; width *= 2) begin
        for (int i = 0; i + width < NUM_IN; i += 2 * width) begin
          many[i] = many[i] || many[i+width] || (any[i] && any[i+width]);
          any[i]  = any[i] || any[i+width];
        end
      end
      named[o]   = any[0];
      crowded[o] = many[0];
    end
  end

  candidate_t [ NUM_IN-1:0][ Ranks-1:0] ranked_q;
  logic       [ NUM_IN-1:0][NUM_IN-1:0] older_q;
  logic       [NUM_OUT-1:0]             named_q;
  logic       [NUM_OUT-1:0]             crowded_q;
  logic       [ NUM_IN-1:0][ Depth-1:0] head_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_q    <= '0;
      older_q     <= '0;
      named_q     <= '0;
      crowded_q   <= '0;
      head_seen_q <= '0;
    end else begin
      ranked_q    <= ranked_next;
      older_q     <= older;
      named_q     <= named;
      crowded_q   <= crowded;
      head_seen_q <= head_valid;
    end
  end

  // Grant stage. The ranked heads were chosen a cycle ago, so a head granted then is dropped
  // here, and a head that has come up since (the next flit of a granted queue or an arrival at an
  // empty one) takes the last slot. Each output belongs to exactly one of two passes, so the
  // passes run side by side from registers and never grant one output twice.
  candidate_t [NUM_IN-1:0][ Slots-1:0] slot;
  logic       [NUM_IN-1:0][ Slots-1:0] live;
  logic       [NUM_IN-1:0][ Slots-1:0] first_pass;
  logic       [NUM_IN-1:0][ Slots-1:0] first_choice;
  logic       [NUM_IN-1:0][ Slots-1:0] second_choice;
  logic       [NUM_IN-1:0][ Slots-1:0] oldest_live;
  logic       [NUM_IN-1:0]             second_only;
  logic       [NUM_IN-1:0]             first_alone;
  logic       [NUM_IN-1:0]             second_ahead;
  logic       [NUM_IN-1:0][NUM_IN-1:0] second_older;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_slot
    logic [Depth-1:0] fresh;
    logic [Depth-1:0] fresh_ready;
    logic [Depth-1:0] fresh_pick;

    always_comb begin
      fresh = head_valid[i] & ~head_seen_q[i];
      for (int e = 0; e < Depth; e++) begin
        fresh_ready[e] = fresh[e] && out_ready[entry_dest[i][e]];
      end
      fresh_pick = lowest(fresh_ready);
    end

    always_comb begin
      for (int k = 0; k < Ranks; k++) begin
        slot[i][k] = ranked_q[i][k];
        live[i][k] = ranked_q[i][k].valid && (ranked_q[i][k].entry & head_valid[i]) != '0
            && out_ready[ranked_q[i][k].dest];
      end
      slot[i][Ranks].valid = fresh_pick != '0;
      slot[i][Ranks].entry = fresh_pick;
      slot[i][Ranks].dest  = select_dest(fresh_pick, entry_dest[i]);
      live[i][Ranks]       = slot[i][Ranks].valid;
      for (int k = 0; k < Slots; k++) first_pass[i][k] = named_q[slot[i][k].dest];
    end

    assign first_choice[i]  = lowest_slot(live[i] & first_pass[i]);
    assign second_choice[i] = lowest_slot(live[i] & ~first_pass[i]);
    assign oldest_live[i]   = lowest_slot(live[i]);
    assign second_only[i]   = (live[i] & first_pass[i]) == '0;

    // an input alone at its first-pass output wins there, so it stays out of the second pass
    always_comb begin
      first_alone[i] = 1'b0;
      for (int k = 0; k < Slots; k++) begin
        if (first_choice[i][k] && !crowded_q[slot[i][k].dest]) first_alone[i] = 1'b1;
      end
    end
    assign second_ahead[i] = (oldest_live[i] & ~first_pass[i]) != '0;
  end

  // inputs with no first-pass offer go first at the second-pass outputs
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int j = 0; j < NUM_IN; j++) begin
        second_older[i][j] = (second_only[i] && !second_only[j])
            || (second_only[i] == second_only[j] && older_q[i][j]);
      end
    end
  end

  logic [NUM_OUT-1:0][NUM_IN-1:0] first_request;
  logic [NUM_OUT-1:0][NUM_IN-1:0] second_request;
  logic [NUM_OUT-1:0][NUM_IN-1:0] first_grant;
  logic [NUM_OUT-1:0][NUM_IN-1:0] second_grant;
  logic [ NUM_IN-1:0]             first_won;
  logic [ NUM_IN-1:0]             second_won;
  logic [ NUM_IN-1:0]             take_first;
  logic [ NUM_IN-1:0]             take_second;

  always_comb begin
    first_request  = '0;
    second_request = '0;
    for (int i = 0; i < NUM_IN; i++) begin
      for (int k = 0; k < Slots; k++) begin
        if (first_choice[i][k]) first_request[slot[i][k].dest][i] = 1'b1;
        if (second_choice[i][k] && !first_alone[i]) second_request[slot[i][k].dest][i] = 1'b1;
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_arb
    rvm_age_arb #(
        .N(NUM_IN)
    ) u_first (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(first_request[o]),
        .older  (older_q),
        .advance(1'b1),
        .grant  (first_grant[o])
    );

    rvm_age_arb #(
        .N(NUM_IN)
    ) u_second (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(second_request[o]),
        .older  (second_older),
        .advance(1'b1),
        .grant  (second_grant[o])
    );
  end

  // an input that wins both passes keeps the grant of its older head
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      first_won[i]  = 1'b0;
      second_won[i] = 1'b0;
      for (int o = 0; o < NUM_OUT; o++) begin
        first_won[i]  = first_won[i] || first_grant[o][i];
        second_won[i] = second_won[i] || second_grant[o][i];
      end
      take_second[i] = second_won[i] && (!first_won[i] || second_ahead[i]);
      take_first[i]  = first_won[i] && !take_second[i];
      in_grant[i]    = first_won[i] || second_won[i];
      in_pop[i]      = '0;
      for (int k = 0; k < Slots; k++) begin
        if ((take_first[i] && first_choice[i][k]) || (take_second[i] && second_choice[i][k])) begin
          in_pop[i] = in_pop[i] | slot[i][k].entry;
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    logic [NUM_IN-1:0] taken;

    assign taken         = (first_grant[o] & take_first) | (second_grant[o] & take_second);
    assign out_grant[o]  = taken != '0;
    assign out_source[o] = encode_input(taken);
  end

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0] out_single;
  logic [ NUM_IN-1:0] in_single;

  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      out_single[o] = $onehot0(first_grant[o] | second_grant[o]) &&
          (first_request[o] == '0 || second_request[o] == '0);
    end
    for (int i = 0; i < NUM_IN; i++) begin
      logic [NUM_OUT-1:0] column;
      for (int o = 0; o < NUM_OUT; o++) begin
        column[o] = (first_grant[o][i] && take_first[i]) || (second_grant[o][i] && take_second[i]);
      end
      in_single[i] = $onehot0(column) && (column != '0) == in_grant[i] && $onehot0(in_pop[i]) &&
          (in_pop[i] != '0) == in_grant[i] && (in_pop[i] & ~head_valid[i]) == '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &out_single)
  else $error("rvm_xbar_alloc: output in both passes or granted twice");
  assert property (@(posedge clk) disable iff (!rst_n) &in_single)
  else $error("rvm_xbar_alloc: input granted more than once, grant lost or pop of no head");
  assert property (@(posedge clk) disable iff (!rst_n) (out_grant & ~out_ready) == '0)
  else $error("rvm_xbar_alloc: grant to an output without credit");
`endif

endmodule
