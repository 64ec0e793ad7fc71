module rvm_l1_hold #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned OwedW = 5
) (
    input logic clk,
    input logic rst_n,

    // flit decided in H
    input logic in_valid,
    input logic in_guarded,
    input logic in_refetch,
    input T     in_flit,

    // load hit that failed its parity check in R
    input logic fail,

    // toward the sender
    output logic out_valid,
    output T     out_flit,

    output logic [CountW-1:0] count,
    output logic              owed,
    output logic              refetch_clear
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned Width = $bits(T);

  logic [ DEPTH-1:0][OwedW-1:0] wait_count;
  logic [  PtrW-1:0]            head;
  logic [  PtrW-1:0]            head_next;
  logic [ Width-1:0]            read_data;
  logic [  PtrW-1:0]            tail;
  logic [CountW-1:0]            fill;
  logic [ OwedW-1:0]            owed_count;
  logic                         fresh;
  logic [  PtrW-1:0]            fresh_index;
  logic                         refetch;
  logic                         push;
  logic                         pop;
  logic                         direct;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // a held flit waits for the refetch of every load hit that failed up to one cycle after its push,
  // because a guarding load in D is checked one cycle later; all other flits follow it in order
  assign refetch = in_refetch;
  assign push = in_valid && !in_refetch && (fill != '0 || in_guarded);
  assign direct = in_valid && (in_refetch || (fill == '0 && !in_guarded));
  assign pop = fill != '0 && wait_count[head] == '0 && !(fresh && fresh_index == head) && !refetch;

  assign out_valid = pop || direct;
  assign out_flit = pop ? T'(read_data) : in_flit;
  assign count = fill;
  assign owed = owed_count != '0;
  assign refetch_clear = fill == '0 || wait_count[head] != '0;

  // failures owed a refetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count <= '0;
    end else begin
      owed_count <= owed_count + OwedW'(fail) - OwedW'(refetch);
    end
  end

  // pointers, fill level and the refetches each entry still waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head        <= '0;
      tail        <= '0;
      fill        <= '0;
      fresh       <= 1'b0;
      fresh_index <= '0;
      wait_count  <= '0;
    end else begin
      if (push) tail <= next_ptr(tail);
      if (pop) head <= next_ptr(head);
      fill <= fill + CountW'(push) - CountW'(pop);
      fresh <= push;
      fresh_index <= tail;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && tail == PtrW'(entry)) begin
          wait_count[entry] <= owed_count + OwedW'(fail);
        end else begin
          wait_count[entry] <= wait_count[entry]
              + OwedW'(fresh && fresh_index == PtrW'(entry) && fail)
              - OwedW'(refetch && wait_count[entry] != '0);
        end
      end
    end
  end

  // The next head is read every cycle. An entry pushed in the cycle before is never popped, so
  // the read port always holds the head's entry when it pops.
  assign head_next = pop ? next_ptr(head) : head;

  rvm_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Width)
  ) u_ram (
      .clk         (clk),
      .read_enable (1'b1),
      .read_addr   (head_next),
      .read_data   (read_data),
      .write_enable(push),
      .write_addr  (tail),
      .write_data  (in_flit)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fill != CountW'(DEPTH) || pop)
  else $error("rvm_l1_hold: hold queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && direct))
  else $error("rvm_l1_hold: two flits toward the sender");
  assert property (@(posedge clk) disable iff (!rst_n) refetch |-> fill == '0 || wait_count[head] != '0)
  else $error("rvm_l1_hold: refetch passed an older held flit");
  assert property (@(posedge clk) disable iff (!rst_n) in_refetch |-> in_valid)
  else $error("rvm_l1_hold: refetch without a flit");
  assert property (@(posedge clk) disable iff (!rst_n) refetch |-> owed_count != '0)
  else $error("rvm_l1_hold: refetch without a failure");
  assert property (@(posedge clk) disable iff (!rst_n) owed_count != '1)
  else $error("rvm_l1_hold: failure count overflow");

  // a popped flit must be the one pushed into its entry
  T shadow[DEPTH];
  always_ff @(posedge clk) begin
    if (push) shadow[tail] <= in_flit;
  end
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_flit == shadow[head])
  else $error("rvm_l1_hold: popped flit differs from the one pushed");
`endif

endmodule
