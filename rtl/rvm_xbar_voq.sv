module rvm_xbar_voq
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter  type         flit_t  = rvm_req_flit_t,
    parameter  int unsigned NUM_OUT = 16,
    localparam int unsigned Depth   = CFG.xbar_buf_depth,
    localparam int unsigned EntryW  = $clog2(Depth),
    localparam int unsigned OutW    = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1,
    localparam int unsigned AgeW    = $clog2(CFG.xbar_starve_limit)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    input  flit_t            in_flit,
    input  logic  [OutW-1:0] in_dest,
    output logic             in_credit,

    output logic [Depth-1:0]            head_valid,
    output logic [Depth-1:0][ OutW-1:0] entry_dest,
    output logic [Depth-1:0][ AgeW-1:0] entry_age,
    output logic [Depth-1:0][Depth-1:0] entry_older,

    input  logic              pop_valid,
    input  logic  [Depth-1:0] pop,
    output flit_t             read_flit
);

  localparam int unsigned FlitW = $bits(flit_t);

  // entry state
  logic [  Depth-1:0]             valid;
  logic [  Depth-1:0]             is_head;
  logic [  Depth-1:0]             has_next;
  logic [  Depth-1:0][EntryW-1:0] next_entry;
  logic [  Depth-1:0][  OutW-1:0] dest;
  logic [  Depth-1:0][  AgeW-1:0] age;
  logic [  Depth-1:0][ Depth-1:0] older;

  // per destination queue state
  logic [NUM_OUT-1:0]             voq_busy;
  logic [NUM_OUT-1:0][EntryW-1:0] voq_tail;

  // read stage
  logic                           read_valid;
  logic [ EntryW-1:0]             read_entry;
  logic                           credit_q;
  logic [  FlitW-1:0]             read_data;

  logic [  Depth-1:0]             free;
  logic [  Depth-1:0]             free_first;
  logic [ EntryW-1:0]             write_entry;
  logic                           pop_last;
  logic                           write_head;
  logic [ EntryW-1:0]             pop_entry;

  assign free = ~valid;

  // lowest free entry
  assign free_first = free & (~free + 1'b1);

  always_comb begin
    write_entry = '0;
    for (int e = 0; e < Depth; e++) begin
      write_entry = write_entry | ({EntryW{free_first[e]}} & EntryW'(e));
    end
  end

  always_comb begin
    pop_entry = '0;
    for (int e = 0; e < Depth; e++) begin
      pop_entry = pop_entry | ({EntryW{pop[e]}} & EntryW'(e));
    end
  end

  // an arrival to a queue whose last flit leaves now becomes its head
  assign pop_last   = pop_valid && !has_next[pop_entry];
  assign write_head = !voq_busy[in_dest] || (pop_last && dest[pop_entry] == in_dest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid      <= '0;
      is_head    <= '0;
      has_next   <= '0;
      next_entry <= '0;
      dest       <= '0;
      age        <= '0;
      older      <= '0;
      voq_busy   <= '0;
      voq_tail   <= '0;
      read_valid <= 1'b0;
      read_entry <= '0;
      credit_q   <= 1'b0;
    end else begin
      // ageing
      for (int e = 0; e < Depth; e++) begin
        if (valid[e] && age[e] != '1) age[e] <= age[e] + 1'b1;
      end

      // granted head leaves its queue, selected one-hot because the grant comes late
      for (int e = 0; e < Depth; e++) begin
        if (pop[e]) begin
          is_head[e] <= 1'b0;
          if (has_next[e]) begin
            is_head[next_entry[e]] <= 1'b1;
          end else begin
            voq_busy[dest[e]] <= 1'b0;
          end
        end
      end

      // The entry is freed only after its read, so a new flit never writes the
      // RAM row in the cycle it is being read.
      if (read_valid) valid[read_entry] <= 1'b0;
      read_valid <= pop_valid;
      read_entry <= pop_entry;
      credit_q   <= read_valid;

      // arrival joins the tail of its queue
      if (in_valid) begin
        valid[write_entry]    <= 1'b1;
        dest[write_entry]     <= in_dest;
        age[write_entry]      <= '0;
        has_next[write_entry] <= 1'b0;
        for (int e = 0; e < Depth; e++) begin
          older[write_entry][e] <= 1'b1;
          older[e][write_entry] <= 1'b0;
        end
        voq_busy[in_dest] <= 1'b1;
        voq_tail[in_dest] <= write_entry;
        if (write_head) begin
          is_head[write_entry] <= 1'b1;
        end else begin
          next_entry[voq_tail[in_dest]] <= write_entry;
          has_next[voq_tail[in_dest]]   <= 1'b1;
        end
      end
    end
  end

  rvm_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(FlitW)
  ) u_buffer (
      .clk         (clk),
      .read_enable (read_valid),
      .read_addr   (read_entry),
      .read_data   (read_data),
      .write_enable(in_valid),
      .write_addr  (write_entry),
      .write_data  (in_flit)
  );

  assign read_flit   = flit_t'(read_data);
  assign in_credit   = credit_q;
  assign head_valid  = is_head;
  assign entry_dest  = dest;
  assign entry_age   = age;
  assign entry_older = older;

`ifndef SYNTHESIS
  logic [  Depth-1:0] queued;
  logic               order_broken;
  logic [NUM_OUT-1:0] heads_ok;

  // every queued entry older than the popped one in the same queue
  always_comb begin
    queued = valid;
    if (read_valid) queued[read_entry] = 1'b0;
    order_broken = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (queued[e] && e != int'(pop_entry) && dest[e] == dest[pop_entry]) begin
        if (older[pop_entry][e]) order_broken = 1'b1;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_OUT; v++) begin
      logic [Depth-1:0] queue_heads;
      for (int e = 0; e < Depth; e++) queue_heads[e] = is_head[e] && dest[e] == OutW'(v);
      heads_ok[v] = voq_busy[v] ? $onehot(queue_heads) : queue_heads == '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> free != '0)
  else $error("rvm_xbar_voq: flit into a full buffer");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop) && pop_valid == (pop != '0))
  else $error("rvm_xbar_voq: pop of more than one entry");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> is_head[pop_entry])
  else $error("rvm_xbar_voq: pop of an entry that is not a queue head");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !order_broken)
  else $error("rvm_xbar_voq: pop overtakes an older flit of its queue");
  assert property (@(posedge clk) disable iff (!rst_n) &heads_ok)
  else $error("rvm_xbar_voq: queue head lost or doubled");
  assert property (@(posedge clk) disable iff (!rst_n) (is_head & ~valid) == '0)
  else $error("rvm_xbar_voq: head on a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_dest))
  else $error("rvm_xbar_voq: unknown destination");
`endif

endmodule
