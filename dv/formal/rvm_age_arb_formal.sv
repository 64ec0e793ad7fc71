module rvm_age_arb_formal #(
    parameter int unsigned N = 4,
    parameter int unsigned AGE_W = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [N-1:0]               request,
    input logic [N-1:0][AGE_W-1:0]    age,
    input logic                       advance,
    input logic [$clog2(N)-1:0]       watched
);

  localparam int unsigned CountW = $clog2(N + 1);

  logic [N-1:0][N-1:0] older;
  logic [N-1:0]        grant;
  logic [N-1:0]        second_request;
  logic [N-1:0]        second_grant;

  // older from waiting times, as the crossbar allocator builds it
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) older[i][j] = age[i] > age[j];
    end
  end

  // the winner of the first pick never bids in the second, as in the crossbar allocator
  assign second_request = request & ~grant;

  rvm_age_arb #(
      .N(N)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (request),
      .second_request(second_request),
      .older         (older),
      .advance       (advance),
      .grant         (grant),
      .second_grant  (second_grant)
  );

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // a granted requester has no older rival, in either pick
  logic [N-1:0] passed_over;
  logic [N-1:0] second_passed_over;
  logic         oldest_ok;
  logic         single;
  logic         second_ok;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      passed_over[i] = 1'b0;
      second_passed_over[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (request[j] && older[j][i]) passed_over[i] = 1'b1;
        if (second_request[j] && older[j][i]) second_passed_over[i] = 1'b1;
      end
    end
    oldest_ok = (grant & passed_over) == '0;
    single    = (grant & (grant - 1'b1)) == '0;
    second_ok = (second_grant & (second_grant - 1'b1)) == '0 &&
        (second_grant & ~second_request) == '0 && (second_request == '0 || second_grant != '0) &&
        (second_grant & second_passed_over) == '0;
  end

  // watched index taken in reset and held, so the counter follows one requester
  logic [$clog2(N)-1:0] watch;

  always_ff @(posedge clk) begin
    if (!rst_n) watch <= (int'(watched) < N) ? watched : '0;
  end

  // grants to rivals while the watched requester waits with no older rival
  logic              watched_eligible;
  logic              watched_granted;
  logic              rival_granted;
  logic [CountW-1:0] skipped;

  assign watched_eligible = request[watch] && !passed_over[watch];
  assign watched_granted  = grant[watch];
  assign rival_granted    = advance && |grant && !watched_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped <= '0;
    end else if (!watched_eligible || watched_granted) begin
      skipped <= '0;
    end else if (rival_granted && skipped != '1) begin
      skipped <= skipped + 1'b1;
    end
  end

`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || single);
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);
  assert property (@(posedge clk) !rst_n || request == '0 || grant != '0);
  assert property (@(posedge clk) !rst_n || oldest_ok);
  assert property (@(posedge clk) !rst_n || skipped < CountW'(N));
  assert property (@(posedge clk) !rst_n || second_ok);
`else
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> (grant & ~request) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) |request |-> |grant);
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> oldest_ok);
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_eligible && !watched_granted && rival_granted |=>
      !watched_eligible || watched_granted || skipped == $past(skipped) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) watched_eligible |-> skipped < CountW'(N));
  assert property (@(posedge clk) disable iff (!rst_n) |second_request |-> second_ok);
`endif

endmodule
