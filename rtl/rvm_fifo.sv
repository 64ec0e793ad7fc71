module rvm_fifo #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  T                           push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output T                           pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  T                  storage   [DEPTH];
  logic [  PtrW-1:0] read_ptr;
  logic [  PtrW-1:0] write_ptr;
  logic [CountW-1:0] fill;
  logic              do_push;
  logic              do_pop;

  assign push_ready = (fill != CountW'(DEPTH));
  assign pop_valid  = (fill != '0);
  assign pop_data   = storage[read_ptr];
  assign count      = fill;
  assign do_push    = push_valid && push_ready;
  assign do_pop     = pop_valid && pop_ready;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      fill      <= '0;
    end else begin
      if (do_push) write_ptr <= next_ptr(write_ptr);
      if (do_pop) read_ptr <= next_ptr(read_ptr);
      fill <= fill + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // payload storage, not reset
  always_ff @(posedge clk) begin
    if (do_push) storage[write_ptr] <= push_data;
  end

`ifndef SYNTHESIS
  // at a depth of 2**n - 1 the fill counter cannot pass the depth, and the check would be constant
  if (DEPTH < (1 << CountW) - 1) begin : g_bound_check
    assert property (@(posedge clk) disable iff (!rst_n) fill <= CountW'(DEPTH));
  end
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid)
  else $error("rvm_fifo: push withdrawn while full");
`endif

endmodule
