module rvm_l2_replay
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                                          push,
    input  req_flit_t                                     push_flit,
    input  logic                                          pop,
    output logic                                          head_valid,
    output req_flit_t                                     head_flit,
    output logic      [$clog2(CFG.l2_replay_depth+1)-1:0] count,
    input  logic                                          issue,
    input  logic                                          head_issued,

    // the entry behind the head, offered while the head is in the update stage
    output logic head_behind,
    output logic squash,

    // an older request to the line is waiting
    input  rvm_line_t lookup_line,
    output logic      lookup_hit,

    // a fill beat of a sector failed, which ends the atomics that wait for it
    input  logic            failed_valid,
    input  rvm_line_t       failed_line,
    input  logic      [1:0] failed_sector,
    output logic            head_failed
);

  localparam int unsigned Depth = CFG.l2_replay_depth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned FlitW = $bits(req_flit_t);

  logic      [  PtrW-1:0] head;
  logic      [  PtrW-1:0] tail;
  logic      [CountW-1:0] fill;
  logic      [ Depth-1:0] occupied;
  rvm_line_t [ Depth-1:0] line;
  logic      [  PtrW-1:0] read_addr;
  logic      [  PtrW-1:0] read_ptr;
  logic                   read_clean;
  logic                   head_in_update;
  logic                   offer_head;
  logic                   offer_behind;
  logic                   issued_behind;
  logic                   popped;
  logic      [  PtrW-1:0] behind;
  logic      [ FlitW-1:0] read_data;
  logic                   pushed;
  logic      [  PtrW-1:0] tail_now;
  logic      [CountW-1:0] fill_now;

  // sector and failed fill of every entry
  logic      [       1:0] sector         [Depth];
  logic                   failed         [Depth];

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A push is added to the tail and the fill one cycle late, because it is decided late in the
  // update stage. The entry is written at once, and every use takes the tail and fill with the
  // late push added.
  assign tail_now = pushed ? next_ptr(tail) : tail;
  assign fill_now = fill + CountW'(pushed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head          <= '0;
      tail          <= '0;
      fill          <= '0;
      pushed        <= 1'b0;
      line          <= '0;
      sector        <= '{default: '0};
      failed        <= '{default: 1'b0};
      read_ptr      <= '0;
      read_clean    <= 1'b0;
      issued_behind <= 1'b0;
      popped        <= 1'b0;
    end else begin
      // the free slot at the tail takes the line, sector and failed flag of every pass, because the
      // push is decided late in the update stage, and a pass is pushed only while the queue has room
      if (fill_now != CountW'(Depth)) begin
        line[tail_now] <= push_flit.line;
        sector[tail_now] <= push_flit.sector;
        failed[tail_now] <= failed_valid && push_flit.line == failed_line
                            && push_flit.sector == failed_sector;
      end
      // a failed beat marks the waiting entries of its sector
      for (int i = 0; i < Depth; i++) begin
        if (occupied[i] && failed_valid && line[i] == failed_line && sector[i] == failed_sector) begin
          failed[i] <= 1'b1;
        end
      end
      if (pop) head <= next_ptr(head);
      tail          <= tail_now;
      pushed        <= push;
      fill          <= pop ? fill_now - 1'b1 : fill_now;
      read_ptr      <= read_addr;
      read_clean    <= !(push && tail_now == read_addr);
      issued_behind <= issue && offer_behind;
      popped        <= pop;
    end
  end

  // An entry issued behind the head is squashed in the update stage when the head has stayed, so
  // the two never swap. Only the head's pass can pop, and a squashed pass stays in the queue.
  assign squash = issued_behind && !popped;
  assign behind = next_ptr(head);
  assign head_in_update = head_issued && !squash;

  // payload in ram, read at the head every cycle. While the head is in the update stage the entry
  // behind it is read instead, and an issue reads the entry behind the one issued, so a run of
  // entries can issue back to back. If the head stays, the head is read again
  always_comb begin
    if (issue) read_addr = next_ptr(read_ptr);
    else if (head_in_update) read_addr = behind;
    else read_addr = head;
  end

  rvm_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(FlitW)
  ) u_ram (
      .clk         (clk),
      .read_enable (1'b1),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .write_enable(push),
      .write_addr  (tail_now),
      .write_data  (push_flit)
  );

  assign offer_head = occupied[read_ptr] && read_ptr == head && !head_in_update && read_clean;
  assign offer_behind = occupied[read_ptr] && read_ptr == behind && head_in_update && read_clean;
  assign head_valid = offer_head || offer_behind;
  assign head_behind = offer_behind;
  assign head_flit = read_data;
  assign count = fill_now;

  // only the head can be in the update stage without being squashed
  assign head_failed = failed[head];

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      occupied[i] = (PtrW'(i) >= head ? CountW'(PtrW'(i) - head) : CountW'(i + Depth) - CountW'(head))
                  < fill_now;
    end
  end

  always_comb begin
    lookup_hit = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (occupied[i] && line[i] == lookup_line) lookup_hit = 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fill_now != CountW'(Depth))
  else $error("rvm_l2_replay: push into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fill_now != '0)
  else $error("rvm_l2_replay: pop of an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> occupied[read_ptr] && head_flit.line == line[read_ptr])
  else $error("rvm_l2_replay: offered flit read from another entry than its own");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> head_valid)
  else $error("rvm_l2_replay: issue without an offered entry");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_in_update)
  else $error("rvm_l2_replay: pop by a pass other than the head");
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> head_issued)
  else $error("rvm_l2_replay: squashed entry is not in the update stage");
`endif

endmodule
