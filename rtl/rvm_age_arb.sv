module rvm_age_arb #(
    parameter int unsigned N = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        request,
    input  logic [N-1:0][N-1:0] older,
    input  logic                advance,
    output logic [N-1:0]        grant
);

  // older[i][j] set means i is older than j, neither bit set is a tie
  // a requester that no rival is older than is granted within N grants of this arbiter
  logic [N-1:0]        ahead;
  logic [N-1:0]        ahead_next;
  logic [N-1:0][N-1:0] beats;

  // older first, ties round-robin from the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (older[i][j] || older[j][i]) begin
          beats[i][j] = older[i][j];
        end else if (ahead[i] != ahead[j]) begin
          beats[i][j] = ahead[i];
        end else begin
          beats[i][j] = i < j;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant[i] = request[i] && &(beats[i] | ~request);
    end
  end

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
      ahead <= '1;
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
        if (request[i] && request[j] && older[i][j] && older[j][i]) consistent = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) consistent)
  else $error("rvm_age_arb: two requesters each older than the other");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("rvm_age_arb: more than one grant");
  assert property (@(posedge clk) disable iff (!rst_n) |request |-> |grant)
  else $error("rvm_age_arb: request without grant");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("rvm_age_arb: grant without request");
`endif

endmodule
