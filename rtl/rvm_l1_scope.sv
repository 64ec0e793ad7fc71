module rvm_l1_scope
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic l2_ready,

    // counts and fences from the coalescer
    input  logic                           count_valid,
    input  rvm_warp_t                      count_warp,
    input  logic       [              5:0] count_writes,
    input  logic                           count_read,
    input  logic                           fence_valid,
    input  rvm_warp_t                      fence_warp,
    input  rvm_scope_e                     fence_scope_in,
    input  rvm_sem_e                       fence_sem_in,
    input  logic       [CFG.num_warps-1:0] unsent,
    output logic       [CFG.num_warps-1:0] fence_open,

    // write acknowledgments and atomic responses, one per response port
    input logic      [1:0] ack_valid,
    input rvm_warp_t       ack_warp [2],
    input logic      [1:0] ack_error,

    // loads and atomics returned to the sm
    input logic      read_done_valid,
    input rvm_warp_t read_done_warp,

    // fence completions, a mask of warps taken together
    output logic [CFG.num_warps-1:0] fence_done,
    output logic [CFG.num_warps-1:0] fence_error,
    input  logic [CFG.num_warps-1:0] fence_taken,

    // flash invalidation and system invalidates
    output logic                   invalidate,
    output logic                   sysinv_valid,
    input  logic                   sysinv_ready,
    output logic [RVM_SLICE_W-1:0] sysinv_slice,
    input  logic [            1:0] sysinv_ack,

    // modes
    input  logic            mode_request,
    output logic            mode_applied,
    input  logic      [2:0] carve_ways_shadow,
    input  rvm_addr_t       aperture_base_shadow,
    input  rvm_addr_t       aperture_limit_shadow,
    output logic      [2:0] carve_ways,
    output rvm_addr_t       aperture_base,
    output rvm_addr_t       aperture_limit,
    output logic            hold,
    output logic            writes_idle,
    input  logic            l1_idle
);

  localparam int unsigned Warps = CFG.num_warps;
  localparam int unsigned Slices = CFG.num_slices;
  localparam int unsigned CountW = 12;
  localparam int unsigned AckW = RVM_SLICE_W + 1;
  localparam logic [2:0] CarveReset = 3'd4;

  typedef enum logic [2:0] {
    FENCE_IDLE,
    FENCE_QUEUED,
    FENCE_RELEASE,
    FENCE_ACQUIRE,
    FENCE_SYSTEM,
    FENCE_CLEAR,
    FENCE_DONE
  } fence_phase_e;

  typedef enum logic [1:0] {
    SYSINV_IDLE,
    SYSINV_SEND,
    SYSINV_WAIT
  } sysinv_state_e;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_SETTLE,
    MODE_DRAIN
  } mode_state_e;

  // lowest set bit through a log-depth prefix or
  function automatic logic [Warps-1:0] lowest(input logic [Warps-1:0] request);
    logic [Warps-1:0] below;
    below = request << 1;
    for (int step = 1; step < Warps; step = step * 2) below = below | (below << step);
    return request & ~below;
  endfunction

  // requests at or above first go ahead
  function automatic logic [Warps-1:0] round_robin(input logic [Warps-1:0] request,
                                                   input logic [RVM_WARP_W-1:0] first);
    logic [Warps-1:0] upper;
    for (int w = 0; w < Warps; w++) upper[w] = request[w] && (w >= int'(first));
    return (upper != '0) ? lowest(upper) : lowest(request);
  endfunction

  function automatic logic [RVM_WARP_W-1:0] encode(input logic [Warps-1:0] onehot);
    logic [RVM_WARP_W-1:0] index;
    for (int bit_index = 0; bit_index < RVM_WARP_W; bit_index++) begin
      logic [Warps-1:0] column;
      for (int w = 0; w < Warps; w++) column[w] = onehot[w] && (((w >> bit_index) & 1) != 0);
      index[bit_index] = |column;
    end
    return index;
  endfunction

  // per-warp state
  logic         [Warps-1:0][CountW-1:0] writes;
  logic         [Warps-1:0][CountW-1:0] reads;
  logic         [Warps-1:0]             sticky;
  fence_phase_e [Warps-1:0]             phase;
  rvm_scope_e   [Warps-1:0]             fence_scope;
  rvm_sem_e     [Warps-1:0]             fence_sem;
  logic         [Warps-1:0]             write_failed;

  // release and acquire conditions
  logic         [Warps-1:0]             writes_zero;
  logic         [Warps-1:0]             reads_zero;
  logic         [Warps-1:0]             release_point;
  logic         [Warps-1:0]             device_clear;
  logic         [Warps-1:0]             system_wait;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      writes_zero[w] = (writes[w] == '0);
      reads_zero[w] = (reads[w] == '0);
      release_point[w] = (phase[w] == FENCE_RELEASE) && writes_zero[w] && reads_zero[w];
      device_clear[w] = (phase[w] == FENCE_ACQUIRE) && reads_zero[w] &&
          (fence_scope[w] == RVM_SCOPE_DEV);
      system_wait[w] = (phase[w] == FENCE_SYSTEM);
      fence_done[w] = (phase[w] == FENCE_DONE);
      fence_error[w] = fence_done[w] && write_failed[w];
    end
  end

  // system invalidation, one warp at a time
  sysinv_state_e                  sysinv_state;
  logic          [RVM_WARP_W-1:0] sysinv_owner;
  logic          [      AckW-1:0] sysinv_acks;
  logic                           sysinv_start;
  logic                           sysinv_finish;
  logic          [RVM_WARP_W-1:0] sysinv_pick;

  // round robin from the warp after the last owner, so that two warps cannot lock out a third
  assign sysinv_pick   = encode(round_robin(system_wait, sysinv_owner + 1'b1));

  assign sysinv_start  = (sysinv_state == SYSINV_IDLE) && (system_wait != '0);
  assign sysinv_finish = (sysinv_state == SYSINV_WAIT) && (sysinv_acks == AckW'(Slices));
  assign sysinv_valid  = (sysinv_state == SYSINV_SEND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sysinv_state <= SYSINV_IDLE;
      sysinv_owner <= '0;
      sysinv_slice <= '0;
      sysinv_acks  <= '0;
    end else begin
      sysinv_acks <= sysinv_acks + AckW'(sysinv_ack[0]) + AckW'(sysinv_ack[1]);
      unique case (sysinv_state)
        SYSINV_IDLE: begin
          if (sysinv_start) begin
            sysinv_state <= SYSINV_SEND;
            sysinv_owner <= sysinv_pick;
            sysinv_slice <= '0;
          end
        end
        SYSINV_SEND: begin
          if (sysinv_ready) begin
            sysinv_slice <= sysinv_slice + 1'b1;
            if (32'(sysinv_slice) == Slices - 1) sysinv_state <= SYSINV_WAIT;
          end
        end
        default: begin
          if (sysinv_finish) begin
            sysinv_state <= SYSINV_IDLE;
            sysinv_acks  <= '0;
          end
        end
      endcase
    end
  end

  // per-warp counters and fence phases
  logic [Warps-1:0][CountW-1:0] add_writes;
  logic [Warps-1:0][       1:0] ack_hits;
  logic [Warps-1:0]             add_read;
  logic [Warps-1:0]             sub_read;
  logic [Warps-1:0]             ack_error_hit;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      add_writes[w] = (count_valid && count_warp == RVM_WARP_W'(w)) ? CountW'(count_writes) : '0;
      ack_hits[w] = 2'(ack_valid[0] && ack_warp[0] == RVM_WARP_W'(w)) +
          2'(ack_valid[1] && ack_warp[1] == RVM_WARP_W'(w));
      add_read[w] = count_valid && count_read && count_warp == RVM_WARP_W'(w);
      sub_read[w] = read_done_valid && read_done_warp == RVM_WARP_W'(w);
      ack_error_hit[w] = (ack_valid[0] && ack_error[0] && ack_warp[0] == RVM_WARP_W'(w)) ||
          (ack_valid[1] && ack_error[1] && ack_warp[1] == RVM_WARP_W'(w));
    end
  end

  logic invalidate_next;
  logic mode_apply;

  assign invalidate_next = (device_clear != '0) || sysinv_finish || mode_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes <= '0;
      reads <= '0;
      sticky <= '0;
      phase <= '{default: FENCE_IDLE};
      fence_scope <= '{default: RVM_SCOPE_WG};
      fence_sem <= '{default: RVM_SEM_ACQUIRE};
      write_failed <= '0;
      fence_open <= '0;
      invalidate <= 1'b0;
    end else begin
      invalidate <= invalidate_next;
      for (int w = 0; w < Warps; w++) begin
        writes[w] <= writes[w] + add_writes[w] - CountW'(ack_hits[w]);
        reads[w]  <= reads[w] + CountW'(add_read[w]) - CountW'(sub_read[w]);

        // fence steps. A fence enters the scope engine when the port accepts it and waits in
        // FENCE_QUEUED until its warp's earlier requests have left the coalescer and are counted.
        unique case (phase[w])
          FENCE_QUEUED: begin
            if (!unsent[w]) begin
              if (fence_scope[w] == RVM_SCOPE_WG) phase[w] <= FENCE_DONE;
              else if (fence_sem[w] == RVM_SEM_ACQUIRE) phase[w] <= FENCE_ACQUIRE;
              else phase[w] <= FENCE_RELEASE;
            end
          end
          FENCE_RELEASE: begin
            if (release_point[w]) begin
              write_failed[w] <= sticky[w];
              sticky[w] <= 1'b0;
              phase[w] <= (fence_sem[w] == RVM_SEM_ACQ_REL) ? FENCE_ACQUIRE : FENCE_DONE;
            end
          end
          FENCE_ACQUIRE: begin
            if (device_clear[w]) phase[w] <= FENCE_CLEAR;
            else if (reads_zero[w]) phase[w] <= FENCE_SYSTEM;
          end
          FENCE_SYSTEM: begin
            if (sysinv_finish && sysinv_owner == RVM_WARP_W'(w)) phase[w] <= FENCE_CLEAR;
          end
          // the clear is in this cycle, the completion goes out from the next one on
          FENCE_CLEAR: phase[w] <= FENCE_DONE;
          FENCE_DONE: begin
            if (fence_taken[w]) begin
              phase[w] <= FENCE_IDLE;
              fence_open[w] <= 1'b0;
            end
          end
          default: begin
            if (fence_valid && fence_warp == RVM_WARP_W'(w)) begin
              fence_open[w] <= 1'b1;
              fence_scope[w] <= fence_scope_in;
              fence_sem[w] <= fence_sem_in;
              write_failed[w] <= 1'b0;
              phase[w] <= FENCE_QUEUED;
            end
          end
        endcase

        // errors after the release point belong to the next release
        if (ack_error_hit[w]) sticky[w] <= 1'b1;
      end
    end
  end

  // carve-out and aperture apply at drain
  mode_state_e mode_state;
  logic        fences_idle;

  always_comb begin
    fences_idle = (sysinv_state == SYSINV_IDLE);
    writes_idle = 1'b1;
    for (int w = 0; w < Warps; w++) begin
      if (phase[w] != FENCE_IDLE) fences_idle = 1'b0;
      if (!writes_zero[w]) writes_idle = 1'b0;
    end
  end

  assign mode_apply = (mode_state == MODE_DRAIN) && l1_idle && fences_idle && writes_idle;
  // the port stays held in reset and in the first cycle after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign hold = !running || (mode_state != MODE_IDLE) || !l2_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_state <= MODE_IDLE;
      mode_applied <= 1'b0;
      carve_ways <= CarveReset;
      aperture_base <= '0;
      aperture_limit <= '1;
    end else begin
      mode_applied <= mode_apply;
      unique case (mode_state)
        MODE_IDLE: begin
          // the request stays up for one cycle after the apply pulse
          if (mode_request && !mode_applied) mode_state <= MODE_SETTLE;
        end
        MODE_SETTLE: mode_state <= MODE_DRAIN;
        default: begin
          if (mode_apply) begin
            mode_state <= MODE_IDLE;
            carve_ways <= carve_ways_shadow;
            aperture_base <= aperture_base_shadow;
            aperture_limit <= aperture_limit_shadow;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [Warps-1:0] write_underflow;
  logic [Warps-1:0] read_underflow;
  logic [Warps-1:0] write_overflow;
  logic [Warps-1:0] read_overflow;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      write_underflow[w] = ({1'b0, writes[w]} + {1'b0, add_writes[w]}) < (CountW + 1)'(ack_hits[w]);
      write_overflow[w] = ({1'b0, writes[w]} + {1'b0, add_writes[w]} - (CountW + 1)'(ack_hits[w])) >
          (CountW + 1)'({CountW{1'b1}});
      read_underflow[w] = reads_zero[w] && !add_read[w] && sub_read[w];
      read_overflow[w] = (reads[w] == '1) && add_read[w] && !sub_read[w];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) write_underflow == '0)
  else $error("rvm_l1_scope: acknowledgment without an outstanding write");
  assert property (@(posedge clk) disable iff (!rst_n) write_overflow == '0)
  else $error("rvm_l1_scope: write counter overflow");
  assert property (@(posedge clk) disable iff (!rst_n) read_underflow == '0)
  else $error("rvm_l1_scope: returned read without an outstanding read");
  assert property (@(posedge clk) disable iff (!rst_n) read_overflow == '0)
  else $error("rvm_l1_scope: read counter overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid |-> 32'(fence_warp) < Warps && phase[fence_warp] == FENCE_IDLE &&
      !fence_open[fence_warp] && fence_scope_in != RVM_SCOPE_RESERVED &&
      fence_sem_in != RVM_SEM_RESERVED)
  else $error("rvm_l1_scope: malformed or second fence of a warp accepted");
  assert property (@(posedge clk) disable iff (!rst_n) (fence_taken & ~fence_done) == '0)
  else $error("rvm_l1_scope: completion taken for a fence that is not done");
  assert property (@(posedge clk) disable iff (!rst_n)
      sysinv_valid && !sysinv_ready |=> sysinv_valid && $stable(
      sysinv_slice
  ))
  else $error("rvm_l1_scope: system invalidate changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      sysinv_ack != '0 |-> sysinv_state != SYSINV_IDLE)
  else $error("rvm_l1_scope: system invalidate acknowledgment while none is pending");
  assert property (@(posedge clk) disable iff (!rst_n) sysinv_acks <= AckW'(Slices))
  else $error("rvm_l1_scope: more system invalidate acknowledgments than slices");
  assert property (@(posedge clk) disable iff (!rst_n) (fence_done & ~fence_open) == '0)
  else $error("rvm_l1_scope: completion of a fence that is not open");
  assert property (@(posedge clk) disable iff (!rst_n) mode_apply |-> l1_idle && writes_idle)
  else $error("rvm_l1_scope: mode applied before drain");
`endif

endmodule
