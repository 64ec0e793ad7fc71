module rvm_coalescer_ctrl
  import rvm_pkg::*;
  import rvm_coalescer_pkg::*;
#(
    parameter rvm_cfg_t CFG    = RVM_CFG_DEFAULT,
    parameter type      req_t  = rvm_coalescer_req_t,
    parameter type      lreq_t = rvm_coalescer_lreq_t
) (
    input logic                clk,
    input logic                rst_n,
    input logic [RVM_SM_W-1:0] sm_id,

    // sm request port
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,

    // active modes and port hold from the scope engine
    input  logic      [              2:0] carve_ways,
    input  rvm_addr_t                     aperture_base,
    input  rvm_addr_t                     aperture_limit,
    input  logic                          hold,
    input  logic      [CFG.num_warps-1:0] fence_open,
    output logic      [CFG.num_warps-1:0] unsent,

    // pending request table
    output logic                           prt_alloc_valid,
    input  logic                           prt_alloc_ready,
    input  logic           [RVM_PRT_W-1:0] prt_alloc_index,
    output rvm_prt_entry_t                 prt_alloc_entry,
    output logic                           prt_line_valid,
    output logic           [RVM_PRT_W-1:0] prt_line_index,
    output logic                           prt_line_last,

    // answer for the failed lanes, with the prt and lanes of lreq_head
    output logic                     err_beat_valid,
    input  logic                     err_beat_ready,
    output rvm_err_e [RVM_LANES-1:0] err_beat_lane_err,

    // line requests, without the byte mask and data of the byte lanes
    output logic  lreq_valid,
    input  logic  lreq_ready,
    output lreq_t lreq_head,

    // counts and fences toward the scope engine
    output logic             count_valid,
    output rvm_warp_t        count_warp,
    output logic       [5:0] count_writes,
    output logic             count_read,
    output logic             fence_valid,
    output rvm_warp_t        fence_warp,
    output rvm_scope_e       fence_scope,
    output rvm_sem_e         fence_sem,

    // error record of a malformed request
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err,

    output logic idle,

    // stage loads of the byte lanes
    output logic a_load,
    output logic b_load,
    output logic b_from_a,
    output logic b_from_bad,
    output logic c_load,
    output logic d_load,
    output logic spare_load,
    output logic spare_valid,

    // second stage fields that the byte lanes form the data from
    output rvm_op_e                             c_op,
    output rvm_space_e                          c_space,
    output rvm_size_e                           c_size,
    output rvm_lane_mask_t                      c_lanes,
    output logic           [RVM_LANES-1:0][6:0] c_offset,
    output logic           [          1:0][4:0] c_amo_lane,
    output logic           [          1:0]      c_amo_valid
);

  localparam int unsigned Lanes = RVM_LANES;
  localparam int unsigned LaneW = $clog2(RVM_LANES);
  localparam int unsigned Warps = CFG.num_warps;
  localparam int unsigned ShmChunkW = 4;
  localparam int unsigned RecordDepth = 2;

  typedef enum logic {
    ITEM_LINE,
    ITEM_ERROR
  } item_e;

  // lowest set bit through a log-depth prefix or
  function automatic rvm_lane_mask_t lowest(input rvm_lane_mask_t request);
    rvm_lane_mask_t below;
    below = request << 1;
    for (int step = 1; step < Lanes; step = step * 2) below = below | (below << step);
    return request & ~below;
  endfunction

  function automatic logic [LaneW-1:0] encode(input rvm_lane_mask_t onehot);
    logic [LaneW-1:0] index;
    for (int bit_index = 0; bit_index < LaneW; bit_index++) begin
      rvm_lane_mask_t column;
      for (int lane = 0; lane < Lanes; lane++)
      column[lane] = onehot[lane] && (((lane >> bit_index) & 1) != 0);
      index[bit_index] = |column;
    end
    return index;
  endfunction

  // request checks, done on the port so that the first stage holds checked lanes
  logic                           accept;
  logic                           is_fence;
  logic                           op_reserved;
  logic                           fields_reserved;
  logic                           warp_bad;
  logic                           warp_open;
  logic                           malformed;
  logic                           atomic_bad;
  logic           [          2:0] size_mask;
  logic           [ShmChunkW-1:0] shm_chunks;
  rvm_err_e       [    Lanes-1:0] check_err;
  rvm_lane_mask_t                 check_failed;
  rvm_lane_mask_t                 check_good;

  always_comb begin
    is_fence = (req.op == RVM_OP_FENCE);
    op_reserved = (req.op > RVM_OP_FENCE);
    warp_bad = (32'(req.warp) >= Warps);
    warp_open = !warp_bad && fence_open[req.warp];
    if (is_fence) begin
      fields_reserved = (req.scope == RVM_SCOPE_RESERVED) || (req.sem == RVM_SEM_RESERVED);
    end else begin
      fields_reserved = (req.scope == RVM_SCOPE_RESERVED) || (req.policy == RVM_POL_RESERVED);
    end
    malformed = op_reserved || fields_reserved || warp_bad || warp_open;
    atomic_bad = (req.op == RVM_OP_ATOMIC) &&
        ((req.space == RVM_SPACE_SHARED) || (req.size == RVM_SIZE_1) ||
         (req.size == RVM_SIZE_2) || (req.amo > RVM_AMO_FADD) ||
         ((req.amo == RVM_AMO_FADD) && (req.size == RVM_SIZE_8)));
    size_mask = 3'((4'd1 << req.size) - 4'd1);
    shm_chunks = (32'(carve_ways) >= CFG.l1_ways) ? '0 : ShmChunkW'(CFG.l1_ways - 32'(carve_ways));

    for (int lane = 0; lane < Lanes; lane++) begin
      logic      misalign;
      logic      outside;
      rvm_addr_t addr;
      rvm_addr_t last_byte;
      addr = req.addr[lane];
      last_byte = {addr[RVM_ADDR_W-1:3], addr[2:0] | size_mask};
      misalign = |(addr[2:0] & size_mask);
      if (req.space == RVM_SPACE_SHARED) begin
        outside = (addr[RVM_ADDR_W-1:RVM_SHARED_OFFSET_W] != '0) ||
            (ShmChunkW'(addr[RVM_SHARED_OFFSET_W-1-:2]) >= shm_chunks);
      end else begin
        outside = (addr < aperture_base) || (last_byte > aperture_limit);
      end
      // a malformed request marks inactive lanes too, which gives its beat the request status
      if (malformed) check_err[lane] = RVM_ERR_MALFORMED;
      else if (!req.lane_mask[lane]) check_err[lane] = RVM_ERR_NONE;
      else if (atomic_bad) check_err[lane] = RVM_ERR_ATOMIC;
      else if (misalign) check_err[lane] = RVM_ERR_MISALIGN;
      else if (outside && req.space == RVM_SPACE_SHARED) check_err[lane] = RVM_ERR_SHARED;
      else if (outside) check_err[lane] = RVM_ERR_APERTURE;
      else check_err[lane] = RVM_ERR_NONE;
      check_failed[lane] = req.lane_mask[lane] && (check_err[lane] != RVM_ERR_NONE);
    end
    check_good = req.lane_mask & ~check_failed;
  end

  // port. A fence goes to the scope engine in the cycle it is accepted, so it passes line requests
  // of other warps that are stalled here, also one in the skid register or a malformed fence. The
  // scope engine holds it until its own warp has nothing left in the coalescer. A malformed fence
  // waits in its own register for the first stage, and the port takes no other request meanwhile,
  // to keep the error records in order.
  logic                           a_valid;
  req_t                           a_req;
  rvm_lane_mask_t                 a_failed;
  rvm_lane_mask_t                 a_good;
  rvm_err_e       [    Lanes-1:0] a_err;
  logic                           a_malformed;
  logic                           a_ordered;
  logic                           bad_valid;
  rvm_warp_t                      bad_warp;
  logic           [RVM_TAG_W-1:0] bad_tag;
  logic                           bad_ordered;
  logic                           take_line;
  logic                           take_bad;

  assign req_ready = !hold && (is_fence ? !(malformed && bad_valid) : !(a_valid || bad_valid));
  assign accept = req_valid && req_ready;
  assign take_line = accept && !is_fence;
  assign a_load = take_line && !b_load;
  assign take_bad = accept && is_fence && malformed;

  assign fence_valid = accept && is_fence && !malformed;
  assign fence_warp = req.warp;
  assign fence_scope = req.scope;
  assign fence_sem = req.sem;

  // first stage: checked request, loaded from the skid register, the malformed fence or the port
  logic                           b_valid;
  req_t                           b_req;
  logic           [RVM_PRT_W-1:0] b_prt;
  rvm_lane_mask_t                 b_remaining;
  rvm_lane_mask_t                 b_failed;
  rvm_err_e       [    Lanes-1:0] b_err;
  logic                           b_malformed;
  logic                           b_ordered;
  logic                           b_error_pending;
  logic                           b_free;
  logic                           b_move;
  logic                           b_done;
  req_t                           bad_req;
  req_t                           load_req;
  rvm_lane_mask_t                 load_failed;
  rvm_lane_mask_t                 load_good;
  rvm_err_e       [    Lanes-1:0] load_err;
  logic                           load_malformed;
  logic                           load_ordered;

  always_comb begin
    bad_req = '0;
    bad_req.warp = bad_warp;
    bad_req.tag = bad_tag;
    bad_req.op = RVM_OP_FENCE;

    if (a_valid) begin
      load_req = a_req;
      load_failed = a_failed;
      load_good = a_good;
      load_err = a_err;
      load_malformed = a_malformed;
      load_ordered = a_ordered;
    end else if (bad_valid) begin
      load_req = bad_req;
      load_failed = '0;
      load_good = '0;
      load_err = '{default: RVM_ERR_MALFORMED};
      load_malformed = 1'b1;
      load_ordered = bad_ordered;
    end else begin
      load_req = req;
      load_failed = check_failed;
      load_good = check_good;
      load_err = check_err;
      load_malformed = malformed || (check_failed != '0);
      load_ordered = !warp_open && !warp_bad;
    end
  end

  assign b_load = (a_valid || bad_valid || take_line) && b_free && prt_alloc_ready;
  assign b_from_a = a_valid;
  assign b_from_bad = bad_valid;
  assign prt_alloc_valid = b_load;

  always_comb begin
    prt_alloc_entry.warp = load_req.warp;
    prt_alloc_entry.tag  = load_req.tag;
    prt_alloc_entry.op   = load_req.op;
    prt_alloc_entry.size = load_req.size;
    for (int lane = 0; lane < Lanes; lane++) begin
      prt_alloc_entry.offset[lane] = load_req.addr[lane][RVM_LINE_OFFSET_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      bad_valid <= 1'b0;
    end else begin
      if (a_valid && b_load) a_valid <= 1'b0;
      else if (a_load) a_valid <= 1'b1;
      if (bad_valid && !a_valid && b_load) bad_valid <= 1'b0;
      else if (take_bad) bad_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_req <= req;
      a_failed <= check_failed;
      a_good <= check_good;
      a_err <= check_err;
      a_malformed <= malformed || (check_failed != '0);
      a_ordered <= !warp_open && !warp_bad;
    end
    if (take_bad) begin
      bad_warp <= req.warp;
      bad_tag <= req.tag;
      bad_ordered <= !warp_open && !warp_bad;
    end
  end

  // line grouping: lowest remaining lane leads
  rvm_lane_mask_t                  lead;
  rvm_lane_mask_t                  same_line;
  rvm_lane_mask_t                  same_sector;
  rvm_lane_mask_t                  second;
  rvm_lane_mask_t                  group;
  logic           [RVM_ADDR_W-1:5] lead_addr;
  logic           [     LaneW-1:0] lead_index;
  logic           [     LaneW-1:0] second_index;
  logic                            group_last;

  always_comb begin
    lead = lowest(b_remaining);
    lead_index = encode(lead);
    for (int bit_index = 5; bit_index < RVM_ADDR_W; bit_index++) begin
      rvm_lane_mask_t column;
      for (int lane = 0; lane < Lanes; lane++) begin
        column[lane] = lead[lane] && b_req.addr[lane][bit_index];
      end
      lead_addr[bit_index] = |column;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      same_line[lane] = b_remaining[lane] &&
          (b_req.addr[lane][RVM_ADDR_W-1:RVM_LINE_OFFSET_W] ==
           lead_addr[RVM_ADDR_W-1:RVM_LINE_OFFSET_W]);
      same_sector[lane] = b_remaining[lane] &&
          (b_req.addr[lane][RVM_ADDR_W-1:5] == lead_addr[RVM_ADDR_W-1:5]);
    end
    second = lowest(same_sector & ~lead);
    second_index = encode(second);
    if (b_req.space == RVM_SPACE_SHARED) group = b_remaining;
    else if (b_req.op == RVM_OP_ATOMIC) group = lead | second;
    else group = same_line;
    group_last = ((b_remaining & ~group) == '0);
  end

  // error record of the request
  rvm_err_rec_t   record;
  logic           record_push;
  logic           record_ready;

  rvm_lane_mask_t first_failed;

  always_comb begin
    first_failed = lowest(b_failed);
    record = '0;
    record.event_type = RVM_EV_MALFORMED;
    record.unit = RVM_UNIT_L1;
    record.index = sm_id;
    record.warp_valid = 1'b1;
    record.warp = b_req.warp;
    record.syndrome = 8'(RVM_ERR_MALFORMED);
    for (int bit_index = 0; bit_index < RVM_ADDR_W; bit_index++) begin
      rvm_lane_mask_t column;
      for (int lane = 0; lane < Lanes; lane++) begin
        column[lane] = first_failed[lane] && b_req.addr[lane][bit_index];
      end
      record.addr[bit_index] = |column;
    end
    if (b_failed != '0) record.syndrome = 8'(b_err[encode(first_failed)]);
  end

  // second stage: one group per cycle
  logic                      c_valid;
  item_e                     c_item;
  logic                      c_last;
  logic      [RVM_PRT_W-1:0] c_prt;
  /* verilator lint_off UNUSEDSIGNAL */  // tag and sem are answered from the table, not from here
  req_t                      c_req;
  rvm_line_t                 c_line;
  /* verilator lint_on UNUSEDSIGNAL */
  rvm_err_e  [    Lanes-1:0] c_err;
  logic                      c_free;
  logic                      c_move;
  logic                      c_ordered;
  item_e                     b_item;

  assign b_item = b_error_pending ? ITEM_ERROR : ITEM_LINE;
  assign record_push = b_valid && c_free && (b_item == ITEM_ERROR) && b_malformed;
  assign b_move = b_valid && c_free && (record_ready || !record_push);
  assign b_done = b_move && ((b_item == ITEM_ERROR && b_remaining == '0) ||
                             (b_item == ITEM_LINE && group_last));
  assign b_free = !b_valid || b_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_remaining <= '0;
      b_error_pending <= 1'b0;
    end else begin
      if (b_load) begin
        b_valid <= 1'b1;
        b_remaining <= load_good;
        b_error_pending <= (load_failed != '0) || (load_good == '0);
      end else if (b_move) begin
        if (b_done) b_valid <= 1'b0;
        if (b_item == ITEM_ERROR) b_error_pending <= 1'b0;
        else b_remaining <= b_remaining & ~group;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_req <= load_req;
      b_prt <= prt_alloc_index;
      b_failed <= load_failed;
      b_err <= load_err;
      b_malformed <= load_malformed;
      b_ordered <= load_ordered;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the record queue fill level is not needed
  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(RecordDepth)
  ) u_record_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_push),
      .push_ready(record_ready),
      .push_data (record),
      .pop_valid (err_valid),
      .pop_ready (err_ready),
      .pop_data  (err),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // b to c
  assign c_load = b_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (b_move) begin
      c_valid <= 1'b1;
    end else if (c_move) begin
      c_valid <= 1'b0;
    end
  end

  // The line is taken from the lead address of the grouping, so C selects no lane address. With no
  // lane left (an error beat alone) it is lane 0's, as the lead index is then 0.
  always_ff @(posedge clk) begin
    if (b_move) begin
      c_item <= b_item;
      c_last <= b_done;
      c_prt <= b_prt;
      c_req <= b_req;
      c_lanes <= (b_item == ITEM_ERROR) ? b_failed : (b_item == ITEM_LINE) ? group : '0;
      c_err <= b_err;
      c_amo_lane <= {second_index, lead_index};
      c_line <= (lead == '0) ? b_req.addr[0][RVM_ADDR_W-1:RVM_LINE_OFFSET_W] :
          lead_addr[RVM_ADDR_W-1:RVM_LINE_OFFSET_W];
      c_amo_valid <= {second != '0, 1'b1};
      c_ordered <= b_ordered;
    end
  end

  always_comb begin
    c_op = c_req.op;
    c_space = c_req.space;
    c_size = c_req.size;
    for (int lane = 0; lane < Lanes; lane++) c_offset[lane] = c_req.addr[lane][6:0];
  end

  // line request formation
  lreq_t       form;
  logic  [5:0] form_writes;
  logic        form_read;
  logic        form_global;

  always_comb begin

    form = '0;
    form.prt = c_prt;
    form.warp = c_req.warp;
    form.op = c_req.op;
    form.space = c_req.space;
    form.size = c_req.size;
    form.scope = c_req.scope;
    form.policy = c_req.policy;
    form.sys_shared = c_req.sys_shared;
    form.amo = c_req.amo;
    form.lanes = c_lanes;
    form.line = c_line;
    form_global = (c_req.space == RVM_SPACE_GLOBAL);

    // sectors and shared offsets
    for (int lane = 0; lane < Lanes; lane++) begin
      // global requests carry the line offset here, the pipeline takes atomic words from it
      if (form_global) form.shared_offset[lane] = RVM_SHARED_OFFSET_W'(c_req.addr[lane][6:0]);
      else form.shared_offset[lane] = c_req.addr[lane][RVM_SHARED_OFFSET_W-1:0];
      if (c_lanes[lane] && form_global) begin
        form.sectors[c_req.addr[lane][6:5]] = 1'b1;
      end
    end

    if (c_req.op == RVM_OP_ATOMIC) begin
      form.amo_lane  = c_amo_lane;
      form.amo_valid = c_amo_valid;
    end

    // scope engine counts
    form_writes = '0;
    if (c_item != ITEM_LINE) begin
      form_writes = '0;
    end else if (form_global && c_req.op == RVM_OP_STORE) begin
      form_writes = 6'(form.sectors[0]) + 6'(form.sectors[1]) + 6'(form.sectors[2]) +
          6'(form.sectors[3]);
    end else if (form_global && c_req.op == RVM_OP_ATOMIC) begin
      form_writes = 6'd1;
    end
    // every beat of a load or atomic is counted as a read, shared and error beats too, because an
    // acquire or release must not overtake any of them at the sm port
    if (c_item == ITEM_ERROR) begin
      form_read = (c_req.op == RVM_OP_LOAD) || (c_req.op == RVM_OP_ATOMIC);
    end else begin
      form_read = (c_req.op == RVM_OP_LOAD) || (form_global && c_req.op == RVM_OP_ATOMIC);
    end
  end

  // output stage with a spare register behind it. C moves only into a free spare, so the stages
  // before it never wait on the pipeline's admission in the same cycle.
  typedef struct packed {
    item_e                item;
    logic                 last;
    lreq_t                lreq;
    rvm_err_e [Lanes-1:0] err;
    logic                 ordered;
    logic [5:0]           writes;
    logic                 read;
  } output_t;

  output_t formed;
  output_t d;
  output_t spare;
  logic    d_valid;
  logic    d_fire;

  always_comb begin
    formed.item = c_item;
    formed.last = c_last;
    formed.lreq = form;
    formed.err = c_err;
    formed.ordered = c_ordered;
    formed.writes = form_writes;
    formed.read = form_read;
  end

  assign c_move = c_valid && !spare_valid;
  assign c_free = !c_valid || c_move;
  assign d_load = !d_valid || d_fire;
  assign spare_load = c_move && !d_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      spare_valid <= 1'b0;
    end else if (d_load) begin
      d_valid <= spare_valid || c_move;
      spare_valid <= 1'b0;
    end else if (c_move) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (d_load) d <= spare_valid ? spare : formed;
    if (spare_load) spare <= formed;
  end

  assign lreq_valid = d_valid && (d.item == ITEM_LINE);
  assign lreq_head = d.lreq;
  assign err_beat_valid = d_valid && (d.item == ITEM_ERROR);
  assign d_fire = (lreq_valid && lreq_ready) || (err_beat_valid && err_beat_ready);

  assign err_beat_lane_err = d.err;

  assign idle = !a_valid && !bad_valid && !b_valid && !c_valid && !d_valid && !err_valid;

  // warps with a request that is not yet counted, registered, so it falls a cycle after the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        unsent[w] <= (a_valid && a_ordered && a_req.warp == RVM_WARP_W'(w)) ||
            (bad_valid && bad_ordered && bad_warp == RVM_WARP_W'(w)) ||
            (b_valid && b_ordered && b_req.warp == RVM_WARP_W'(w)) ||
            (c_valid && c_ordered && c_req.warp == RVM_WARP_W'(w)) ||
            (d_valid && d.ordered && d.lreq.warp == RVM_WARP_W'(w)) ||
            (spare_valid && spare.ordered && spare.lreq.warp == RVM_WARP_W'(w));
      end
    end
  end

  assign prt_line_valid = (lreq_valid && lreq_ready) || (err_beat_valid && err_beat_ready);
  assign prt_line_index = d.lreq.prt;
  assign prt_line_last = d.last;

  assign count_valid = (lreq_valid && lreq_ready && (d.read || d.writes != '0)) ||
      (err_beat_valid && err_beat_ready && d.read);
  assign count_warp = d.lreq.warp;
  assign count_writes = d.writes;
  assign count_read = d.read;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid && !lreq_ready |=> lreq_valid && $stable(
      lreq_head
  ))
  else $error("rvm_coalescer_ctrl: line request changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      err_beat_valid && !err_beat_ready |=> err_beat_valid && $stable(
      {lreq_head, err_beat_lane_err}
  ))
  else $error("rvm_coalescer_ctrl: error beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !req_ready)
  else $error("rvm_coalescer_ctrl: request accepted under hold");
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> count_writes <= 6'd4)
  else $error("rvm_coalescer_ctrl: more than four writes in one line request");
  assert property (@(posedge clk) disable iff (!rst_n) lreq_valid |-> lreq_head.lanes != '0)
  else $error("rvm_coalescer_ctrl: global line request without lanes");
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_item == ITEM_LINE |-> (c_lanes & ~c_req.lane_mask) == '0)
  else $error("rvm_coalescer_ctrl: inactive lane in a line request");
  assert property (@(posedge clk) disable iff (!rst_n)
      lreq_valid && lreq_head.op == RVM_OP_ATOMIC |-> $countones(
      lreq_head.lanes
  ) <= 2)
  else $error("rvm_coalescer_ctrl: more than two atomic lanes in one line request");
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid |-> 32'(fence_warp) < Warps)
  else $error("rvm_coalescer_ctrl: fence from a warp out of range");
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && !b_load |=> a_valid && $stable(
      a_req
  ))
  else $error("rvm_coalescer_ctrl: skid register changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> d_valid)
  else $error("rvm_coalescer_ctrl: spare register filled before the output register");
  assert property (@(posedge clk) disable iff (!rst_n) take_line |-> !a_valid && !bad_valid)
  else $error("rvm_coalescer_ctrl: request accepted with the skid register full");
`endif

endmodule
