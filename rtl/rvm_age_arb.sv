module rvm_age_arb #(
    parameter int unsigned N = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        request,
    input  logic [N-1:0]        second_request,
    input  logic [N-1:0][N-1:0] older,
    input  logic                advance,
    output logic [N-1:0]        grant,
    output logic [N-1:0]        second_grant
);

  // older[i][j] set means i is older than j, neither bit set is a tie
  // a requester that no rival is older than is granted within N advancing grants
  logic [N-1:0] ahead;
  logic [N-1:0] ahead_next;

  // older first, ties round-robin from the pointer
  function automatic logic [N-1:0] pick(input logic [N-1:0] bids, input logic [N-1:0][N-1:0] order,
                                        input logic [N-1:0] first);
    logic [N-1:0][N-1:0] beats;
    logic [N-1:0]        chosen;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (first[i] != first[j]) begin
          beats[i][j] = order[i][j] || (!order[j][i] && first[i]);
        end else begin
          beats[i][j] = order[i][j] || (!order[j][i] && i < j);
        end
      end
    end
    for (int i = 0; i < N; i++) chosen[i] = bids[i] && &(beats[i] | ~bids);
    return chosen;
  endfunction

  // both picks read the one pointer, only the first moves it
  assign grant        = pick(request, older, ahead);
  assign second_grant = pick(second_request, older, ahead);

  // pointer moves past the winner
  always_comb begin
    for (int k = 0; k < N; k++) begin
      logic [N-1:0] below;
      for (int j = 0; j < N; j++) below[j] = j < k;
      ahead_next[k] = |(grant & below);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead <= '0;
    end else if (advance && |request) begin
      ahead <= ahead_next;
    end
  end

`ifndef SYNTHESIS
  logic consistent;

  always_comb begin
    consistent = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if ((request[i] || second_request[i]) && (request[j] || second_request[j]) &&
            older[i][j] && older[j][i]) begin
          consistent = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) consistent)
  else $error("rvm_age_arb: two requesters each older than the other");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && $onehot0(second_grant))
  else $error("rvm_age_arb: more than one grant");
  assert property (@(posedge clk) disable iff (!rst_n) |request |-> |grant)
  else $error("rvm_age_arb: request without grant");
  assert property (@(posedge clk) disable iff (!rst_n) |second_request |-> |second_grant)
  else $error("rvm_age_arb: second request without grant");
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant & ~request) == '0 && (second_grant & ~second_request) == '0)
  else $error("rvm_age_arb: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> ahead == $past(ahead))
  else $error("rvm_age_arb: pointer moved without an advance");
`endif

endmodule
