module rvm_l1_queue_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 2,
    parameter bit          STAGED_WRITE = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             pick
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              push_ready;
  logic              pop_valid;
  logic [WIDTH-1:0]  pop_data;
  logic [CountW-1:0] count;

  rvm_l1_queue #(
      .T           (logic [WIDTH-1:0]),
      .DEPTH       (DEPTH),
      .STAGED_WRITE(STAGED_WRITE)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // reference occupancy
  logic              pushed;
  logic              popped;
  logic [CountW-1:0] stored;

  assign pushed = push_valid && push_ready;
  assign popped = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored <= '0;
    else stored <= stored + CountW'(pushed) - CountW'(popped);
  end

  // tagged entry, any one push, with the number of entries ahead of it
  logic              tracked;
  logic              tracked_done;
  logic [WIDTH-1:0]  tracked_data;
  logic [CountW-1:0] ahead;
  logic              take;
  logic              at_head;

  assign take    = pushed && pick && !tracked && !tracked_done;
  assign at_head = tracked && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked      <= 1'b0;
      tracked_done <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else if (take) begin
      tracked      <= 1'b1;
      tracked_data <= push_data;
      ahead        <= stored - CountW'(popped);
    end else if (tracked && popped) begin
      if (ahead == '0) begin
        tracked      <= 1'b0;
        tracked_done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

`ifdef FORMAL
  // count consistent
  assert property (@(posedge clk) !rst_n || count == stored);
  assert property (@(posedge clk) !rst_n || stored <= CountW'(DEPTH));
  assert property (@(posedge clk) !rst_n || pop_valid == (stored != '0));
  assert property (@(posedge clk) !rst_n || push_ready == (stored != CountW'(DEPTH)));

  // order, nothing lost or duplicated
  assert property (@(posedge clk) !rst_n || !tracked || ahead < stored);
  assert property (@(posedge clk) !rst_n || !at_head || (pop_valid && pop_data == tracked_data));
`endif

endmodule
