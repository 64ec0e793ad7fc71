module rvm_l1_queue #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 8,
    parameter bit          STAGED_WRITE = 1'b0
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

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned Width = $bits(T);

  logic [  PtrW-1:0] read_ptr;
  logic [  PtrW-1:0] read_next;
  logic [  PtrW-1:0] write_ptr;
  logic [CountW-1:0] fill;
  logic              do_push;
  logic              do_pop;
  logic [ Width-1:0] read_data;
  logic              late;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready = fill != CountW'(DEPTH);
  assign pop_valid = fill != '0;
  assign count = fill;
  assign do_push = push_valid && push_ready;
  assign do_pop = pop_valid && pop_ready;
  assign read_next = do_pop ? next_ptr(read_ptr) : read_ptr;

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

  // The next head is read every cycle, so its entry is on the read port when it becomes the head.
  // An entry pushed in the cycle its address is read is taken from a register instead, because
  // the RAM returns the old word then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late <= 1'b0;
    end else begin
      late <= do_push && write_ptr == read_next;
    end
  end

  if (STAGED_WRITE) begin : g_staged
    logic            stage_valid;
    logic [PtrW-1:0] stage_ptr;
    logic            stage_late;
    T                stage_data;
    T                stage_late_data;

    // The RAM write is taken a cycle after the push, so the push fans out to a few flops and not to
    // the write enables of every macro. The entry is counted and can be the head from the push on.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid <= 1'b0;
        stage_ptr   <= '0;
        stage_late  <= 1'b0;
      end else begin
        stage_valid <= do_push;
        stage_ptr   <= write_ptr;
        stage_late  <= stage_valid && stage_ptr == read_next;
      end
    end

    // bypass data, not reset
    always_ff @(posedge clk) begin
      stage_data      <= push_data;
      stage_late_data <= stage_data;
    end

    rvm_sram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk         (clk),
        .read_enable (1'b1),
        .read_addr   (read_next),
        .read_data   (read_data),
        .write_enable(stage_valid),
        .write_addr  (stage_ptr),
        .write_data  (stage_data)
    );

    // a head read in the cycle of its push or of its RAM write comes from the stage
    assign pop_data = late ? stage_data : stage_late ? stage_late_data : T'(read_data);

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n) !(late && stage_late))
    else $error("rvm_l1_queue: head bypassed from both stages");
    assert property (@(posedge clk) disable iff (!rst_n) stage_late |-> pop_valid)
    else $error("rvm_l1_queue: staged bypass taken by an empty queue");
    assert property (@(posedge clk) disable iff (!rst_n)
                     stage_valid |-> next_ptr(stage_ptr) == write_ptr)
    else $error("rvm_l1_queue: staged write not to the youngest entry");
    assert property (@(posedge clk) disable iff (!rst_n)
                     stage_late |-> read_ptr == $past(stage_ptr))
    else $error("rvm_l1_queue: staged bypass for an entry that is not the head");
`endif
  end else begin : g_direct
    T late_data;

    rvm_sram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk         (clk),
        .read_enable (1'b1),
        .read_addr   (read_next),
        .read_data   (read_data),
        .write_enable(do_push),
        .write_addr  (write_ptr),
        .write_data  (push_data)
    );

    // bypass data, not reset
    always_ff @(posedge clk) begin
      if (do_push) late_data <= push_data;
    end

    assign pop_data = late ? late_data : T'(read_data);
  end

`ifndef SYNTHESIS
  if (DEPTH < (1 << CountW) - 1) begin : g_bound_check
    assert property (@(posedge clk) disable iff (!rst_n) fill <= CountW'(DEPTH))
    else $error("rvm_l1_queue: fill past the depth");
  end
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid)
  else $error("rvm_l1_queue: push withdrawn while full");
  assert property (@(posedge clk) disable iff (!rst_n) late |-> pop_valid)
  else $error("rvm_l1_queue: bypass taken by an empty queue");

  // the head must be the entry pushed, whether it comes from the RAM or from the bypass
  T shadow[DEPTH];
  always_ff @(posedge clk) begin
    if (do_push) shadow[write_ptr] <= push_data;
  end
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == shadow[read_ptr])
  else $error("rvm_l1_queue: head differs from the entry pushed");
`endif

endmodule
