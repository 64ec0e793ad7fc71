module rvm_csr_counters #(
    parameter int unsigned COUNTERS = 15,
    parameter int unsigned SOURCES  = 16,
    parameter int unsigned WIDTH    = 48
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [COUNTERS-1:0][SOURCES-1:0] events,
    input  logic                             freeze,
    input  logic                             clear,
    output logic [COUNTERS-1:0][  WIDTH-1:0] value
);

  localparam int unsigned SumW = $clog2(SOURCES + 1);

  logic [COUNTERS-1:0][SOURCES-1:0] events_seen;
  logic [COUNTERS-1:0][   SumW-1:0] sum;
  logic [COUNTERS-1:0][   SumW-1:0] increment;

  // per-counter population count
  always_comb begin
    for (int unsigned n = 0; n < COUNTERS; n++) begin
      sum[n] = '0;
      for (int unsigned i = 0; i < SOURCES; i++) begin
        sum[n] = sum[n] + SumW'(events_seen[n][i]);
      end
    end
  end

  // events and their sums are registered so the wide add has a cycle of its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_seen <= '0;
      increment   <= '0;
    end else begin
      events_seen <= events;
      increment   <= sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= '0;
    end else if (!freeze) begin
      for (int unsigned n = 0; n < COUNTERS; n++) begin
        value[n] <= value[n] + WIDTH'(increment[n]);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == '0)
  else $error("rvm_csr_counters: counters not cleared");
  assert property (@(posedge clk) disable iff (!rst_n) freeze && !clear |=> $stable(value))
  else $error("rvm_csr_counters: counter moved while frozen");
`endif

endmodule
