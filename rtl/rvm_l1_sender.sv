module rvm_l1_sender
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned FreeW = $clog2(DEPTH + 1),
    localparam int unsigned SlotW = $clog2(CFG.l1_amo_slots)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,
    input logic                hash_select,

    // flits decided in H
    input  logic                                      push_valid,
    output logic                          [FreeW-1:0] free_count,
    input  rvm_l1_pipe_pkg::rvm_l1_send_t             push_flit,

    // system invalidates from the scope engine
    input  logic                   sysinv_valid,
    output logic                   sysinv_ready,
    input  logic [RVM_SLICE_W-1:0] sysinv_slice,

    // request network
    output logic          net_req_valid,
    output rvm_req_flit_t net_req,
    input  logic          net_req_credit,

    // atomic responses, one per response port
    input  logic      [      1:0] amo_rsp_valid,
    input  logic      [SlotW-1:0] amo_rsp_slot  [2],
    input  rvm_err_e              amo_rsp_status[2],
    input  logic      [    127:0] amo_rsp_data  [2],
    output rvm_warp_t             amo_rsp_warp  [2],

    // store and atomic beats toward the beat arbiter, which holds a beat that waits
    output logic                                store_beat_valid,
    input  logic                                store_beat_ready,
    output rvm_l1_pipe_pkg::rvm_l1_store_beat_t store_beat,
    output logic                                amo_beat_valid,
    input  logic                                amo_beat_ready,
    output rvm_l1_pipe_pkg::rvm_l1_amo_beat_t   amo_beat,
    input  logic                                beat_offered,
    input  logic                                beat_locked,

    output logic idle
);

  localparam int unsigned Slots = CFG.l1_amo_slots;
  localparam int unsigned CreditW = $clog2(CFG.xbar_buf_depth + 1);
  localparam int unsigned SliceBits = $clog2(CFG.num_slices);
  localparam int unsigned SetBits = $clog2(CFG.l2_sets);
  localparam logic [RVM_FLIT_ID_W-1:0] SlotBase = RVM_FLIT_ID_W'(32);

  typedef rvm_l1_pipe_pkg::rvm_l1_send_t entry_t;

  typedef rvm_l1_pipe_pkg::rvm_l1_store_beat_t store_done_t;

  entry_t                                                     head;
  logic                                                       head_valid;
  logic                                                       head_pop;
  logic             [$clog2(DEPTH+1)-1:0]                     used;
  logic             [        CreditW-1:0]                     credits;
  logic                                                       can_send;
  logic                                                       send;
  logic                                                       send_sysinv;
  logic                                                       send_head;
  rvm_req_flit_t                                              flit;

  rvm_sector_mask_t                                           sent;
  rvm_sector_mask_t                                           remaining;
  logic             [                1:0]                     sector;
  logic                                                       write_last;
  logic                                                       store_done_valid;
  logic                                                       store_done_ready;
  store_done_t                                                store_done;
  logic                                                       empty_store;
  logic                                                       queue_ready;
  logic             [                1:0]                     store_count;

  logic             [          Slots-1:0]                     slot_busy;
  logic             [          Slots-1:0]                     slot_returned;
  logic             [          Slots-1:0][RVM_PRT_W-1:0]      slot_prt;
  rvm_lane_mask_t   [          Slots-1:0]                     slot_lanes;
  rvm_warp_t        [          Slots-1:0]                     slot_warp;
  logic             [          Slots-1:0][          1:0][4:0] slot_amo_lane;
  logic             [          Slots-1:0][          1:0]      slot_amo_valid;
  rvm_err_e         [          Slots-1:0]                     slot_status;
  logic             [          Slots-1:0][        127:0]      slot_data;
  logic                                                       slot_free_valid;
  logic             [          SlotW-1:0]                     slot_free;
  logic             [          SlotW-1:0]                     amo_beat_slot;
  logic             [          SlotW-1:0]                     locked_slot;
  logic             [          SlotW-1:0]                     returned_slot;
  logic             [          SlotW-1:0]                     slot_rotate;
  logic             [          Slots-1:0]                     slot_upper;

  // queue of flits decided in H
  rvm_l1_queue #(
      .T           (entry_t),
      .DEPTH       (DEPTH),
      .STAGED_WRITE(1'b1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(queue_ready),
      .push_data (push_flit),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (used)
  );

  assign free_count = FreeW'(DEPTH) - FreeW'(used);

  // credits for the crossbar input buffer
  assign can_send   = credits != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CreditW'(CFG.xbar_buf_depth);
    end else begin
      credits <= credits + CreditW'(net_req_credit) - CreditW'(send);
    end
  end

  // sectors of a store leave one flit each, lowest first
  assign remaining = head.sectors & ~sent;

  always_comb begin
    sector = '0;
    for (int index = RVM_SECTORS - 1; index >= 0; index--) begin
      if (remaining[index]) sector = 2'(index);
    end
  end

  assign write_last   = (remaining & ~(RVM_SECTORS'(1) << sector)) == '0;
  assign empty_store  = head_valid && head.kind == RVM_REQ_WRITE && head.sectors == '0;

  // flit choice, system invalidates first
  assign send_sysinv  = sysinv_valid && can_send;
  assign sysinv_ready = send_sysinv;

  always_comb begin
    send_head = 1'b0;
    if (head_valid && can_send && !sysinv_valid) begin
      case (head.kind)
        RVM_REQ_READ:   send_head = 1'b1;
        RVM_REQ_WRITE:  send_head = !empty_store && (!write_last || store_done_ready);
        RVM_REQ_ATOMIC: send_head = slot_free_valid;
        default:        send_head = 1'b0;
      endcase
    end
  end

  assign send = send_sysinv || send_head;
  assign head_pop = (send_head && (head.kind != RVM_REQ_WRITE || write_last))
      || (empty_store && store_done_ready);

  always_comb begin
    flit = '0;
    flit.src = sm_id;
    flit.line = head.line;
    flit.dst = rvm_slice_of(head.line, hash_select, SliceBits, SetBits);
    flit.warp = head.warp;
    flit.scope = head.scope;
    flit.policy = head.policy;
    flit.sys_shared = head.sys_shared;
    flit.kind = head.kind;
    case (head.kind)
      RVM_REQ_READ: begin
        flit.id = head.id;
        flit.sectors = head.sectors;
      end
      RVM_REQ_WRITE: begin
        flit.sector = sector;
        flit.sectors = RVM_SECTORS'(1) << sector;
        flit.byte_mask = head.byte_mask[sector*RVM_SECTOR_BYTES+:RVM_SECTOR_BYTES];
        flit.data = head.data[sector*RVM_SECTOR_BITS+:RVM_SECTOR_BITS];
      end
      default: begin
        flit.id = SlotBase | RVM_FLIT_ID_W'(slot_free);
        flit.sector = sector;
        flit.sectors = head.sectors;
        flit.amo = head.amo;
        flit.amo_wide = head.wide;
        flit.amo_valid = head.amo_valid;
        flit.amo_word = head.amo_word;
        flit.data = head.data[RVM_SECTOR_BITS-1:0];
      end
    endcase
    if (send_sysinv) begin
      flit = '0;
      flit.kind = RVM_REQ_SYSINV;
      flit.src = sm_id;
      flit.dst = sysinv_slice;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_req_valid <= 1'b0;
      net_req       <= '0;
      sent          <= '0;
    end else begin
      net_req_valid <= send;
      if (send) net_req <= flit;
      if (head_pop) begin
        sent <= '0;
      end else if (send_head && head.kind == RVM_REQ_WRITE) begin
        sent <= sent | (RVM_SECTORS'(1) << sector);
      end
    end
  end

  // a store is answered once its last flit has left
  assign store_done_valid = (send_head && head.kind == RVM_REQ_WRITE && write_last)
      || (empty_store && store_done_ready);
  assign store_done = '{prt: head.prt, lanes: head.lanes};

  rvm_fifo #(
      .T    (store_done_t),
      .DEPTH(2)
  ) u_store_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(store_done_valid),
      .push_ready(store_done_ready),
      .push_data (store_done),
      .pop_valid (store_beat_valid),
      .pop_ready (store_beat_ready),
      .pop_data  (store_beat),
      .count     (store_count)
  );

  // atomic return slots, taken when the flit leaves
  assign slot_upper = {Slots{1'b1}} << slot_rotate;

  always_comb begin
    slot_free_valid = 1'b0;
    slot_free = '0;
    amo_beat_valid = 1'b0;
    returned_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_busy[slot]) begin
        slot_free_valid = 1'b1;
        slot_free = SlotW'(slot);
      end
      if (slot_returned[slot]) begin
        amo_beat_valid = 1'b1;
        returned_slot  = SlotW'(slot);
      end
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_returned[slot] && slot_upper[slot]) returned_slot = SlotW'(slot);
    end
  end

  // Returned slots are answered round robin from the slot after the last one answered. A freed
  // low slot takes the next atomic, so a lowest-first choice could pass a waiting slot for good.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rotate <= '0;
    end else if (amo_beat_valid && amo_beat_ready) begin
      slot_rotate <= amo_beat_slot + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy      <= '0;
      slot_returned  <= '0;
      slot_prt       <= '0;
      slot_lanes     <= '0;
      slot_warp      <= '0;
      slot_amo_lane  <= '0;
      slot_amo_valid <= '0;
      slot_status    <= '{default: RVM_ERR_NONE};
      slot_data      <= '0;
    end else begin
      if (send_head && head.kind == RVM_REQ_ATOMIC) begin
        slot_busy[slot_free]      <= 1'b1;
        slot_prt[slot_free]       <= head.prt;
        slot_lanes[slot_free]     <= head.lanes;
        slot_warp[slot_free]      <= head.warp;
        slot_amo_lane[slot_free]  <= head.amo_lane;
        slot_amo_valid[slot_free] <= head.amo_valid;
      end
      for (int port = 0; port < 2; port++) begin
        if (amo_rsp_valid[port]) begin
          slot_returned[amo_rsp_slot[port]] <= 1'b1;
          slot_status[amo_rsp_slot[port]]   <= amo_rsp_status[port];
          slot_data[amo_rsp_slot[port]]     <= amo_rsp_data[port];
        end
      end
      if (amo_beat_valid && amo_beat_ready) begin
        slot_busy[amo_beat_slot]     <= 1'b0;
        slot_returned[amo_beat_slot] <= 1'b0;
      end
    end
  end

  // the arbiter holds a beat that waits, so the slot shown stays the one offered
  assign amo_beat_slot = beat_locked ? locked_slot : returned_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_slot <= '0;
    end else if (beat_offered) begin
      locked_slot <= amo_beat_slot;
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_amo_warp
    assign amo_rsp_warp[port] = slot_warp[amo_rsp_slot[port]];
  end

  always_comb begin
    amo_beat.prt = slot_prt[amo_beat_slot];
    amo_beat.lanes = slot_lanes[amo_beat_slot];
    amo_beat.amo_lane = slot_amo_lane[amo_beat_slot];
    amo_beat.amo_valid = slot_amo_valid[amo_beat_slot];
    amo_beat.status = slot_status[amo_beat_slot];
    amo_beat.data = slot_data[amo_beat_slot];
  end

  assign idle = !head_valid && store_count == '0 && slot_busy == '0;

`ifndef SYNTHESIS
  if (Slots > 32) begin : g_slot_check
    $error("rvm_l1_sender: return slots are numbered 32 to 63");
  end
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_ready)
  else $error("rvm_l1_sender: flit queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CreditW'(CFG.xbar_buf_depth))
  else $error("rvm_l1_sender: more credits than crossbar buffer entries");
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credits != '0)
  else $error("rvm_l1_sender: flit sent without a credit");
  for (genvar port = 0; port < 2; port++) begin : g_rsp_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     amo_rsp_valid[port] |-> slot_busy[amo_rsp_slot[port]]
                                             && !slot_returned[amo_rsp_slot[port]])
    else $error("rvm_l1_sender: atomic response to a slot not waiting");
  end
  assert property (@(posedge clk) disable iff (!rst_n) !(amo_rsp_valid == 2'b11
                   && amo_rsp_slot[0] == amo_rsp_slot[1]))
  else $error("rvm_l1_sender: two responses to one slot");

  // atomic beats of other slots answered while each returned slot waits
  logic [Slots-1:0][SlotW:0] passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (!slot_returned[slot]) passed[slot] <= '0;
        else if (amo_beat_valid && amo_beat_ready && amo_beat_slot != SlotW'(slot)) begin
          passed[slot] <= passed[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_wait_check
    assert property (@(posedge clk) disable iff (!rst_n) passed[slot] < (SlotW + 1)'(Slots))
    else $error("rvm_l1_sender: returned slot %0d passed by %0d others", slot, Slots);
  end
`endif

endmodule
