module rvm_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // asserted at once, released on the clock after STAGES edges
  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = chain[STAGES-1];

`ifndef SYNTHESIS
  assert property (@(posedge clk) rst_n_sync |-> chain[0]);
`endif

endmodule
