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

    output logic [Depth-1:0]              entry_head,
    output logic [Depth-1:0]              entry_second,
    output logic [Depth-1:0][NUM_OUT-1:0] entry_dest,
    output logic [Depth-1:0][  Depth-1:0] entry_older,

    output logic [NUM_OUT-1:0]           head_valid,
    output logic [NUM_OUT-1:0][AgeW-1:0] head_age,
    output logic [NUM_OUT-1:0]           second_valid,
    output logic [NUM_OUT-1:0][AgeW-1:0] second_age,

    input  logic              pop_valid,
    input  logic  [Depth-1:0] pop,
    output flit_t             read_flit
);

  localparam int unsigned FlitW = $bits(flit_t);

  function automatic logic [AgeW-1:0] age_step(input logic [AgeW-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  // entry state
  logic [  Depth-1:0]              valid;
  logic [  Depth-1:0]              is_head;
  logic [  Depth-1:0]              is_second;
  logic [  Depth-1:0]              has_next;
  logic [  Depth-1:0][ EntryW-1:0] next_entry;
  logic [  Depth-1:0][   OutW-1:0] dest;
  logic [  Depth-1:0][NUM_OUT-1:0] dest_onehot;
  logic [  Depth-1:0][   AgeW-1:0] age;
  logic [  Depth-1:0][  Depth-1:0] older;

  // per destination queue state
  logic [NUM_OUT-1:0]              voq_busy;
  logic [NUM_OUT-1:0][ EntryW-1:0] voq_tail;
  logic [NUM_OUT-1:0]              queue_head;
  logic [NUM_OUT-1:0][   AgeW-1:0] queue_head_age;
  logic [NUM_OUT-1:0]              queue_second;
  logic [NUM_OUT-1:0][   AgeW-1:0] queue_second_age;

  logic                            credit_q;
  logic [  FlitW-1:0]              read_data;

  logic [  Depth-1:0]              free;
  logic [  Depth-1:0]              free_first;
  logic [ EntryW-1:0]              write_entry;
  logic [ EntryW-1:0]              pop_entry;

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

  // the popped head, the entry behind it and the one behind that
  logic [  OutW-1:0] pop_dest;
  logic              pop_has_second;
  logic [EntryW-1:0] second_entry;
  logic              pop_has_third;
  logic [EntryW-1:0] third_entry;
  logic [  AgeW-1:0] third_age;

  assign pop_dest       = dest[pop_entry];
  assign pop_has_second = has_next[pop_entry];
  assign second_entry   = next_entry[pop_entry];
  assign pop_has_third  = pop_has_second && has_next[second_entry];
  assign third_entry    = next_entry[second_entry];
  assign third_age      = age[third_entry];

  // where an arrival lands in its queue after this cycle's pop
  logic arrival_popped_queue;
  logic arrival_head;
  logic arrival_second;

  assign arrival_popped_queue = pop_valid && pop_dest == in_dest;
  assign arrival_head = !voq_busy[in_dest] || (arrival_popped_queue && !pop_has_second);
  assign arrival_second = !arrival_head && (arrival_popped_queue ? !pop_has_third :
                                                                   !queue_second[in_dest]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid            <= '0;
      is_head          <= '0;
      is_second        <= '0;
      has_next         <= '0;
      next_entry       <= '0;
      dest             <= '0;
      dest_onehot      <= '0;
      age              <= '0;
      older            <= '0;
      voq_busy         <= '0;
      voq_tail         <= '0;
      queue_head       <= '0;
      queue_head_age   <= '0;
      queue_second     <= '0;
      queue_second_age <= '0;
      credit_q         <= 1'b0;
    end else begin
      // ageing
      for (int e = 0; e < Depth; e++) begin
        if (valid[e]) age[e] <= age_step(age[e]);
      end
      for (int q = 0; q < NUM_OUT; q++) begin
        queue_head_age[q]   <= age_step(queue_head_age[q]);
        queue_second_age[q] <= age_step(queue_second_age[q]);
      end

      // granted head leaves, the entry behind it moves up
      if (pop_valid) begin
        valid[pop_entry]   <= 1'b0;
        is_head[pop_entry] <= 1'b0;
        if (pop_has_second) begin
          is_head[second_entry]    <= 1'b1;
          is_second[second_entry]  <= 1'b0;
          queue_head_age[pop_dest] <= age_step(queue_second_age[pop_dest]);
        end else begin
          voq_busy[pop_dest]   <= 1'b0;
          queue_head[pop_dest] <= 1'b0;
        end
        if (pop_has_third) begin
          is_second[third_entry]     <= 1'b1;
          queue_second_age[pop_dest] <= age_step(third_age);
        end else begin
          queue_second[pop_dest] <= 1'b0;
        end
      end
      credit_q <= pop_valid;

      // arrival joins the tail of its queue
      if (in_valid) begin
        valid[write_entry]       <= 1'b1;
        dest[write_entry]        <= in_dest;
        dest_onehot[write_entry] <= NUM_OUT'(1) << in_dest;
        age[write_entry]         <= '0;
        has_next[write_entry]    <= 1'b0;
        is_head[write_entry]     <= arrival_head;
        is_second[write_entry]   <= arrival_second;
        for (int e = 0; e < Depth; e++) begin
          if (e != int'(write_entry)) begin
            older[e][write_entry] <= 1'b1;
            older[write_entry][e] <= 1'b0;
          end
        end
        voq_busy[in_dest] <= 1'b1;
        voq_tail[in_dest] <= write_entry;
        if (arrival_head) begin
          queue_head[in_dest]     <= 1'b1;
          queue_head_age[in_dest] <= '0;
        end else begin
          next_entry[voq_tail[in_dest]] <= write_entry;
          has_next[voq_tail[in_dest]]   <= 1'b1;
        end
        if (arrival_second) begin
          queue_second[in_dest]     <= 1'b1;
          queue_second_age[in_dest] <= '0;
        end
      end
    end
  end

  // The row is read in the pop cycle and freed at its end, so a new flit can take it from the
  // next cycle on without meeting the read.
  rvm_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(FlitW)
  ) u_buffer (
      .clk         (clk),
      .read_enable (pop_valid),
      .read_addr   (pop_entry),
      .read_data   (read_data),
      .write_enable(in_valid),
      .write_addr  (write_entry),
      .write_data  (in_flit)
  );

  assign read_flit    = flit_t'(read_data);
  assign in_credit    = credit_q;
  assign entry_head   = is_head;
  assign entry_second = is_second;
  assign entry_dest   = dest_onehot;
  assign entry_older  = older;
  assign head_valid   = queue_head;
  assign head_age     = queue_head_age;
  assign second_valid = queue_second;
  assign second_age   = queue_second_age;

`ifndef SYNTHESIS
  logic               order_broken;
  logic [NUM_OUT-1:0] queues_ok;

  // an entry of the popped queue that arrived before the popped one
  always_comb begin
    order_broken = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (valid[e] && e != int'(pop_entry) && dest[e] == pop_dest && older[e][pop_entry]) begin
        order_broken = 1'b1;
      end
    end
  end

  // queue registers agree with the entries
  always_comb begin
    for (int q = 0; q < NUM_OUT; q++) begin
      logic [Depth-1:0] heads;
      logic [Depth-1:0] seconds;
      logic             ages_ok;
      ages_ok = 1'b1;
      for (int e = 0; e < Depth; e++) begin
        heads[e]   = is_head[e] && dest[e] == OutW'(q);
        seconds[e] = is_second[e] && dest[e] == OutW'(q);
        if (heads[e] && age[e] != queue_head_age[q]) ages_ok = 1'b0;
        if (seconds[e] && age[e] != queue_second_age[q]) ages_ok = 1'b0;
      end
      queues_ok[q] = ages_ok && (voq_busy[q] == queue_head[q]) &&
          (queue_head[q] ? $onehot(heads) : heads == '0) &&
          (queue_second[q] ? $onehot(seconds) : seconds == '0) &&
          (!queue_second[q] || queue_head[q]);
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
  assert property (@(posedge clk) disable iff (!rst_n) &queues_ok)
  else $error("rvm_xbar_voq: queue head or second registers disagree with the entries");
  assert property (@(posedge clk) disable iff (!rst_n) ((is_head | is_second) & ~valid) == '0)
  else $error("rvm_xbar_voq: head or second on a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) (is_head & is_second) == '0)
  else $error("rvm_xbar_voq: entry both head and second");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_dest))
  else $error("rvm_xbar_voq: unknown destination");
`endif

endmodule
