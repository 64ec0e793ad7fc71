module tb_coalescer;
  import rvm_pkg::*;

  localparam rvm_cfg_t CFG = RVM_CFG_DEFAULT;
  localparam int Lanes = RVM_LANES;
  localparam int Warps = CFG.num_warps;
  localparam logic [39:0] StreamBase = 40'h10_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // dut wiring
  logic                     req_valid;
  logic                     req_ready;
  rvm_sm_req_t              req;
  logic [2:0]               carve_ways;
  rvm_addr_t                aperture_base;
  rvm_addr_t                aperture_limit;
  logic                     hold;
  logic [Warps-1:0]         fence_open;
  logic                     prt_alloc_valid;
  logic                     prt_alloc_ready;
  logic [RVM_PRT_W-1:0]     prt_alloc_index;
  rvm_prt_entry_t           prt_alloc_entry;
  logic                     prt_line_valid;
  logic [RVM_PRT_W-1:0]     prt_line_index;
  logic                     prt_line_last;
  logic                     err_beat_valid;
  logic                     err_beat_ready;
  rvm_l1_beat_t             err_beat;
  logic                     lreq_valid;
  logic                     lreq_ready;
  rvm_l1_lreq_t             lreq;
  logic                     count_valid;
  rvm_warp_t                count_warp;
  logic [5:0]               count_writes;
  logic                     count_read;
  logic                     fence_valid;
  rvm_warp_t                fence_warp;
  rvm_scope_e               fence_scope;
  rvm_sem_e                 fence_sem;
  logic [Warps-1:0]         unsent;
  logic                     err_valid;
  logic                     err_ready;
  rvm_err_rec_t             err;
  logic                     beat_valid;
  logic                     beat_ready;
  rvm_l1_beat_t             beat;
  logic [Warps-1:0]         fence_done;
  logic [Warps-1:0]         fence_error;
  logic [Warps-1:0]         fence_taken;
  logic                     read_done_valid;
  rvm_warp_t                read_done_warp;
  logic                     rsp_valid;
  logic                     rsp_ready;
  rvm_sm_rsp_t              rsp;
  logic                     idle;
  logic                     coalescer_idle;
  logic [1:0]               ack_valid;
  rvm_warp_t                ack_warp         [2];
  logic [1:0]               ack_error;
  logic                     invalidate;
  logic                     sysinv_valid;
  logic                     sysinv_ready;
  logic [RVM_SLICE_W-1:0]   sysinv_slice;
  logic [1:0]               sysinv_ack;
  logic                     mode_request;
  logic                     mode_applied;
  logic [2:0]               carve_ways_shadow;
  rvm_addr_t                aperture_base_shadow;
  rvm_addr_t                aperture_limit_shadow;
  logic                     l1_idle;
  logic                     writes_idle;
  logic                     l2_ready;
  logic                     pipe_empty;

  assign l1_idle = coalescer_idle && idle && pipe_empty;

  rvm_coalescer #(
      .CFG(CFG)
  ) u_coalescer (
      .clk            (clk),
      .rst_n          (rst_n),
      .sm_id          (4'd3),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .carve_ways     (carve_ways),
      .aperture_base  (aperture_base),
      .aperture_limit (aperture_limit),
      .hold           (hold),
      .fence_open     (fence_open),
      .unsent         (unsent),
      .prt_alloc_valid(prt_alloc_valid),
      .prt_alloc_ready(prt_alloc_ready),
      .prt_alloc_index(prt_alloc_index),
      .prt_alloc_entry(prt_alloc_entry),
      .prt_line_valid (prt_line_valid),
      .prt_line_index (prt_line_index),
      .prt_line_last  (prt_line_last),
      .err_beat_valid (err_beat_valid),
      .err_beat_ready (err_beat_ready),
      .err_beat       (err_beat),
      .lreq_valid     (lreq_valid),
      .lreq_ready     (lreq_ready),
      .lreq           (lreq),
      .count_valid    (count_valid),
      .count_warp     (count_warp),
      .count_writes   (count_writes),
      .count_read     (count_read),
      .fence_valid    (fence_valid),
      .fence_warp     (fence_warp),
      .fence_scope    (fence_scope),
      .fence_sem      (fence_sem),
      .err_valid      (err_valid),
      .err_ready      (err_ready),
      .err            (err),
      .idle           (coalescer_idle)
  );

  rvm_l1_rsp #(
      .CFG(CFG)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .prt_alloc_valid(prt_alloc_valid),
      .prt_alloc_ready(prt_alloc_ready),
      .prt_alloc_index(prt_alloc_index),
      .prt_alloc_entry(prt_alloc_entry),
      .prt_line_valid (prt_line_valid),
      .prt_line_index (prt_line_index),
      .prt_line_last  (prt_line_last),
      .err_beat_valid (err_beat_valid),
      .err_beat_ready (err_beat_ready),
      .err_beat       (err_beat),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat           (beat),
      .fence_done     (fence_done),
      .fence_error    (fence_error),
      .fence_taken    (fence_taken),
      .read_done_valid(read_done_valid),
      .read_done_warp (read_done_warp),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp            (rsp),
      .idle           (idle)
  );

  rvm_l1_scope #(
      .CFG(CFG)
  ) u_scope (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l2_ready             (l2_ready),
      .count_valid          (count_valid),
      .count_warp           (count_warp),
      .count_writes         (count_writes),
      .count_read           (count_read),
      .fence_valid          (fence_valid),
      .fence_warp           (fence_warp),
      .fence_scope_in       (fence_scope),
      .fence_sem_in         (fence_sem),
      .unsent               (unsent),
      .fence_open           (fence_open),
      .ack_valid            (ack_valid),
      .ack_warp             (ack_warp),
      .ack_error            (ack_error),
      .read_done_valid      (read_done_valid),
      .read_done_warp       (read_done_warp),
      .fence_done           (fence_done),
      .fence_error          (fence_error),
      .fence_taken          (fence_taken),
      .invalidate           (invalidate),
      .sysinv_valid         (sysinv_valid),
      .sysinv_ready         (sysinv_ready),
      .sysinv_slice         (sysinv_slice),
      .sysinv_ack           (sysinv_ack),
      .mode_request         (mode_request),
      .mode_applied         (mode_applied),
      .carve_ways_shadow    (carve_ways_shadow),
      .aperture_base_shadow (aperture_base_shadow),
      .aperture_limit_shadow(aperture_limit_shadow),
      .carve_ways           (carve_ways),
      .aperture_base        (aperture_base),
      .aperture_limit       (aperture_limit),
      .hold                 (hold),
      .writes_idle          (writes_idle),
      .l1_idle              (l1_idle)
  );

  // memory contents seen by loads and atomics, a fixed function of the address
  function automatic logic [7:0] mem_byte(input logic [39:0] addr);
    logic [31:0] h;
    h = addr[31:0] * 32'h9e37_79b1;
    return h[23:16] ^ 8'(addr[39:32]) ^ 8'(addr >> 7);
  endfunction

  function automatic logic [63:0] mem_value(input logic [39:0] addr, input int bytes);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = mem_byte(addr + 40'(i));
    return value;
  endfunction

  function automatic logic [63:0] shm_value(input logic [16:0] offset, input int bytes);
    return mem_value({23'h5a5a5a, offset}, bytes);
  endfunction

  // expected output items of the coalescer, in stream order
  typedef enum int {
    EXP_LINE,
    EXP_ERROR
  } exp_kind_e;

  class expected_item;
    exp_kind_e        kind;
    int               request;
    bit               last;
    rvm_lane_mask_t   lanes;
    rvm_err_e         lane_err[Lanes];
    rvm_line_t        line;
    rvm_sector_mask_t sectors;
    logic [127:0]     byte_mask;
    logic [2047:0]    data;
    logic [1:0][4:0]  amo_lane;
    logic [1:0]       amo_valid;
    int               writes;
    bit               read;
  endclass

  class request_record;
    int             id;
    rvm_sm_req_t    req;
    int             prt;
    bit             is_fence;
    bit             fence_bad;
    bit             malformed;
    bit             counted;
    bit             ordered;
    bit             must_pass;
    int             accepted_at;
    rvm_lane_mask_t expect_lanes;
    rvm_err_e       lane_err[Lanes];
    logic [63:0]    lane_data[Lanes];
    rvm_lane_mask_t seen;
    bit             done;
  endclass

  // independent reference of the request checks and line grouping
  class coalescer_model;
    logic [2:0] carve;
    rvm_addr_t  base;
    rvm_addr_t  limit;

    function int size_bytes(rvm_size_e size);
      return 1 << size;
    endfunction

    function rvm_err_e lane_check(rvm_sm_req_t r, int lane, bit malformed);
      longint unsigned addr;
      longint unsigned last_addr;
      int bytes;
      bit atomic_bad;
      bytes = size_bytes(r.size);
      addr = 64'(r.lane[lane].addr);
      last_addr = addr + 64'(bytes) - 1;
      atomic_bad = (r.op == RVM_OP_ATOMIC) && (r.space == RVM_SPACE_SHARED || bytes < 4 ||
                                               int'(r.amo) > 10 || (r.amo == RVM_AMO_FADD && bytes == 8));
      if (malformed) return RVM_ERR_MALFORMED;
      if (atomic_bad) return RVM_ERR_ATOMIC;
      if (addr % 64'(bytes) != 0) return RVM_ERR_MISALIGN;
      if (r.space == RVM_SPACE_SHARED) begin
        if (last_addr >= 64'((4 - int'(carve)) * 32768)) return RVM_ERR_SHARED;
      end else begin
        if (addr < 64'(base) || last_addr > 64'(limit)) return RVM_ERR_APERTURE;
      end
      return RVM_ERR_NONE;
    endfunction

    function bit request_malformed(rvm_sm_req_t r, bit open);
      if (int'(r.op) > 3) return 1;
      if (int'(r.warp) >= Warps) return 1;
      if (open) return 1;
      if (r.scope == RVM_SCOPE_RESERVED) return 1;
      if (r.op == RVM_OP_FENCE) return r.sem == RVM_SEM_RESERVED;
      return r.policy == RVM_POL_RESERVED;
    endfunction

    // builds the expected items and the per-lane answer of one request
    function void expand(request_record rec, bit open, ref expected_item items[$],
                                   ref rvm_err_rec_t records[$]);
      rvm_sm_req_t r;
      bit malformed;
      rvm_lane_mask_t failed;
      rvm_lane_mask_t left;
      int first_fail;
      expected_item item;
      r = rec.req;
      malformed = request_malformed(r, open);
      // an accepted fence leaves no item, a malformed one becomes an empty error beat
      if (r.op == RVM_OP_FENCE) begin
        rec.fence_bad = malformed;
        rec.malformed = malformed;
        rec.expect_lanes = '0;
        if (malformed) begin
          item = new;
          item.kind = EXP_ERROR;
          item.request = rec.id;
          item.lanes = '0;
          item.last = 1;
          items.push_back(item);
          records.push_back(make_record(r, 0, RVM_ERR_MALFORMED));
        end
        return;
      end
      failed = '0;
      first_fail = -1;
      for (int lane = 0; lane < Lanes; lane++) begin
        rec.lane_err[lane] = RVM_ERR_NONE;
        rec.lane_data[lane] = '0;
        if (r.lane_mask[lane]) begin
          rec.lane_err[lane] = lane_check(r, lane, malformed);
          if (rec.lane_err[lane] != RVM_ERR_NONE) begin
            failed[lane] = 1;
            if (first_fail < 0) first_fail = lane;
          end
        end
      end
      rec.expect_lanes = r.lane_mask;
      rec.malformed = malformed;
      left = r.lane_mask & ~failed;
      if (malformed || failed != '0) begin
        records.push_back(make_record(r, first_fail < 0 ? 40'd0 : r.lane[first_fail].addr,
                                      first_fail < 0 ? RVM_ERR_MALFORMED : rec.lane_err[first_fail]));
      end
      if (failed != '0 || left == '0) begin
        item = new;
        item.kind = EXP_ERROR;
        item.request = rec.id;
        item.lanes = failed;
        foreach (item.lane_err[lane]) item.lane_err[lane] = rec.lane_err[lane];
        item.last = (left == '0);
        items.push_back(item);
      end
      if (left == '0) return;
      if (r.space == RVM_SPACE_SHARED) begin
        item = line_item(rec, left);
        item.last = 1;
        items.push_back(item);
        return;
      end
      while (left != '0) begin
        int leader;
        rvm_lane_mask_t group;
        leader = -1;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (left[lane] && leader < 0) leader = lane;
        end
        group = '0;
        group[leader] = 1;
        for (int lane = leader + 1; lane < Lanes; lane++) begin
          if (!left[lane]) continue;
          if (r.op == RVM_OP_ATOMIC) begin
            if (group == (1 << leader) && (r.lane[lane].addr >> 5) == (r.lane[leader].addr >> 5))
              group[lane] = 1;
          end else if ((r.lane[lane].addr >> 7) == (r.lane[leader].addr >> 7)) begin
            group[lane] = 1;
          end
        end
        left &= ~group;
        item = line_item(rec, group);
        item.last = (left == '0);
        items.push_back(item);
      end
    endfunction

    function expected_item line_item(request_record rec, rvm_lane_mask_t group);
      expected_item item;
      rvm_sm_req_t r;
      int slot;
      r = rec.req;
      item = new;
      item.kind = EXP_LINE;
      item.request = rec.id;
      item.lanes = group;
      item.sectors = '0;
      item.byte_mask = '0;
      item.data = '0;
      item.amo_lane = '0;
      item.amo_valid = '0;
      item.writes = 0;
      item.read = 0;
      slot = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        int bytes;
        int offset;
        if (!group[lane]) continue;
        bytes = size_bytes(r.size);
        offset = int'(r.lane[lane].addr[6:0]);
        item.line = r.lane[lane].addr[39:7];
        if (r.space == RVM_SPACE_GLOBAL) item.sectors[offset/32] = 1;
        if (r.op == RVM_OP_STORE && r.space == RVM_SPACE_GLOBAL) begin
          // ascending lane order, so a higher lane overwrites
          for (int i = 0; i < bytes; i++) begin
            item.byte_mask[offset+i] = 1;
            item.data[8*(offset+i)+:8] = r.lane[lane].data[8*i+:8];
          end
        end
        if (r.op == RVM_OP_STORE && r.space == RVM_SPACE_SHARED) begin
          item.data[64*lane+:64] = r.lane[lane].data;
        end
        if (r.op == RVM_OP_ATOMIC) begin
          item.amo_lane[slot] = 5'(lane);
          item.amo_valid[slot] = 1;
          item.data[128*slot+:128] = {r.lane[lane].compare, r.lane[lane].data};
          slot++;
        end
      end
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (group[lane]) item.line = r.lane[lane].addr[39:7];
      end
      if (r.space == RVM_SPACE_GLOBAL) begin
        if (r.op == RVM_OP_STORE) item.writes = $countones(item.sectors);
        if (r.op == RVM_OP_ATOMIC) item.writes = 1;
      end
      item.read = (r.op == RVM_OP_LOAD) || (r.op == RVM_OP_ATOMIC && r.space == RVM_SPACE_GLOBAL);
      return item;
    endfunction

    function rvm_err_rec_t make_record(rvm_sm_req_t r, rvm_addr_t addr, rvm_err_e code);
      rvm_err_rec_t rec;
      rec = '0;
      rec.event_type = RVM_EV_MALFORMED;
      rec.unit = RVM_UNIT_L1;
      rec.index = 4'd3;
      rec.warp_valid = 1;
      rec.warp = r.warp;
      rec.addr = addr;
      rec.syndrome = 8'(code);
      return rec;
    endfunction
  endclass

  // test state
  coalescer_model model;
  expected_item   expected[$];
  rvm_err_rec_t   expected_records[$];
  request_record  by_id[int];
  int             by_prt[int];
  int             open_warp[int];
  int             open_fence[int];
  request_record  awaiting_entry[$];
  int             most_together = 0;
  int             completions_on_beats = 0;
  int             passes_checked = 0;
  int             passes_wanted = 0;
  bit             lines_stalled = 0;
  bit             acks_held = 0;
  bit             rsp_held = 0;
  int             script_wait = 0;
  int             window_transfers = 0;
  bit             rsp_was_stalled = 0;
  rvm_sm_rsp_t    stalled_rsp;
  int             window_done = 0;
  int             windows_checked = 0;
  int             outstanding_reads[int];
  int             errors = 0;
  int             cycle = 0;
  int             sent = 0;
  int             answered = 0;
  int             requests_total = 3000;
  int             seed = 1;
  int             watchdog = 400000;
  int             injected_data = 0;
  int             pattern_counts[8];
  int             line_counts[4][2];
  int             error_beats = 0;
  int             fences_seen = 0;
  int             records_seen = 0;
  int             request_busy[int];

  // pipeline stand-in: answers line requests out of order after a random delay
  class pending_line;
    rvm_l1_lreq_t lreq;
    int           due;
  endclass
  pending_line    pipe[$];
  rvm_l1_beat_t   beat_hold;
  bit             beat_pending;

  // network stand-in: write acknowledgments and system invalidate acknowledgments
  class pending_ack;
    int warp;
    int due;
    bit error;
  endclass
  pending_ack     acks[$];
  int             sysinv_due[$];
  int             sysinv_sent = 0;
  int             sysinv_acked = 0;
  int             round_start = -1;
  int             round_starts[$];
  int             round_ends[$];
  int             invalidate_cycles[$];

  // per-warp reference of the scope rules
  int             tb_writes[Warps];
  bit             tb_sticky[Warps];
  int             last_ack[Warps];
  int             last_read[Warps];
  int             handoff[Warps];
  int             reads_open[Warps];
  int             release_latency_max = 0;
  int             release_checked = 0;
  int             release_timed = 0;
  int             acquire_checked = 0;
  int             system_checked = 0;
  int             write_status_seen = 0;
  int             mode_applies = 0;
  bit             rsp_always = 0;
  bit             rsp_stalled_since_ack[Warps];

  // mode change stand-in
  int             next_mode = 1500;
  rvm_addr_t      shadow_base;
  rvm_addr_t      shadow_limit;
  logic [2:0]     shadow_carve;
  int             l2_low = 0;
  bit             acks_now = 0;
  int             reset_at = 0;
  int             reset_hold = 0;
  int             resets = 0;
  bit             applied_since_reset = 0;
  int             stream = 0;
  int             directed = 0;
  int             acquires_at_zero = 0;
  int             first_line = 0;
  int             last_line = 0;
  int             lines = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // back-to-back loads of 4 bytes: stream 1 fully coalesced, stream 2 one line per lane
  function automatic rvm_sm_req_t stream_request(input int id);
    rvm_sm_req_t r;
    r = '0;
    r.op = RVM_OP_LOAD;
    r.warp = 6'(id % Warps);
    r.tag = 8'(id);
    r.size = RVM_SIZE_4;
    r.lane_mask = '1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (stream == 1) r.lane[lane].addr = StreamBase + 40'(id * 128 + lane * 4);
      else r.lane[lane].addr = StreamBase + 40'(id * 4096 + lane * 128);
    end
    return r;
  endfunction

  // directed fence scripts. A step is a request or a change of the stand-ins, and a quiet step
  // waits until every earlier request is answered and every write acknowledged.
  typedef enum int {
    STEP_REQUEST,
    STEP_STALL_LINES,
    STEP_FREE_LINES,
    STEP_HOLD_ACKS,
    STEP_FREE_ACKS,
    STEP_HOLD_RSP,
    STEP_FREE_RSP,
    STEP_WAIT
  } step_kind_e;

  typedef struct {
    step_kind_e  kind;
    rvm_sm_req_t req;
    bit          quiet;
    bit          must_pass;
    bit          must_take;
    int          cycles;
  } script_step_t;
  script_step_t script[$];
  int           script_requests = 0;
  bit           script_must_pass = 0;
  bit           script_must_take = 0;
  int           takes_past_skid = 0;
  int           takes_past_bad = 0;

  function automatic rvm_sm_req_t script_access(input rvm_op_e op, input int warp, input int line);
    rvm_sm_req_t r;
    r = '0;
    r.op = op;
    r.warp = 6'(warp);
    r.size = RVM_SIZE_8;
    r.scope = RVM_SCOPE_WG;
    r.lane_mask = '1;
    for (int lane = 0; lane < Lanes; lane++) begin
      r.lane[lane].addr = StreamBase + 40'(line * 128 + (lane % 16) * 8);
      r.lane[lane].data = {$urandom, $urandom};
    end
    return r;
  endfunction

  function automatic rvm_sm_req_t script_fence(input rvm_sem_e sem, input rvm_scope_e scope,
                                               input int warp);
    rvm_sm_req_t r;
    r = '0;
    r.op = RVM_OP_FENCE;
    r.warp = 6'(warp);
    r.sem = sem;
    r.scope = scope;
    return r;
  endfunction

  function automatic void script_add(input rvm_sm_req_t r, input bit quiet, input bit must_pass = 0,
                                     input bit must_take = 0);
    script_step_t step;
    step.kind = STEP_REQUEST;
    step.req = r;
    step.quiet = quiet;
    step.must_pass = must_pass;
    step.must_take = must_take;
    step.cycles = 0;
    script.push_back(step);
    script_requests++;
  endfunction

  function automatic void script_control(input step_kind_e kind, input bit quiet, input int cycles = 0);
    script_step_t step;
    step.kind = kind;
    step.req = '0;
    step.quiet = quiet;
    step.must_pass = 0;
    step.must_take = 0;
    step.cycles = cycles;
    script.push_back(step);
  endfunction

  // a load whose lanes fall in 32 different lines
  function automatic rvm_sm_req_t script_spread(input int warp, input int line);
    rvm_sm_req_t r;
    r = script_access(RVM_OP_LOAD, warp, line);
    for (int lane = 0; lane < Lanes; lane++) r.lane[lane].addr = StreamBase + 40'((line + lane) * 128);
    return r;
  endfunction

  // fences passing line requests of other warps that the pipeline does not take
  function automatic void build_pass_script();
    for (int round = 0; round < 8; round++) begin
      int w;
      int x;
      int y;
      int v;
      w = (round * 5 + 1) % Warps;
      x = (w + 7) % Warps;
      y = (w + 13) % Warps;
      v = (w + 20) % Warps;
      script_add(script_access(RVM_OP_STORE, w, round), 1'b1);
      script_control(STEP_STALL_LINES, 1'b1);
      script_add(script_access(RVM_OP_LOAD, x, round + 1), 1'b0);
      script_add(script_access(RVM_OP_STORE, y, round + 2), 1'b0);
      script_add(script_access(RVM_OP_LOAD, y, round + 3), 1'b0);
      script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, w), 1'b0, 1'b1);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG, v), 1'b0, 1'b1);
      script_add(script_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_DEV, (v + 1) % Warps), 1'b0, 1'b1);
      script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG, (v + 2) % Warps), 1'b0, 1'b1);
      // these two wait for their own stalled requests
      script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, x), 1'b0);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, y), 1'b0);
      script_control(STEP_WAIT, 1'b0, 80);
      script_control(STEP_FREE_LINES, 1'b0);
    end
  endfunction

  // fences offered while the skid register holds a stalled line request, and while a malformed
  // fence waits for the first stage, must be taken in the cycle they are offered
  function automatic void build_skid_script();
    for (int round = 0; round < 8; round++) begin
      int w;
      int x;
      int y;
      int v;
      rvm_sm_req_t bad;
      w = (round * 7 + 2) % Warps;
      x = (w + 9) % Warps;
      y = (w + 17) % Warps;
      v = (w + 25) % Warps;
      script_control(STEP_STALL_LINES, 1'b1);
      // the first four fill the output, spare, second and first stages, the fifth the skid register
      for (int line = 0; line < 5; line++) begin
        script_add(script_access(RVM_OP_LOAD, w, round * 8 + line), 1'b0);
      end
      script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, x), 1'b0, 1'b0, 1'b1);
      bad = script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_RESERVED, y);
      script_add(bad, 1'b0);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG, v), 1'b0, 1'b0, 1'b1);
      script_control(STEP_WAIT, 1'b0, 40);
      script_control(STEP_FREE_LINES, 1'b0);
    end
  endfunction

  // every warp completing at once, first into a held response port, then while loads stream
  function automatic void build_burst_script();
    script_control(STEP_HOLD_ACKS, 1'b1);
    for (int w = 0; w < Warps; w++) script_add(script_access(RVM_OP_STORE, w, w), 1'b0);
    for (int w = 0; w < Warps; w++) script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, w), 1'b0);
    script_control(STEP_WAIT, 1'b0, 20);
    script_control(STEP_HOLD_RSP, 1'b0);
    script_control(STEP_FREE_ACKS, 1'b0);
    script_control(STEP_WAIT, 1'b0, 200);
    script_control(STEP_FREE_RSP, 1'b0);
    for (int round = 0; round < 3; round++) begin
      script_control(STEP_HOLD_ACKS, 1'b1);
      for (int w = 0; w < 40; w++) script_add(script_access(RVM_OP_STORE, w, w + round), 1'b0);
      for (int w = 0; w < 40; w++) script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, w), 1'b0);
      for (int w = 40; w < Warps; w++) script_add(script_spread(w, 64 * w + round), 1'b0);
      script_control(STEP_FREE_ACKS, 1'b0);
    end
  endfunction

  function automatic void build_script();
    for (int round = 0; round < 12; round++) begin
      int w;
      int v;
      w = (round * 7 + 2) % Warps;
      v = (w + 1) % Warps;
      // acquire accepted with the read counter already zero
      script_add(script_access(RVM_OP_LOAD, w, round), 1'b0);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, w), 1'b1);
      // acquire accepted behind its own load
      script_add(script_access(RVM_OP_LOAD, w, round + 1), 1'b1);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, w), 1'b0);
      // acq_rel with both counters zero, and behind a store
      script_add(script_access(RVM_OP_STORE, w, round + 2), 1'b1);
      script_add(script_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_DEV, w), 1'b1);
      script_add(script_access(RVM_OP_STORE, w, round + 3), 1'b1);
      script_add(script_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_DEV, w), 1'b0);
      // two warps that reach the clear together
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, w), 1'b1);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, v), 1'b0);
      // release then acquire, and a system acquire, each with zero counters
      script_add(script_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV, w), 1'b1);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV, w), 1'b1);
      script_add(script_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_SYS, v), 1'b1);
      script_add(script_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_SYS, w), 1'b1);
    end
  endfunction

  function automatic rvm_sm_req_t random_request(input int id);
    rvm_sm_req_t r;
    int pattern;
    int kind;
    int misaligned_lane;
    logic [39:0] base_addr;
    r = '0;
    kind = $urandom_range(0, 99);
    r.warp = 6'($urandom_range(0, Warps - 1));
    if ($urandom_range(0, 199) == 0) r.warp = 6'($urandom_range(Warps, 63));
    r.tag = 8'(id);
    if (kind < 35) r.op = RVM_OP_LOAD;
    else if (kind < 65) r.op = RVM_OP_STORE;
    else if (kind < 85) r.op = RVM_OP_ATOMIC;
    else if (kind < 97) r.op = RVM_OP_FENCE;
    else r.op = rvm_op_e'($urandom_range(4, 7));
    r.space = ($urandom_range(0, 4) == 0) ? RVM_SPACE_SHARED : RVM_SPACE_GLOBAL;
    r.size = rvm_size_e'($urandom_range(0, 3));
    if (r.op == RVM_OP_ATOMIC && $urandom_range(0, 9) != 0) r.size = rvm_size_e'($urandom_range(2, 3));
    if (r.op == RVM_OP_ATOMIC && $urandom_range(0, 9) != 0) r.space = RVM_SPACE_GLOBAL;
    r.scope = rvm_scope_e'($urandom_range(0, 2));
    r.policy = rvm_policy_e'($urandom_range(0, 2));
    r.sem = rvm_sem_e'($urandom_range(0, 2));
    r.amo = rvm_amo_e'($urandom_range(0, 10));
    if ($urandom_range(0, 99) == 0) r.scope = RVM_SCOPE_RESERVED;
    if ($urandom_range(0, 99) == 0) r.policy = RVM_POL_RESERVED;
    if ($urandom_range(0, 49) == 0) r.sem = RVM_SEM_RESERVED;
    if ($urandom_range(0, 49) == 0) r.amo = rvm_amo_e'($urandom_range(11, 15));
    r.sys_shared = 1'($urandom_range(0, 1));
    r.lane_mask = $urandom;
    if ($urandom_range(0, 3) == 0) r.lane_mask = '1;
    if ($urandom_range(0, 39) == 0) r.lane_mask = '0;
    misaligned_lane = ($urandom_range(0, 9) == 0) ? $urandom_range(0, Lanes - 1) : -1;
    pattern = $urandom_range(0, 7);
    pattern_counts[pattern]++;
    base_addr = {$urandom, $urandom} & 40'hff_ffff_ffc0;
    if ($urandom_range(0, 9) < 7) begin
      base_addr = model.base + ((40'({$urandom, $urandom}) % (model.limit - model.base + 40'd1)) &
                                ~40'h3f);
    end
    if ($urandom_range(0, 3) == 0) base_addr = model.base + 40'($urandom_range(0, 512)) - 40'd256;
    if ($urandom_range(0, 3) == 0) base_addr = model.limit - 40'($urandom_range(0, 512)) + 40'd256;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [39:0] a;
      int bytes;
      bytes = 1 << r.size;
      unique case (pattern)
        0: a = base_addr + 40'(lane * bytes);
        1: a = base_addr + 40'(lane * 128);
        2: a = base_addr;
        3: a = base_addr + 40'($urandom_range(0, 3) * 128 + $urandom_range(0, 127));
        4: a = base_addr + 40'($urandom_range(0, 15) * bytes);
        5: a = {$urandom, $urandom};
        6: a = base_addr + 40'((Lanes - 1 - lane) * bytes);
        default: a = base_addr + 40'($urandom_range(0, 1) * 4096 + $urandom_range(0, 127));
      endcase
      a = a & ~40'(bytes - 1);
      if (misaligned_lane == lane) a = a | 40'($urandom_range(1, 7));
      if (r.space == RVM_SPACE_SHARED) begin
        a = {23'd0, a[16:0]};
        if ($urandom_range(0, 49) == 0) a[39:17] = 23'($urandom);
      end
      r.lane[lane].addr = a;
      r.lane[lane].data = {$urandom, $urandom};
      r.lane[lane].compare = {$urandom, $urandom};
    end
    return r;
  endfunction

  function automatic void check_lreq();
    expected_item item;
    request_record rec;
    if (expected.size() == 0) begin
      fail("line request with nothing expected");
      return;
    end
    item = expected.pop_front();
    rec = by_id[item.request];
    if (item.kind != EXP_LINE) begin
      fail($sformatf("line request where item kind %0d of request %0d was expected", item.kind,
                     item.request));
      return;
    end
    if (lreq.prt != RVM_PRT_W'(rec.prt)) fail("line request entry");
    if (lreq.lanes != item.lanes)
      fail($sformatf("request %0d lanes %h expected %h", item.request, lreq.lanes, item.lanes));
    if (lreq.warp != rec.req.warp || lreq.op != rec.req.op || lreq.size != rec.req.size ||
        lreq.space != rec.req.space || lreq.scope != rec.req.scope ||
        lreq.policy != rec.req.policy || lreq.sys_shared != rec.req.sys_shared)
      fail("line request header");
    if (rec.req.space == RVM_SPACE_GLOBAL && lreq.line != item.line) fail("line address");
    if (lreq.sectors != item.sectors) fail("sector mask");
    if (lreq.byte_mask != item.byte_mask) fail("byte mask");
    if (rec.req.op == RVM_OP_ATOMIC) begin
      if (lreq.amo_valid != item.amo_valid) fail("atomic slots");
      for (int slot = 0; slot < 2; slot++) begin
        if (item.amo_valid[slot] && lreq.amo_lane[slot] != item.amo_lane[slot]) fail("atomic lane");
        if (item.amo_valid[slot] && lreq.data[128*slot+:128] != item.data[128*slot+:128])
          fail("atomic operands");
      end
    end else if (rec.req.op == RVM_OP_STORE && rec.req.space == RVM_SPACE_GLOBAL) begin
      for (int b = 0; b < 128; b++) begin
        if (item.byte_mask[b] && lreq.data[8*b+:8] != item.data[8*b+:8])
          fail($sformatf("request %0d store byte %0d %h expected %h", item.request, b,
                         lreq.data[8*b+:8], item.data[8*b+:8]));
      end
    end else if (rec.req.op == RVM_OP_STORE) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (item.lanes[lane] && lreq.data[64*lane+:64] != item.data[64*lane+:64])
          fail("shared store data");
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!item.lanes[lane]) continue;
      if (rec.req.space == RVM_SPACE_SHARED && lreq.shared_offset[lane] != rec.req.lane[lane].addr[16:0])
        fail("shared offset");
      if (rec.req.space == RVM_SPACE_GLOBAL && lreq.shared_offset[lane] != 17'(rec.req.lane[lane].addr[6:0]))
        fail("line offset of a global lane");
    end
    if (item.writes != 0 || item.read) begin
      if (!count_valid) fail("count missing");
      else if (int'(count_writes) != item.writes || count_read != item.read || count_warp != rec.req.warp)
        fail($sformatf("count writes %0d read %0d expected %0d %0d", count_writes, count_read,
                       item.writes, item.read));
    end else if (count_valid) begin
      fail("count for an uncounted line request");
    end
    if (prt_line_last != item.last) fail("line last flag");
    if (item.read) outstanding_reads[rec.req.warp]++;
  endfunction

  function automatic void check_err_beat();
    expected_item item;
    request_record rec;
    if (expected.size() == 0 || expected[0].kind != EXP_ERROR) begin
      fail("unexpected error beat");
      return;
    end
    item = expected.pop_front();
    rec = by_id[item.request];
    if (err_beat.prt != RVM_PRT_W'(rec.prt)) fail("error beat entry");
    if (err_beat.lanes != item.lanes) fail("error beat lanes");
    for (int lane = 0; lane < Lanes; lane++) begin
      if (item.lanes[lane] && err_beat.lane_err[lane] != item.lane_err[lane])
        fail($sformatf("request %0d lane %0d error %0d expected %0d", item.request, lane,
                       err_beat.lane_err[lane], item.lane_err[lane]));
    end
    if (prt_line_last != item.last) fail("error beat last flag");
    if (rec.req.op == RVM_OP_LOAD || rec.req.op == RVM_OP_ATOMIC) begin
      if (!count_valid || !count_read || count_writes != 0 || count_warp != rec.req.warp)
        fail("read count of an error beat");
      outstanding_reads[rec.req.warp]++;
    end else if (count_valid) begin
      fail("count for the error beat of a store");
    end
  endfunction

  function automatic void check_rsp();
    request_record rec;
    int id;
    id = -1;
    if (request_busy.exists(int'({rsp.warp, rsp.tag}))) id = request_busy[int'({rsp.warp, rsp.tag})];
    if (id < 0) begin
      fail($sformatf("response for unknown warp %0d tag %0d", rsp.warp, rsp.tag));
      return;
    end
    rec = by_id[id];
    if (rec.is_fence && !rec.fence_bad) begin
      fail($sformatf("beat for the accepted fence of warp %0d", rsp.warp));
      return;
    end
    if (rec.is_fence && (rsp.lane_mask != '0 || !rsp.last)) fail("malformed fence response shape");
    if ((rsp.lane_mask & rec.seen) != '0) fail("lane answered twice");
    if (rsp.status != (rec.malformed ? RVM_ERR_MALFORMED : RVM_ERR_NONE))
      fail($sformatf("request %0d status %0d", id, rsp.status));
    if (rsp.lane_mask == '0 && !rsp.last) fail("empty beat before the last one");
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!rsp.lane_mask[lane] && (rsp.lane_err[lane] != RVM_ERR_NONE || rsp.lane_data[lane] != '0))
        fail("error code or data outside the beat's lanes");
    end
    if ((rsp.lane_mask & ~rec.expect_lanes) != '0) fail("inactive lane answered");
    rec.seen |= rsp.lane_mask;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!rsp.lane_mask[lane]) continue;
      if (rsp.lane_err[lane] != rec.lane_err[lane])
        fail($sformatf("request %0d lane %0d error %0d expected %0d", id, lane, rsp.lane_err[lane],
                       rec.lane_err[lane]));
      if (rsp.lane_data[lane] != rec.lane_data[lane])
        fail($sformatf("request %0d lane %0d data %h expected %h", id, lane, rsp.lane_data[lane],
                       rec.lane_data[lane]));
    end
    if (rsp.last) begin
      if (rec.seen != rec.expect_lanes) fail($sformatf("request %0d last beat with lanes missing", id));
      if (rec.counted) begin
        reads_open[rec.req.warp]--;
        last_read[rec.req.warp] = cycle;
      end
      rec.done = 1;
      answered++;
      request_busy.delete(int'({rec.req.warp, rec.req.tag}));
    end else if (rec.seen == rec.expect_lanes && rec.expect_lanes != '0) begin
      fail($sformatf("request %0d complete without last", id));
    end
  endfunction

  // completions carried by one transfer, against the scope rules
  function automatic void check_fence_mask();
    int together;
    if ((rsp.fence_error & ~rsp.fence_done) != '0) fail("fence error outside the completion mask");
    if ((rsp.fence_done >> Warps) != '0) fail("completion of a warp out of range");
    together = 0;
    for (int w = 0; w < Warps; w++) begin
      if (!rsp.fence_done[w]) continue;
      together++;
      if (!open_fence.exists(w)) begin
        fail($sformatf("completion for warp %0d without an open fence", w));
        continue;
      end
      check_fence_rules(by_id[open_fence[w]], rsp.fence_error[w]);
      by_id[open_fence[w]].done = 1;
      answered++;
      request_busy.delete(int'({by_id[open_fence[w]].req.warp, by_id[open_fence[w]].req.tag}));
      open_fence.delete(w);
      open_warp.delete(w);
    end
    if (together > most_together) most_together = together;
    // a mask frozen by the held port goes first, and every other warp must follow in the next transfer
    if (window_transfers > 0) begin
      window_done += together;
      window_transfers--;
      if (window_transfers == 0) begin
        if (window_done != Warps)
          fail($sformatf("%0d of %0d completions in the two transfers after the port opened", window_done,
                         Warps));
        windows_checked++;
      end
    end
    if (rsp.beat_valid && together != 0) completions_on_beats++;
  endfunction

  // fence completion against the scope rules, at the cycle the response is transferred
  function automatic void check_fence_rules(request_record rec, bit error);
    int w;
    bit releases;
    bit acquires;
    bit want;
    int bound;
    w = int'(rec.req.warp);
    releases = rec.req.scope != RVM_SCOPE_WG && rec.req.sem != RVM_SEM_ACQUIRE;
    acquires = rec.req.scope != RVM_SCOPE_WG && rec.req.sem != RVM_SEM_RELEASE;
    want = releases && tb_sticky[w];
    if (error != want) fail($sformatf("fence of warp %0d error %0d expected %0d", w, error, want));
    if (want) write_status_seen++;
    // the fence may pass other warps' requests but never an earlier one of its own warp
    foreach (expected[i]) begin
      request_record earlier;
      earlier = by_id[expected[i].request];
      if (earlier.ordered && int'(earlier.req.warp) == w && earlier.id < rec.id)
        fail($sformatf("fence of warp %0d completed before request %0d of its warp left the coalescer",
                       w, earlier.id));
    end
    if (rec.must_pass) begin
      if (!lines_stalled || !lreq_valid) fail($sformatf("fence of warp %0d waited for the stalled line request", w));
      else if (cycle - rec.accepted_at > 12)
        fail($sformatf("fence of warp %0d took %0d cycles past a stalled line request", w,
                       cycle - rec.accepted_at));
      passes_checked++;
    end
    if (releases) tb_sticky[w] = 0;
    if (releases || acquires) begin
      // every earlier load and atomic returned, every earlier write acknowledged
      if (reads_open[w] != 0) fail($sformatf("fence of warp %0d answered with %0d reads open", w, reads_open[w]));
    end
    if (releases) begin
      if (tb_writes[w] != 0) fail($sformatf("release of warp %0d answered with %0d writes open", w, tb_writes[w]));
      bound = last_ack[w] > last_read[w] ? last_ack[w] : last_read[w];
      // the bound applies to a plain release, an acq_rel also waits for its acquire
      if (rec.req.sem == RVM_SEM_RELEASE && bound > handoff[w] && !rsp_stalled_since_ack[w]) begin
        if (cycle - bound > release_latency_max) release_latency_max = cycle - bound;
        release_timed++;
        if (cycle - bound > 12)
          fail($sformatf("release of warp %0d answered %0d cycles after its last acknowledgment", w,
                         cycle - bound));
      end
      release_checked++;
    end
    if (acquires) begin
      int after;
      bit found;
      after = last_read[w] > handoff[w] ? last_read[w] : handoff[w];
      found = 0;
      foreach (invalidate_cycles[i]) if (invalidate_cycles[i] >= after && invalidate_cycles[i] < cycle) found = 1;
      if (!found) fail($sformatf("acquire of warp %0d answered without a clear after its reads", w));
      if (rec.req.scope == RVM_SCOPE_SYS) begin
        found = 0;
        foreach (round_starts[i]) begin
          if (round_starts[i] >= after && i < round_ends.size()) begin
            foreach (invalidate_cycles[j]) begin
              if (invalidate_cycles[j] > round_ends[i] && invalidate_cycles[j] < cycle) found = 1;
            end
          end
        end
        if (!found) fail($sformatf("system acquire of warp %0d without a full invalidation round", w));
        system_checked++;
      end
      acquire_checked++;
    end
  endfunction

  // builds the pipeline beat for a line request and the expected lane values
  function automatic rvm_l1_beat_t make_beat(rvm_l1_lreq_t l);
    rvm_l1_beat_t b;
    request_record rec;
    int bytes;
    rec = by_id[by_prt[int'(l.prt)]];
    bytes = 1 << l.size;
    b = '0;
    b.prt = l.prt;
    b.lanes = l.lanes;
    if (l.space == RVM_SPACE_SHARED) begin
      b.kind = RVM_BEAT_SHARED;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!l.lanes[lane]) continue;
        if (l.op == RVM_OP_LOAD) begin
          b.data[64*lane+:64] = shm_value(l.shared_offset[lane], bytes);
          rec.lane_data[lane] = shm_value(l.shared_offset[lane], bytes);
        end
      end
    end else if (l.op == RVM_OP_LOAD) begin
      b.kind = RVM_BEAT_LINE;
      for (int i = 0; i < 128; i++) b.data[8*i+:8] = mem_byte({l.line, 7'(i)});
      for (int lane = 0; lane < Lanes; lane++) begin
        if (l.lanes[lane]) rec.lane_data[lane] = mem_value(rec.req.lane[lane].addr, bytes);
      end
    end else if (l.op == RVM_OP_ATOMIC) begin
      b.kind = RVM_BEAT_LANES;
      b.amo_lane = l.amo_lane;
      b.amo_valid = l.amo_valid;
      for (int slot = 0; slot < 2; slot++) begin
        if (l.amo_valid[slot]) begin
          // the upper half is garbage for 32-bit ops and must be dropped
          b.data[64*slot+:64] = mem_value(rec.req.lane[l.amo_lane[slot]].addr, 8);
          rec.lane_data[l.amo_lane[slot]] = mem_value(rec.req.lane[l.amo_lane[slot]].addr, bytes);
        end
      end
    end else begin
      b.kind = RVM_BEAT_STORE;
    end
    // occasional failed fill sector, charged to the lanes in that sector only
    if (b.kind == RVM_BEAT_LINE && $urandom_range(0, 19) == 0) begin
      b.sector_err[$urandom_range(0, 3)] = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (l.lanes[lane] && b.sector_err[rec.req.lane[lane].addr[6:5]]) begin
          rec.lane_err[lane] = RVM_ERR_DATA;
          rec.lane_data[lane] = '0;
          injected_data++;
        end
      end
    end
    // occasional uncorrectable data error on one lane
    if (l.op != RVM_OP_STORE && $urandom_range(0, 19) == 0) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (l.lanes[lane]) begin
          b.lane_err[lane] = RVM_ERR_DATA;
          rec.lane_err[lane] = RVM_ERR_DATA;
          rec.lane_data[lane] = '0;
          injected_data++;
          break;
        end
      end
    end
    return b;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("requests=%d", requests_total));
    void'($urandom(seed));
    model = new;
    model.carve = 3'($urandom_range(0, 4));
    model.base = 40'({$urandom, $urandom}) & 40'h0f_ffff_f000;
    model.limit = model.base + 40'($urandom_range(1, 1 << 20));
    if ($urandom_range(0, 3) == 0) begin
      model.base = '0;
      model.limit = '1;
    end
    void'($value$plusargs("rsp_always=%d", rsp_always));
    void'($value$plusargs("stream=%d", stream));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("directed=%d", directed));
    if (directed != 0) begin
      if (directed == 2) build_pass_script();
      else if (directed == 3) build_burst_script();
      else if (directed == 4) build_skid_script();
      else build_script();
      requests_total = script_requests;
    end
    if (stream != 0 || directed != 0) begin
      rsp_always = 1;
      model.base = StreamBase;
      model.limit = StreamBase + 40'h0f_ffff_ffff;
    end
    // the engine leaves reset with carve 4 and the whole aperture, the first apply brings these in
    shadow_carve = model.carve;
    shadow_base = model.base;
    shadow_limit = model.limit;
    model.carve = 3'd4;
    model.base = '0;
    model.limit = '1;
    carve_ways_shadow = shadow_carve;
    aperture_base_shadow = shadow_base;
    aperture_limit_shadow = shadow_limit;
    mode_request = 1'b1;
    l2_ready = 1'b0;
    ack_valid = '0;
    ack_warp[0] = '0;
    ack_warp[1] = '0;
    ack_error = '0;
    sysinv_ready = 1'b0;
    sysinv_ack = '0;
    pipe_empty = 1'b1;
    for (int w = 0; w < Warps; w++) begin
      tb_writes[w] = 0;
      tb_sticky[w] = 0;
      last_ack[w] = 0;
      last_read[w] = 0;
      handoff[w] = 0;
      reads_open[w] = 0;
      rsp_stalled_since_ack[w] = 0;
    end
    $display("tb_coalescer: seed %0d carve %0d aperture %h..%h", seed, model.carve, model.base,
             model.limit);
    req_valid = 0;
    req = '0;
    lreq_ready = 0;
    err_ready = 0;
    beat_valid = 0;
    beat = '0;
    rsp_ready = 0;
    beat_pending = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // one process samples every handshake and drives the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // mode apply takes effect in this cycle
      if (mode_applied) begin
        if (!mode_request) fail("apply without a request");
        if (!invalidate) fail("apply without a clear");
        if (carve_ways != shadow_carve || aperture_base != shadow_base || aperture_limit != shadow_limit)
          fail("active modes differ from the shadow");
        if (sent != answered) fail($sformatf("apply with %0d requests unanswered", sent - answered));
        foreach (tb_writes[w]) if (tb_writes[w] != 0) fail("apply with writes outstanding");
        model.carve = shadow_carve;
        model.base = shadow_base;
        model.limit = shadow_limit;
        mode_applies++;
        applied_since_reset = 1;
        mode_request <= 1'b0;
      end
      if (invalidate) invalidate_cycles.push_back(cycle);
      if (invalidate_cycles.size() > 64) void'(invalidate_cycles.pop_front());

      if (req_valid && script_must_take) begin
        if (!req_ready) begin
          fail($sformatf("fence of warp %0d offered past a held request was not taken at once", req.warp));
        end else begin
          if (u_coalescer.u_ctrl.a_valid) takes_past_skid++;
          if (u_coalescer.u_ctrl.bad_valid) takes_past_bad++;
        end
      end

      // sm request accepted
      if (req_valid && req_ready) begin
        request_record rec;
        bit open;
        rec = new;
        rec.id = sent;
        rec.req = req;
        rec.is_fence = (req.op == RVM_OP_FENCE);
        rec.seen = '0;
        open = open_warp.exists(int'(req.warp));
        rec.accepted_at = cycle;
        rec.must_pass = script_must_pass;
        model.expand(rec, open, expected, expected_records);
        rec.ordered = !open && int'(req.warp) < Warps;
        // accepted fences go to the scope engine in this cycle, everything else takes a table entry
        // in port order
        if (rec.is_fence && !rec.fence_bad) begin
          if (!fence_valid || fence_warp != req.warp || fence_scope != req.scope || fence_sem != req.sem)
            fail("accepted fence not handed to the scope engine");
          open_warp[int'(req.warp)] = 1;
          open_fence[int'(req.warp)] = rec.id;
          handoff[req.warp] = cycle;
          if (req.sem == RVM_SEM_ACQUIRE && req.scope != RVM_SCOPE_WG && reads_open[req.warp] == 0)
            acquires_at_zero++;
          fences_seen++;
          if (rec.must_pass) passes_wanted++;
        end else begin
          if (fence_valid) fail("malformed fence or access handed to the scope engine");
          awaiting_entry.push_back(rec);
        end
        by_id[rec.id] = rec;
        // a request issued behind an open fence is not earlier than that fence
        rec.counted = (req.op == RVM_OP_LOAD || req.op == RVM_OP_ATOMIC) && int'(req.warp) < Warps && !open;
        if (rec.counted) reads_open[int'(req.warp)]++;
        request_busy[int'({req.warp, req.tag})] = rec.id;
        sent++;
      end
      if (fence_valid && !(req_valid && req_ready)) fail("fence handed over without a request");
      if (prt_alloc_valid && prt_alloc_ready) begin
        if (awaiting_entry.size() == 0) fail("table entry allocated with no request waiting");
        else begin
          request_record waiting;
          waiting = awaiting_entry.pop_front();
          waiting.prt = int'(prt_alloc_index);
          by_prt[waiting.prt] = waiting.id;
          if (prt_alloc_entry.warp != waiting.req.warp || prt_alloc_entry.tag != waiting.req.tag ||
              prt_alloc_entry.op != waiting.req.op)
            fail("table entry of the wrong request");
        end
      end
      if (req_ready && hold) fail("request ready under hold");
      if (req_ready && !l2_ready) fail("request ready while the slices are not ready");
      if (req_ready && mode_request && !applied_since_reset) fail("request ready before the first apply");

      // coalescer outputs, one item per cycle in stream order
      if (lreq_valid && lreq_ready) begin
        pending_line p;
        check_lreq();
        line_counts[lreq.op][lreq.space]++;
        if (lines == 0) first_line = cycle;
        last_line = cycle;
        lines++;
        p = new;
        p.lreq = lreq;
        p.due = cycle + $urandom_range(1, 40);
        pipe.push_back(p);
        if (count_valid) begin
          for (int i = 0; i < int'(count_writes); i++) begin
            pending_ack a;
            a = new;
            a.warp = int'(count_warp);
            a.due = cycle + $urandom_range(2, 60);
            a.error = ($urandom_range(0, 49) == 0);
            acks.push_back(a);
            tb_writes[count_warp]++;
          end
        end
      end else if (count_valid && !(err_beat_valid && err_beat_ready)) begin
        fail("count without a line request");
      end
      if (err_beat_valid && err_beat_ready) begin
        check_err_beat();
        error_beats++;
      end
      if (err_valid && err_ready) begin
        if (expected_records.size() == 0) fail("unexpected error record");
        else begin
          rvm_err_rec_t e;
          e = expected_records.pop_front();
          records_seen++;
          if (err != e) fail($sformatf("error record %h expected %h", err, e));
        end
      end

      // pipeline and scope stand-ins
      if (beat_valid && beat_ready) beat_pending = 0;

      // acknowledgments delivered in this cycle
      for (int port = 0; port < 2; port++) begin
        if (ack_valid[port]) begin
          tb_writes[ack_warp[port]]--;
          last_ack[ack_warp[port]] = cycle;
          rsp_stalled_since_ack[ack_warp[port]] = 0;
          if (ack_error[port]) tb_sticky[ack_warp[port]] = 1;
        end
      end
      if (rsp_valid && !rsp_ready) begin
        foreach (rsp_stalled_since_ack[w]) rsp_stalled_since_ack[w] = 1;
      end

      // system invalidates, acknowledged after a random delay
      if (sysinv_ack != '0) begin
        sysinv_acked += $countones(sysinv_ack);
        if (sysinv_acked == CFG.num_slices) round_ends.push_back(cycle);
      end
      if (sysinv_valid && sysinv_ready) begin
        if (int'(sysinv_slice) != sysinv_sent) fail("system invalidate out of slice order");
        if (sysinv_sent == 0) begin
          if (round_starts.size() != round_ends.size()) fail("system invalidate round overlaps the last");
          round_starts.push_back(cycle);
          sysinv_acked = 0;
        end
        sysinv_sent = (sysinv_sent + 1) % CFG.num_slices;
        sysinv_due.push_back(cycle + $urandom_range(1, 25));
      end
      if (read_done_valid) begin
        outstanding_reads[read_done_warp]--;
        if (outstanding_reads[read_done_warp] < 0) fail("read done without a counted read");
      end
      if (rsp_was_stalled && (!rsp_valid || rsp != stalled_rsp)) fail("response changed while stalled");
      rsp_was_stalled = rsp_valid && !rsp_ready;
      stalled_rsp = rsp;
      if (rsp_valid && rsp_ready) begin
        if (!rsp.beat_valid && rsp.fence_done == '0) fail("empty response transfer");
        if (rsp.beat_valid) check_rsp();
        check_fence_mask();
      end

      // next acknowledgments, one per port
      begin
        logic [1:0] av;
        int taken;
        av = '0;
        taken = 0;
        for (int i = 0; i < acks.size() && taken < 2; i++) begin
          if (!acks_held && acks[i].due <= cycle && $urandom_range(0, 3) != 0) begin
            ack_warp[taken] <= 6'(acks[i].warp);
            ack_error[taken] <= acks[i].error;
            av[taken] = 1'b1;
            acks.delete(i);
            i--;
            taken++;
          end
        end
        ack_valid <= av;
        acks_now = (av != '0);
      end
      begin
        logic [1:0] sv;
        sv = '0;
        for (int port = 0; port < 2; port++) begin
          if (sysinv_due.size() > 0 && sysinv_due[0] <= cycle) begin
            sv[port] = 1'b1;
            void'(sysinv_due.pop_front());
          end
        end
        sysinv_ack <= sv;
      end
      sysinv_ready <= ($urandom_range(0, 2) != 0);
      pipe_empty <= (pipe.size() == 0) && !beat_pending;

      // slices not ready now and then, and a carve-out or aperture change under traffic
      if (l2_low > 0) l2_low--;
      else if (stream == 0 && $urandom_range(0, 999) == 0) l2_low = $urandom_range(1, 20);
      l2_ready <= (cycle > 5) && (l2_low == 0);
      if (cycle == next_mode && !mode_request && stream == 0 && directed == 0) begin
        shadow_carve = 3'($urandom_range(0, 4));
        if ($urandom_range(0, 1) == 0) begin
          shadow_base = 40'({$urandom, $urandom}) & 40'h0f_ffff_f000;
          shadow_limit = shadow_base + 40'($urandom_range(1, 1 << 20)) | 40'hfff;
        end
        carve_ways_shadow <= shadow_carve;
        aperture_base_shadow <= shadow_base;
        aperture_limit_shadow <= shadow_limit;
        mode_request <= 1'b1;
        next_mode = cycle + $urandom_range(1000, 4000);
      end else if (cycle == next_mode) begin
        next_mode = cycle + 100;
      end

      // next beat toward the response assembly
      if (!beat_pending && pipe.size() > 0) begin
        int pick;
        int due[$];
        pick = -1;
        due.delete();
        foreach (pipe[i]) if (pipe[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) pick = due[$urandom_range(0, due.size() - 1)];
        if (pick >= 0) begin
          beat_hold = make_beat(pipe[pick].lreq);
          pipe.delete(pick);
          beat_pending = 1;
        end
      end
      beat_valid <= beat_pending;
      beat <= beat_hold;


      // random backpressure
      lreq_ready <= !lines_stalled && ((stream != 0) || ($urandom_range(0, 3) != 0));
      err_ready <= ($urandom_range(0, 2) != 0);
      rsp_ready <= !rsp_held && (rsp_always || ($urandom_range(0, 4) != 0));

      // next request, held until accepted
      if (!req_valid || req_ready) begin
        if (stream != 0 && sent < requests_total) begin
          req <= stream_request(sent);
          req_valid <= 1'b1;
        end else if (directed != 0) begin
          bit quiet_now;
          bit issued;
          quiet_now = (sent == answered) && (acks.size() == 0) && (ack_valid == 2'b00) &&
              (pipe.size() == 0) && !beat_pending && !(req_valid && req_ready);
          issued = 0;
          if (script_wait > 0) script_wait--;
          while (!issued && script_wait == 0 && script.size() > 0 && (!script[0].quiet || quiet_now)) begin
            script_step_t step;
            step = script.pop_front();
            unique case (step.kind)
              STEP_REQUEST: begin
                rvm_sm_req_t r;
                r = step.req;
                r.tag = 8'(sent);
                req <= r;
                req_valid <= 1'b1;
                script_must_pass = step.must_pass;
                script_must_take = step.must_take;
                issued = 1;
              end
              STEP_STALL_LINES: lines_stalled = 1;
              STEP_FREE_LINES: lines_stalled = 0;
              STEP_HOLD_ACKS: acks_held = 1;
              STEP_FREE_ACKS: acks_held = 0;
              STEP_HOLD_RSP: rsp_held = 1;
              STEP_FREE_RSP: begin
                rsp_held = 0;
                window_transfers = 2;
                window_done = 0;
              end
              default: script_wait = step.cycles;
            endcase
          end
          if (!issued) req_valid <= 1'b0;
        end else if (stream == 0 && sent < requests_total && $urandom_range(0, 3) != 0) begin
          rvm_sm_req_t r;
          int tries;
          tries = 0;
          do begin
            r = random_request(sent + tries);
            tries++;
          end while (request_busy.exists(int'({r.warp, r.tag})) ||
                     (open_warp.exists(int'(r.warp)) && $urandom_range(0, 9) != 0));
          req <= r;
          req_valid <= 1'b1;
        end else begin
          req_valid <= 1'b0;
        end
      end

      if (cycle > watchdog) begin
        fail("watchdog expired");
        $finish;
      end
      if (sent == requests_total && answered == requests_total && expected.size() == 0 &&
          acks.size() == 0 && ack_valid == 2'b00 && !acks_now && !mode_request) begin
        if (expected_records.size() != 0) fail("error records missing");
        foreach (outstanding_reads[warp]) begin
          if (outstanding_reads[warp] != 0) fail($sformatf("warp %0d reads not returned", warp));
        end
        $display("tb_coalescer: %0d requests, %0d cycles, %0d injected data errors, patterns %p",
                 answered, cycle, injected_data, pattern_counts);
        $display("tb_coalescer: line requests (op x space) %p, %0d error beats, %0d fences, %0d records",
                 line_counts, error_beats, fences_seen, records_seen);
        $display("tb_coalescer: %0d releases (%0d timed, longest %0d cycles after the last acknowledgment), %0d acquires, %0d system acquires, %0d WRITE statuses, %0d mode applies",
                 release_checked, release_timed, release_latency_max, acquire_checked, system_checked,
                 write_status_seen, mode_applies);
        if (stream != 0) begin
          $display("tb_coalescer: stream %0d, %0d line requests in %0d cycles", stream, lines,
                   last_line - first_line + 1);
          if (lines != requests_total * (stream == 1 ? 1 : Lanes)) fail("line request count of the stream");
          if (lines * 100 < (last_line - first_line + 1) * 98) fail("line requests fewer than one per cycle");
        end
        foreach (tb_writes[w]) if (tb_writes[w] != 0) fail($sformatf("warp %0d has %0d writes not acknowledged at the end", w, tb_writes[w]));
        if (reset_at != 0 && resets == 0) fail("the reset in mid traffic did not happen");
        $display("tb_coalescer: at most %0d completions in one transfer, %0d transfers with a beat and completions",
                 most_together, completions_on_beats);
        if (directed == 1) begin
          $display("tb_coalescer: directed script, %0d acquires handed over with no read outstanding",
                   acquires_at_zero);
          if (acquires_at_zero == 0) fail("no acquire handed over with the read counter at zero");
        end
        if (directed == 2) begin
          $display("tb_coalescer: %0d of %0d fences completed past a stalled line request", passes_checked,
                   passes_wanted);
          if (passes_wanted == 0 || passes_checked != passes_wanted) fail("fences that had to pass were not checked");
        end
        if (directed == 4) begin
          $display("tb_coalescer: %0d fences taken past a full skid register, %0d past a malformed fence",
                   takes_past_skid, takes_past_bad);
          if (takes_past_skid == 0 || takes_past_bad == 0) fail("the skid script did not reach both cases");
        end
        if (directed == 3) begin
          if (windows_checked != 1) fail("the completions of every warp were not checked after the held port");
          if (most_together < Warps / 2) fail($sformatf("at most %0d completions in one transfer", most_together));
          if (completions_on_beats == 0) fail("no completion rode on a load beat");
        end
        if (errors == 0) $display("PASS tb_coalescer seed %0d", seed);
        else $display("FAIL tb_coalescer seed %0d: %0d errors", seed, errors);
        $finish;
      end

      // reset in mid traffic: every transaction in flight is dropped, the sm and network with it
      if (reset_at != 0 && cycle == reset_at) begin
        $display("tb_coalescer: reset at cycle %0d with %0d requests unanswered", cycle, sent - answered);
        rst_n <= 1'b0;
        reset_hold = 3;
        resets++;
        clear_state();
        req_valid <= 1'b0;
        beat_valid <= 1'b0;
        ack_valid <= '0;
        sysinv_ack <= '0;
        l2_ready <= 1'b0;
        pipe_empty <= 1'b1;
      end
    end else if (resets > 0) begin
      // nothing is offered or taken while in reset
      if (req_ready || lreq_valid || err_beat_valid || fence_valid || err_valid || rsp_valid ||
          fence_done != '0 || sysinv_valid || prt_alloc_valid || count_valid || read_done_valid ||
          invalidate || mode_applied)
        fail("a handshake signal is active in reset");
      if (reset_hold > 0) reset_hold--;
      else begin
        rst_n <= 1'b1;
        mode_request <= 1'b1;
      end
    end
  end

  function automatic void clear_state();
    expected.delete();
    expected_records.delete();
    by_id.delete();
    by_prt.delete();
    open_warp.delete();
    open_fence.delete();
    awaiting_entry.delete();
    rsp_was_stalled = 0;
    request_busy.delete();
    outstanding_reads.delete();
    pipe.delete();
    beat_pending = 0;
    acks.delete();
    acks_now = 0;
    sysinv_due.delete();
    sysinv_sent = 0;
    sysinv_acked = 0;
    round_starts.delete();
    round_ends.delete();
    invalidate_cycles.delete();
    for (int w = 0; w < Warps; w++) begin
      tb_writes[w] = 0;
      tb_sticky[w] = 0;
      last_ack[w] = 0;
      last_read[w] = 0;
      handoff[w] = 0;
      reads_open[w] = 0;
      rsp_stalled_since_ack[w] = 0;
    end
    sent = 0;
    answered = 0;
    applied_since_reset = 0;
    model.carve = 3'd4;
    model.base = '0;
    model.limit = '1;
    next_mode = cycle + 1500;
  endfunction

  final begin
    if (!(sent == requests_total && answered == requests_total)) begin
      $display("FAIL tb_coalescer seed %0d: ended with %0d of %0d answered", seed, answered, sent);
    end
  end

endmodule
