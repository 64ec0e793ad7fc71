module rvm_err_log
  import rvm_pkg::*;
#(
    parameter  int unsigned SOURCES = 32,
    localparam int unsigned LostW   = $clog2(SOURCES * ((1 << RVM_ERR_DROP_W) - 1) + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [SOURCES-1:0] in_valid,
    output logic          [SOURCES-1:0] in_ready,
    input  rvm_err_rec_t                in_rec    [SOURCES],
    input  rvm_err_drop_t               in_dropped[SOURCES],
    output logic                        out_valid,
    input  logic                        out_ready,
    output rvm_err_rec_t                out_rec,
    output logic          [  LostW-1:0] lost
);

  localparam int unsigned IndexW = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned BufferDepth = 2;
  localparam int unsigned FillW = $clog2(BufferDepth + 1);

  logic          [ IndexW-1:0] last_grant;
  logic          [ IndexW-1:0] grant;
  logic                        grant_valid;
  logic          [SOURCES-1:0] after_last;
  logic          [ IndexW-1:0] granted;
  logic                        take;
  logic                        pop;
  logic          [  FillW-1:0] fill;
  logic          [  FillW-1:0] next_fill;
  logic                        room;
  logic                        buffer_ready;
  rvm_err_drop_t               dropped      [SOURCES];
  logic          [  LostW-1:0] lost_sum;

  // round-robin pick, first requester after the last grant
  always_comb begin
    for (int unsigned i = 0; i < SOURCES; i++) begin
      after_last[i] = in_valid[i] && (IndexW'(i) > last_grant);
    end
  end

  always_comb begin
    grant = '0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (in_valid[i]) grant = IndexW'(i);
    end
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (after_last[i]) grant = IndexW'(i);
    end
  end

  assign grant_valid = |in_valid;

  // Ready is granted a cycle ahead from a register, so no source sees a path through the
  // arbiter. It goes out only when the buffer has room without a pop in the next cycle, and it
  // may reach a source whose record was just taken and that has no other, which wastes the slot.
  assign take        = |(in_valid & in_ready);
  assign pop         = out_valid && out_ready;
  assign next_fill   = fill + FillW'(take) - FillW'(pop);
  assign room        = next_fill < FillW'(BufferDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready   <= '0;
      granted    <= '0;
      last_grant <= IndexW'(SOURCES - 1);
    end else begin
      in_ready <= '0;
      if (room && grant_valid) begin
        in_ready[grant] <= 1'b1;
        granted         <= grant;
        last_grant      <= grant;
      end
    end
  end

  // output buffer
  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(BufferDepth)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(buffer_ready),
      .push_data (in_rec[granted]),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_rec),
      .count     (fill)
  );

  // source drops, summed one cycle after they are registered
  always_comb begin
    lost_sum = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      lost_sum = lost_sum + LostW'(dropped[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SOURCES; i++) dropped[i] <= '0;
      lost <= '0;
    end else begin
      dropped <= in_dropped;
      lost    <= lost_sum;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("rvm_err_log: record withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(out_rec))
  else $error("rvm_err_log: record changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready))
  else $error("rvm_err_log: more than one source taken");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> buffer_ready)
  else $error("rvm_err_log: record taken into a full buffer");

  for (genvar i = 0; i < SOURCES; i++) begin : gen_source_check
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid[i] && !in_ready[i] |=> in_valid[i])
    else $error("rvm_err_log: source %0d dropped a record", i);
  end
`endif

endmodule
