module rvm_l2_errq
  import rvm_pkg::*;
#(
    parameter int unsigned SOURCES = 4,
    parameter int unsigned DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic          [SOURCES-1:0] rec_valid,
    input  rvm_err_rec_t  [SOURCES-1:0] rec,
    output logic          [SOURCES-1:0] rec_room,
    output rvm_err_drop_t               dropped,

    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned SourceW = $clog2(SOURCES);
  localparam int unsigned Reserve = 3;
  localparam int unsigned DropSumW = $clog2(SOURCES + 1);

  logic         [ SOURCES-1:0]             head_valid;
  logic         [ SOURCES-1:0]             head_take;
  logic         [ SOURCES-1:0]             push_ready;
  rvm_err_rec_t [ SOURCES-1:0]             head;
  logic         [ SOURCES-1:0][CountW-1:0] count;
  logic         [ SourceW-1:0]             last;
  logic                                    load;
  logic         [ SOURCES-1:0]             lost;
  logic         [DropSumW-1:0]             lost_sum;
  logic         [ SOURCES-1:0]             spill;
  logic                                    spill_take;
  rvm_err_rec_t                            spill_rec;
  logic                                    urgent_valid;
  rvm_err_rec_t                            urgent;

  // one queue per source, so a burst from one source cannot push out another's records
  for (genvar i = 0; i < SOURCES; i++) begin : gen_source
    rvm_fifo #(
        .T    (rvm_err_rec_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rec_valid[i] && push_ready[i]),
        .push_ready(push_ready[i]),
        .push_data (rec[i]),
        .pop_valid (head_valid[i]),
        .pop_ready (head_take[i]),
        .pop_data  (head[i]),
        .count     (count[i])
    );

    // room for the records that passes already in flight may still make
    assign rec_room[i] = 32'(count[i]) + Reserve < DEPTH;
  end

  // records of outstanding reads and writes are not bounded by the reserve, a full queue counts them.
  // an uncontained record that meets a full queue goes to the urgent register instead, so that the
  // fatal error it reports is never lost to a burst of ordinary records
  always_comb begin
    lost_sum   = '0;
    spill_take = 1'b0;
    spill_rec  = rec[0];
    for (int i = 0; i < SOURCES; i++) begin
      spill[i] = 1'b0;
      if (rec_valid[i] && !push_ready[i] && rec[i].uncontained && !urgent_valid && !spill_take) begin
        spill[i]   = 1'b1;
        spill_take = 1'b1;
        spill_rec  = rec[i];
      end
      lost[i]  = rec_valid[i] && !push_ready[i] && !spill[i];
      lost_sum = lost_sum + DropSumW'(lost[i]);
    end
  end

  assign dropped = RVM_ERR_DROP_W'(lost_sum);

  // round robin into the output register, behind the urgent record
  assign load = !err_valid || err_ready;

  always_comb begin
    head_take = '0;
    for (int k = SOURCES; k >= 1; k--) begin
      int unsigned source;
      // wrap by compare, so a source count that is not a power of two is still visited in turn
      source = 32'(last) + 32'(k);
      if (source >= SOURCES) source = source - SOURCES;
      if (head_valid[source]) head_take = SOURCES'(1) << source;
    end
    if (!load || urgent_valid) head_take = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid    <= 1'b0;
      err          <= '0;
      last         <= '0;
      urgent_valid <= 1'b0;
      urgent       <= '0;
    end else begin
      if (load && urgent_valid) begin
        err_valid    <= 1'b1;
        err          <= urgent;
        urgent_valid <= 1'b0;
      end else if (load) begin
        err_valid <= head_take != '0;
        for (int i = 0; i < SOURCES; i++) begin
          if (head_take[i]) begin
            err  <= head[i];
            last <= SourceW'(i);
          end
        end
      end
      if (spill_take) begin
        urgent_valid <= 1'b1;
        urgent       <= spill_rec;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lost_sum) < (1 << RVM_ERR_DROP_W))
  else $error("rvm_l2_errq: more records lost in one cycle than the drop count holds");
  assert property (@(posedge clk) disable iff (!rst_n) spill_take |-> !urgent_valid)
  else $error("rvm_l2_errq: urgent record overwritten");
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=> err_valid && $stable(
      err
  ));
`endif

endmodule
