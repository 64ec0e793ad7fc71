package rvm_tb_pkg;
  import rvm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned STALL_CYCLES = 10000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned TB_WARPS = 64;
  localparam int unsigned TB_L1_WAYS = 4;
  localparam int unsigned AXI_LATENCY = 144;
  localparam int unsigned AXI_LATENCY_RANDOM = 32;
  localparam int unsigned RESET_SWEEP_LIMIT = 256;

  // register offsets
  localparam logic [11:0] CSR_ID = 12'h000;
  localparam logic [11:0] CSR_VERSION = 12'h004;
  localparam logic [11:0] CSR_CONFIG = 12'h008;
  localparam logic [11:0] CSR_APERTURE_BASE = 12'h010;
  localparam logic [11:0] CSR_APERTURE_LIMIT = 12'h014;
  localparam logic [11:0] CSR_HASH = 12'h018;
  localparam logic [11:0] CSR_MODE_PENDING = 12'h01C;
  localparam logic [11:0] CSR_CARVE = 12'h040;
  localparam logic [11:0] CSR_ERR_STATUS = 12'h080;
  localparam logic [11:0] CSR_ERR_OVERFLOW = 12'h084;
  localparam logic [11:0] CSR_ERR_INFO = 12'h088;
  localparam logic [11:0] CSR_ERR_ADDR_LO = 12'h08C;
  localparam logic [11:0] CSR_ERR_ADDR_HI = 12'h090;
  localparam logic [11:0] CSR_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] CSR_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] CSR_MAINT_CMD = 12'h100;
  localparam logic [11:0] CSR_COUNTER = 12'h200;

  // program items
  typedef enum int {
    ITEM_REQ,
    ITEM_DRAIN,
    ITEM_DELAY,
    ITEM_WAIT_FLAG,
    ITEM_SET_FLAG
  } item_e;

  // byte history entry: wild, value, writing op
  typedef struct packed {
    logic        wild;
    logic [7:0]  value;
    logic [31:0] op_id;
  } hist_entry_t;

  typedef class rvm_tb_env;
  typedef int unsigned uint_list_t[];

  function automatic int unsigned size_bytes(logic [1:0] size);
    return 1 << size;
  endfunction

  function automatic logic [7:0] initial_byte(longint unsigned addr);
    logic [63:0] x;
    x = (addr >> 3) * 64'h9E3779B97F4A7C15 ^ 64'hC2B2AE3D27D4EB4F;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[8*(addr%8)+:8];
  endfunction

  function automatic logic [31:0] fp32_add(logic [31:0] a, logic [31:0] b);
    logic sa, sb, sign;
    logic [7:0] ea, eb;
    int xa, xb, x, d;
    logic [23:0] ma, mb;
    logic [27:0] fa, fb, s, lost;
    logic [24:0] m;
    logic round_up;
    int e;
    ea = a[30:23];
    eb = b[30:23];
    if ((ea == 8'hFF && a[22:0] != 0) || (eb == 8'hFF && b[22:0] != 0)) return 32'h7FC00000;
    if (ea == 8'hFF && eb == 8'hFF) return (a[31] == b[31]) ? a : 32'h7FC00000;
    if (ea == 8'hFF) return a;
    if (eb == 8'hFF) return b;
    ma = {ea != 0, a[22:0]};
    mb = {eb != 0, b[22:0]};
    xa = (ea == 0) ? 1 : int'(ea);
    xb = (eb == 0) ? 1 : int'(eb);
    sa = a[31];
    sb = b[31];
    if (xa < xb || (xa == xb && ma < mb)) begin
      {sa, sb} = {sb, sa};
      {ma, mb} = {mb, ma};
      {xa, xb} = {xb, xa};
    end
    d  = xa - xb;
    fa = {1'b0, ma, 3'b000};
    fb = {1'b0, mb, 3'b000};
    if (d >= 27) begin
      fb = (mb != 0) ? 28'd1 : 28'd0;
    end else if (d > 0) begin
      lost = fb & ((28'd1 << d) - 1);
      fb   = (fb >> d) | ((lost != 0) ? 28'd1 : 28'd0);
    end
    s = (sa == sb) ? fa + fb : fa - fb;
    if (s == 0) return (sa == sb) ? {sa, 31'd0} : 32'd0;
    sign = sa;
    x = xa;
    if (s[27]) begin
      s = (s >> 1) | {27'd0, s[0]};
      x++;
    end else begin
      while (!s[26] && x > 1) begin
        s = s << 1;
        x--;
      end
    end
    round_up = s[2] && (s[1] || s[0] || s[3]);
    m = {1'b0, s[26:3]} + {24'd0, round_up};
    if (m[24]) begin
      m = m >> 1;
      x++;
    end
    e = m[23] ? x : 0;
    if (e >= 255) return {sign, 8'hFF, 23'd0};
    return {sign, e[7:0], m[22:0]};
  endfunction

  function automatic logic [63:0] amo_result(rvm_amo_e amo, bit wide, logic [63:0] old_value,
                                             logic [63:0] data, logic [63:0] compare);
    logic [63:0] o, v, c, r;
    o = wide ? old_value : {32'd0, old_value[31:0]};
    v = wide ? data : {32'd0, data[31:0]};
    c = wide ? compare : {32'd0, compare[31:0]};
    case (amo)
      RVM_AMO_ADD: r = o + v;
      RVM_AMO_SMIN:
      r = wide ?
          (($signed(o) < $signed(v)) ? o : v) : (($signed(o[31:0]) < $signed(v[31:0])) ? o : v);
      RVM_AMO_SMAX:
      r = wide ?
          (($signed(o) > $signed(v)) ? o : v) : (($signed(o[31:0]) > $signed(v[31:0])) ? o : v);
      RVM_AMO_UMIN: r = (o < v) ? o : v;
      RVM_AMO_UMAX: r = (o > v) ? o : v;
      RVM_AMO_AND: r = o & v;
      RVM_AMO_OR: r = o | v;
      RVM_AMO_XOR: r = o ^ v;
      RVM_AMO_EXCH: r = v;
      RVM_AMO_CAS: r = (o == c) ? v : o;
      RVM_AMO_FADD: r = {32'd0, fp32_add(o[31:0], v[31:0])};
      default: r = o;
    endcase
    return wide ? r : {32'd0, r[31:0]};
  endfunction

  class rvm_tb_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E3779B97F4A7C15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function logic [63:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int unsigned below(int unsigned n);
      logic [63:0] r;
      if (n == 0) return 0;
      r = next();
      return int'(r[63:32] % n);
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned pct);
      return below(100) < pct;
    endfunction

    function bit ppm(int unsigned rate);
      return below(1000000) < rate;
    endfunction
  endclass

  // vector clock, never changed after it is shared
  class rvm_tb_vc;
    int unsigned v[];

    function new(int unsigned n);
      v = new[n];
      foreach (v[i]) v[i] = 0;
    endfunction

    function rvm_tb_vc clone();
      rvm_tb_vc c = new(v.size());
      foreach (v[i]) c.v[i] = v[i];
      return c;
    endfunction

    function void merge(rvm_tb_vc other);
      foreach (v[i]) if (other.v[i] > v[i]) v[i] = other.v[i];
    endfunction
  endclass

  class rvm_tb_op;
    item_e kind = ITEM_REQ;
    longint unsigned arg;
    longint unsigned until_cycle;
    bit ignore_fence;
    bit no_data_check;
    int warp_override = -1;
    int issuer;

    rvm_sm_req_t req;
    int sm = -1;
    int gwarp;
    int id;
    int unsigned seq;
    rvm_tb_vc vc;
    longint unsigned present_cycle;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;
    bit accepted;
    bit done;
    bit malformed;
    bit mode_window;
    bit shared_unknown;
    rvm_err_e expect_err[RVM_LANES];
    rvm_err_e alt_err[RVM_LANES];
    rvm_err_e expect_status;
    bit status_write_ok;
    rvm_lane_mask_t active;
    rvm_lane_mask_t answered;
    int beats;
    logic [63:0] result[RVM_LANES];
    rvm_err_e result_err[RVM_LANES];
    rvm_err_e status;
    bit amo_exact[RVM_LANES];
    logic [63:0] amo_expect[RVM_LANES];

    function new();
      req = '0;
      foreach (expect_err[i]) begin
        expect_err[i] = RVM_ERR_NONE;
        alt_err[i] = RVM_ERR_NONE;
        result[i] = '0;
        result_err[i] = RVM_ERR_NONE;
        amo_exact[i] = 0;
        amo_expect[i] = '0;
      end
      expect_status = RVM_ERR_NONE;
      status = RVM_ERR_NONE;
      active = '0;
      answered = '0;
    endfunction

    function bit is_load();
      return req.op == RVM_OP_LOAD;
    endfunction

    function bit is_write();
      return req.op == RVM_OP_STORE || req.op == RVM_OP_ATOMIC;
    endfunction

    function string describe();
      return $sformatf(
          "sm%0d warp %0d tag %0d op %0d space %0d size %0d scope %0d policy %0d sem %0d mask %08x",
          sm,
          req.warp,
          req.tag,
          req.op,
          req.space,
          size_bytes(
              req.size
          ),
          req.scope,
          req.policy,
          req.sem,
          req.lane_mask
      );
    endfunction
  endclass

  // request builders
  function automatic rvm_tb_op make_req(rvm_op_e op, rvm_space_e space, logic [1:0] size,
                                        rvm_scope_e scope, rvm_policy_e policy);
    rvm_tb_op o = new();
    o.req.op = op;
    o.req.space = space;
    o.req.size = rvm_size_e'(size);
    o.req.scope = scope;
    o.req.policy = policy;
    o.req.sem = RVM_SEM_ACQUIRE;
    o.req.amo = RVM_AMO_ADD;
    return o;
  endfunction

  function automatic rvm_tb_op make_fence(rvm_sem_e sem, rvm_scope_e scope);
    rvm_tb_op o = make_req(RVM_OP_FENCE, RVM_SPACE_GLOBAL, 2'd0, scope, RVM_POL_NORMAL);
    o.req.sem = sem;
    return o;
  endfunction

  function automatic rvm_tb_op make_item(item_e kind, longint unsigned arg);
    rvm_tb_op o = new();
    o.kind = kind;
    o.arg  = arg;
    return o;
  endfunction

  function automatic void set_lane(rvm_tb_op o, int lane, longint unsigned addr,
                                   logic [63:0] data = '0, logic [63:0] compare = '0);
    o.req.lane_mask[lane] = 1'b1;
    o.req.lane[lane].addr = rvm_addr_t'(addr);
    o.req.lane[lane].data = data;
    o.req.lane[lane].compare = compare;
  endfunction

  // warp program, a list of items
  class rvm_tb_prog;
    rvm_tb_op items[$];

    function void add(rvm_tb_op o);
      items.push_back(o);
    endfunction

    virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                    longint unsigned now);
      while (items.size() > 0) begin
        rvm_tb_op it = items[0];
        case (it.kind)
          ITEM_REQ: begin
            void'(items.pop_front());
            return it;
          end
          ITEM_DRAIN: begin
            if (outstanding != 0) return null;
            void'(items.pop_front());
          end
          ITEM_DELAY: begin
            if (it.until_cycle == 0) it.until_cycle = now + it.arg;
            if (now < it.until_cycle) return null;
            void'(items.pop_front());
          end
          ITEM_WAIT_FLAG: begin
            if (!env.flag_set(int'(it.arg))) return null;
            void'(items.pop_front());
          end
          ITEM_SET_FLAG: begin
            env.set_flag(int'(it.arg));
            void'(items.pop_front());
          end
          default: void'(items.pop_front());
        endcase
      end
      return null;
    endfunction

    virtual function void complete(rvm_tb_env env, rvm_tb_op op);
    endfunction

    virtual function bit finished();
      return items.size() == 0;
    endfunction
  endclass

  class rvm_tb_warp;
    int index;
    rvm_tb_prog prog;
    int outstanding;
    int reads_outstanding;
    bit fence_open;
    int next_tag;
    bit tag_busy[256];

    function new(int index);
      this.index = index;
      foreach (tag_busy[i]) tag_busy[i] = 0;
      next_tag = 0;
    endfunction

    function int alloc_tag();
      for (int i = 0; i < 256; i++) begin
        int t = (next_tag + i) % 256;
        if (!tag_busy[t]) begin
          tag_busy[t] = 1;
          next_tag = (t + 1) % 256;
          return t;
        end
      end
      return -1;
    endfunction

    function void reset();
      outstanding = 0;
      reads_outstanding = 0;
      fence_open = 0;
      foreach (tag_busy[i]) tag_busy[i] = 0;
      prog = null;
    endfunction
  endclass

  // SM request and response port model
  class rvm_tb_sm;
    rvm_tb_env env;
    int index;
    rvm_tb_rng rng;
    rvm_tb_warp warps[TB_WARPS];

    int unsigned gap_pct = 10;
    int unsigned rsp_ready_pct = 85;
    int unsigned max_outstanding = 6;
    bit sticky;

    bit req_valid;
    rvm_sm_req_t req;
    rvm_tb_op current;
    bit rsp_ready;

    bit req_ready_in;
    bit rsp_valid_in;
    rvm_sm_rsp_t rsp_in;
    int rr;

    function new(rvm_tb_env env, int index, longint unsigned seed);
      this.env = env;
      this.index = index;
      rng = new(seed);
      foreach (warps[i]) warps[i] = new(i);
      req = '0;
    endfunction

    function void reset();
      foreach (warps[i]) warps[i].reset();
      req_valid = 0;
      current   = null;
      rsp_ready = 0;
    endfunction

    function bit busy();
      if (req_valid) return 1;
      foreach (warps[i]) begin
        if (warps[i].outstanding != 0) return 1;
        if (warps[i].prog != null && !warps[i].prog.finished()) return 1;
      end
      return 0;
    endfunction

    function void drive(longint unsigned now);
      rsp_ready = rng.percent(rsp_ready_pct);
      if (req_valid) return;
      if (rng.percent(gap_pct)) return;
      for (int k = 0; k < TB_WARPS; k++) begin
        int w = (rr + k) % TB_WARPS;
        rvm_tb_warp warp = warps[w];
        rvm_tb_op op;
        int tag;
        if (warp.prog == null) continue;
        if (warp.outstanding >= int'(max_outstanding)) continue;
        if (warp.fence_open && !(warp.prog.items.size() > 0 && warp.prog.items[0].ignore_fence))
          continue;
        op = warp.prog.next(env, index, w, warp.outstanding, now);
        if (op == null) continue;
        tag = warps[(op.warp_override>=0)?op.warp_override : w].alloc_tag();
        if (tag < 0) begin
          env.fail($sformatf("sm%0d warp %0d ran out of tags", index, w));
          return;
        end
        op.issuer = w;
        op.req.warp = rvm_warp_t'((op.warp_override >= 0) ? op.warp_override : w);
        op.req.tag = 8'(tag);
        op.sm = index;
        op.present_cycle = now;
        warp.outstanding++;
        current = op;
        req = op.req;
        req_valid = 1;
        rr = sticky ? w : (w + 1) % TB_WARPS;
        return;
      end
    endfunction

    function void sample_request(longint unsigned now);
      if (req_valid && req_ready_in) begin
        req_valid = 0;
        env.accept(index, current);
        current = null;
      end
    endfunction

    function void sample_response(longint unsigned now);
      if (rsp_valid_in && rsp_ready) env.sb.beat(index, rsp_in);
    endfunction

    function void release_op(rvm_tb_op op);
      rvm_tb_warp warp = warps[op.issuer];
      warp.outstanding--;
      warps[op.req.warp].tag_busy[op.req.tag] = 0;
      if (warp.prog != null) warp.prog.complete(env, op);
    endfunction
  endclass

  // AXI backing store shared by every port
  class rvm_tb_mem;
    logic [7:0] data[longint unsigned];
    bit poison[longint unsigned];

    function logic [7:0] read(longint unsigned addr);
      if (data.exists(addr)) return data[addr];
      return initial_byte(addr);
    endfunction

    function void write(longint unsigned addr, logic [7:0] value);
      data[addr] = value;
    endfunction

    function bit poisoned(longint unsigned sector_addr);
      return poison.exists(sector_addr) && poison[sector_addr];
    endfunction
  endclass

  // read burst, write burst and queued write beat
  typedef struct packed {
    logic [7:0] id;
    logic [39:0] addr;
    logic [2:0] beats;
    logic [2:0] sent;
    logic [63:0] due;
    logic [1023:0] data;
  } axi_read_t;

  typedef struct packed {
    logic [7:0]    id;
    logic [39:0]   addr;
    logic [2:0]    beats;
    logic [2:0]    received;
    logic [1023:0] data;
    logic [127:0]  strb;
    logic [3:0]    user;
    logic [63:0]   due;
    logic          error;
  } axi_write_t;

  class rvm_tb_axi;
    rvm_tb_env env;
    int index;
    rvm_tb_rng rng;
    rvm_tb_mem mem;

    int unsigned ar_ready_pct = 80;
    int unsigned aw_ready_pct = 80;
    int unsigned w_ready_pct = 80;
    int unsigned latency = AXI_LATENCY;
    int unsigned latency_random = AXI_LATENCY_RANDOM;
    int unsigned b_latency_min = 10;
    int unsigned b_latency_max = 60;
    int unsigned slverr_ppm;
    int unsigned decerr_ppm;
    int unsigned poison_ppm;
    int unsigned write_err_ppm;
    bit interleave;
    bit snapshot_at_ar;

    // one-shot faults: sector address to 1 slverr, 2 decerr, 3 poison
    int read_fault[longint unsigned];
    int write_fault[longint unsigned];

    axi_read_t reads[$];
    axi_write_t aws[$];
    axi_write_t bq[$];
    int active = -1;
    int outstanding_sectors;
    int unsigned read_beats;
    int unsigned write_bursts;
    int unsigned reads_accepted;

    bit ar_ready;
    bit aw_ready;
    bit w_ready;
    bit r_valid;
    rvm_axi_r_t r;
    bit b_valid;
    rvm_axi_b_t b;
    axi_write_t b_current;

    bit aw_valid_in;
    rvm_axi_aw_t aw_in;
    bit w_valid_in;
    rvm_axi_w_t w_in;
    bit b_ready_in;
    bit ar_valid_in;
    rvm_axi_ar_t ar_in;
    bit r_ready_in;

    bit prev_aw_wait;
    rvm_axi_aw_t prev_aw;
    bit prev_w_wait;
    rvm_axi_w_t prev_w;
    bit prev_ar_wait;
    rvm_axi_ar_t prev_ar;
    rvm_axi_w_t early_w[$];

    function new(rvm_tb_env env, int index, rvm_tb_mem mem, longint unsigned seed);
      this.env = env;
      this.index = index;
      this.mem = mem;
      rng = new(seed);
      r = '0;
      b = '0;
    endfunction

    function void reset();
      reads.delete();
      aws.delete();
      bq.delete();
      early_w.delete();
      active = -1;
      outstanding_sectors = 0;
      r_valid = 0;
      b_valid = 0;
      prev_aw_wait = 0;
      prev_w_wait = 0;
      prev_ar_wait = 0;
    endfunction

    function bit busy();
      return reads.size() != 0 || aws.size() != 0 || bq.size() != 0;
    endfunction

    function void pick_read(longint unsigned now);
      int eligible[$];
      foreach (reads[i]) begin
        bit first = 1;
        if (reads[i].due > now) continue;
        if (reads[i].sent != 0 && !interleave && i != active) continue;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) first = 0;
        if (first) eligible.push_back(i);
      end
      if (active >= 0 && !interleave) begin
        return;
      end
      if (eligible.size() == 0) begin
        active = -1;
        return;
      end
      active = eligible[rng.below(eligible.size())];
    endfunction

    function void drive(longint unsigned now);
      ar_ready = rng.percent(ar_ready_pct);
      aw_ready = rng.percent(aw_ready_pct);
      w_ready  = rng.percent(w_ready_pct);

      // read data
      if (!r_valid) begin
        if (interleave || active < 0) pick_read(now);
        if (active >= 0) begin
          axi_read_t rd = reads[active];
          longint unsigned sector_addr = longint'(rd.addr) + 32 * rd.sent;
          int fault = 0;
          r = '0;
          r.id = rd.id;
          r.last = (rd.sent + 1 == rd.beats);
          if (snapshot_at_ar) r.data = rd.data[256*rd.sent+:256];
          else for (int k = 0; k < 32; k++) r.data[8*k+:8] = mem.read(sector_addr + k);
          r.resp = RVM_AXI_OKAY;
          r.user = mem.poisoned(sector_addr);
          if (read_fault.exists(sector_addr)) begin
            fault = read_fault[sector_addr];
            read_fault.delete(sector_addr);
          end else if (rng.ppm(slverr_ppm)) fault = 1;
          else if (rng.ppm(decerr_ppm)) fault = 2;
          else if (rng.ppm(poison_ppm)) fault = 3;
          if (fault == 1) r.resp = RVM_AXI_SLVERR;
          if (fault == 2) r.resp = RVM_AXI_DECERR;
          if (fault == 3) r.user = 1;
          if (fault != 0) begin
            r.data = ~r.data ^ {8{32'hDEADBEEF}};
            env.ref_model.note_read_fault(sector_addr, fault, now);
          end
          if (r.user) env.ref_model.note_read_fault(sector_addr, 3, now);
          r_valid = 1;
        end
      end

      // write responses
      if (!b_valid && bq.size() != 0) begin
        int eligible[$];
        foreach (bq[i]) begin
          bit first = 1;
          if (bq[i].due > now) continue;
          for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) first = 0;
          if (first) eligible.push_back(i);
        end
        if (eligible.size() != 0) begin
          int k = eligible[rng.below(eligible.size())];
          b_current = bq[k];
          bq.delete(k);
          b = '0;
          b.id = b_current.id;
          b.resp = b_current.error ? RVM_AXI_SLVERR : RVM_AXI_OKAY;
          if (!b_current.error) commit(b_current);
          else env.ref_model.note_write_fault(longint'(b_current.addr), now);
          b_valid = 1;
        end
      end
    endfunction

    function void commit(axi_write_t wr);
      for (int s = 0; s < int'(wr.beats); s++) begin
        longint unsigned sector_addr = longint'(wr.addr) + 32 * s;
        bit full = &wr.strb[32*s+:32];
        for (int k = 0; k < 32; k++)
        if (wr.strb[32*s+k]) mem.write(sector_addr + k, wr.data[256*s+8*k+:8]);
        if (wr.user[s]) mem.poison[sector_addr] = 1;
        else if (full && mem.poison.exists(sector_addr)) mem.poison.delete(sector_addr);
      end
      env.ref_model.note_memory_write(wr);
    endfunction

    function void check_burst(string channel, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst);
      if (len > 3) env.fail($sformatf("axi%0d %s len %0d above 3", index, channel, len));
      if (size != RVM_AXI_SIZE_32B) env.fail($sformatf("axi%0d %s size %0d", index, channel, size));
      if (burst != RVM_AXI_INCR) env.fail($sformatf("axi%0d %s burst %0d", index, channel, burst));
      if (addr[4:0] != 0)
        env.fail($sformatf("axi%0d %s address %h unaligned", index, channel, addr));
      if (int'(addr[6:5]) + int'(len) > 3)
        env.fail($sformatf("axi%0d %s burst at %h len %0d crosses a line", index, channel, addr, len
                 ));
    endfunction

    function void sample (longint unsigned now);
      // stable payload while waiting
      if (prev_ar_wait && (!ar_valid_in || ar_in != prev_ar))
        env.fail($sformatf("axi%0d AR changed before ready", index));
      if (prev_aw_wait && (!aw_valid_in || aw_in != prev_aw))
        env.fail($sformatf("axi%0d AW changed before ready", index));
      if (prev_w_wait && (!w_valid_in || w_in != prev_w))
        env.fail($sformatf("axi%0d W changed before ready", index));
      prev_ar_wait = ar_valid_in && !ar_ready;
      prev_ar = ar_in;
      prev_aw_wait = aw_valid_in && !aw_ready;
      prev_aw = aw_in;
      prev_w_wait = w_valid_in && !w_ready;
      prev_w = w_in;
      if (!r_ready_in || !b_ready_in) env.fail($sformatf("axi%0d RREADY or BREADY low", index));

      // read address
      if (ar_valid_in && ar_ready) begin
        axi_read_t rd;
        check_burst("AR", ar_in.addr, ar_in.len, ar_in.size, ar_in.burst);
        foreach (reads[i])
        if (reads[i].id == ar_in.id)
          env.fail($sformatf("axi%0d ARID %0d reused while outstanding", index, ar_in.id));
        if (ar_in.id >= env.rd_ids)
          env.fail($sformatf("axi%0d ARID %0d out of range", index, ar_in.id));
        rd.id = ar_in.id;
        rd.addr = ar_in.addr;
        rd.beats = 3'(ar_in.len + 1);
        rd.sent = 0;
        rd.due = now + latency + rng.below(latency_random + 1);
        for (int k = 0; k < 128; k++) rd.data[8*k+:8] = mem.read(longint'(ar_in.addr) + k);
        outstanding_sectors += int'(rd.beats);
        if (outstanding_sectors > int'(env.rd_sectors))
          env.fail($sformatf("axi%0d %0d read sectors outstanding", index, outstanding_sectors));
        reads.push_back(rd);
        reads_accepted++;
      end

      // read data
      if (r_valid && r_ready_in) begin
        read_beats++;
        env.note_read_beat(index);
        reads[active].sent++;
        if (reads[active].sent == reads[active].beats) begin
          outstanding_sectors -= int'(reads[active].beats);
          reads.delete(active);
          active = -1;
        end
        r_valid = 0;
      end

      // write address and data
      if (aw_valid_in && aw_ready) begin
        axi_write_t wr;
        int slice;
        check_burst("AW", aw_in.addr, aw_in.len, aw_in.size, aw_in.burst);
        wr = '0;
        wr.id = aw_in.id;
        wr.addr = aw_in.addr;
        wr.beats = 3'(aw_in.len + 1);
        slice =
            int'(rvm_slice_of(rvm_line_t'(aw_in.addr >> 7), 1'b0, env.slice_bits, env.set_bits));
        if (aw_in.id[7:5] != 0 || aw_in.id[4] != slice[0])
          env.fail($sformatf("axi%0d AWID %h for slice %0d", index, aw_in.id, slice));
        foreach (aws[i])
        if (aws[i].id == aw_in.id)
          env.fail($sformatf("axi%0d AWID %h reused while outstanding", index, aw_in.id));
        foreach (bq[i])
        if (bq[i].id == aw_in.id)
          env.fail($sformatf("axi%0d AWID %h reused while outstanding", index, aw_in.id));
        if (aws.size() + bq.size() >= int'(env.wr_ids))
          env.fail($sformatf("axi%0d more than %0d writes outstanding", index, env.wr_ids));
        env.open_write(longint'(aw_in.addr) >> 7, index);
        aws.push_back(wr);
        while (early_w.size() != 0 && take_w(early_w[0], now)) void'(early_w.pop_front());
      end
      if (w_valid_in && w_ready) begin
        if (early_w.size() != 0 || !take_w(w_in, now)) early_w.push_back(w_in);
      end

      // write response
      if (b_valid && b_ready_in) begin
        if (!b_current.error) env.close_write(longint'(b_current.addr) >> 7);
        else env.close_write(longint'(b_current.addr) >> 7);
        write_bursts++;
        b_valid = 0;
      end
    endfunction

    // attach a W beat to the oldest address still short of data
    function bit take_w(rvm_axi_w_t beat, longint unsigned now);
      foreach (aws[i]) begin
        if (aws[i].received < aws[i].beats) begin
          int s = int'(aws[i].received);
          aws[i].data[256*s+:256] = beat.data;
          aws[i].strb[32*s+:32] = beat.strb;
          aws[i].user[s] = beat.user;
          env.log_write_beat(longint'(aws[i].addr) + 32 * s, beat.user, &beat.strb);
          aws[i].received++;
          if (beat.last != (aws[i].received == aws[i].beats))
            env.fail($sformatf(
                     "axi%0d WLAST %0d on beat %0d of %0d", index, beat.last, s, aws[i].beats));
          if (aws[i].received == aws[i].beats) begin
            axi_write_t wr = aws[i];
            longint unsigned line_addr = longint'(wr.addr) & ~longint'(127);
            wr.due   = now + rng.range(b_latency_min, b_latency_max);
            wr.error = 0;
            if (write_fault.exists(line_addr) && write_fault[line_addr] > 0) begin
              write_fault[line_addr]--;
              wr.error = 1;
            end else if (rng.ppm(write_err_ppm)) wr.error = 1;
            aws.delete(i);
            bq.push_back(wr);
          end
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // APB4 master
  class rvm_tb_apb;
    rvm_tb_env env;
    bit psel;
    bit penable;
    bit pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;

    bit pready_in;
    logic [31:0] prdata_in;
    bit pslverr_in;

    bit pending;
    bit done;
    logic [31:0] rdata;
    bit slverr;

    function new(rvm_tb_env env);
      this.env = env;
    endfunction

    function void reset();
      psel = 0;
      penable = 0;
      pending = 0;
      done = 0;
    endfunction

    function void start(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
      pending = 1;
      done = 0;
      pwrite = write;
      paddr = addr;
      pwdata = data;
      pstrb = strb;
    endfunction

    function void drive();
      if (psel && !penable) penable = 1;
      else if (!psel && pending) begin
        psel = 1;
        penable = 0;
      end
    endfunction

    function void sample ();
      if (psel && penable && pready_in) begin
        rdata = prdata_in;
        slverr = pslverr_in;
        done = 1;
        pending = 0;
        psel = 0;
        penable = 0;
      end
    endfunction
  endclass

  // reference model of the memory model
  class rvm_tb_ref;
    rvm_tb_env env;
    int num_sms;
    int num_warps;
    int total;
    int host;

    int unsigned seq[];
    rvm_tb_vc vc_full[];
    rvm_tb_vc vc_dev[];
    rvm_tb_vc pub_dev;
    rvm_tb_vc pub_host;
    rvm_tb_vc pub_wg[];
    bit fence_open[];

    hist_entry_t hist[longint unsigned][$];
    logic [7:0] init_mem[longint unsigned];
    rvm_tb_op writes[$];

    // modes: applied value and the value being applied
    int carve[];
    int carve_new[];
    bit mode_window[];
    longint unsigned ap_base;
    longint unsigned ap_limit;
    longint unsigned ap_base_new;
    longint unsigned ap_limit_new;

    bit read_fault_sector[longint unsigned];
    int unsigned read_faults;
    int unsigned write_faults;
    int write_fault_line[longint unsigned];
    bit sticky_possible;
    bit strict_shared;

    // expected records per SM, in order
    rvm_err_rec_t records[][$];

    // private atomic words and their current value
    logic [63:0] amo_shadow[longint unsigned];
    bit amo_unknown[longint unsigned];

    function new(rvm_tb_env env, int num_sms, int num_warps);
      this.env = env;
      this.num_sms = num_sms;
      this.num_warps = num_warps;
      total = num_sms * TB_WARPS;
      host = total;
      carve = new[num_sms];
      carve_new = new[num_sms];
      mode_window = new[num_sms];
      records = new[num_sms];
      reset_all();
    endfunction

    function void reset_all();
      seq = new[total + 1];
      vc_full = new[total + 1];
      vc_dev = new[total + 1];
      fence_open = new[total + 1];
      for (int g = 0; g <= total; g++) begin
        seq[g] = 0;
        vc_full[g] = new(total + 1);
        vc_dev[g] = new(total + 1);
        fence_open[g] = 0;
      end
      pub_dev  = new(total + 1);
      pub_host = new(total + 1);
      pub_wg   = new[num_sms];
      foreach (pub_wg[i]) pub_wg[i] = new(total + 1);
      hist.delete();
      foreach (carve[i]) begin
        carve[i] = TB_L1_WAYS;
        carve_new[i] = TB_L1_WAYS;
        mode_window[i] = 0;
        records[i].delete();
      end
      ap_base = 0;
      ap_limit = 64'hFF_FFFF_FFFF;
      ap_base_new = ap_base;
      ap_limit_new = ap_limit;
      amo_shadow.delete();
      amo_unknown.delete();
    endfunction

    // reset in mid-traffic: memory is what the AXI slaves hold now
    function void reset_traffic(rvm_tb_mem mem);
      init_mem = mem.data;
      reset_all();
    endfunction

    function logic [7:0] init_value(longint unsigned key);
      if (init_mem.exists(key)) return init_mem[key];
      return initial_byte(key);
    endfunction

    static function longint unsigned shared_key(int sm, longint unsigned offset);
      return (longint'(1) << 62) | (longint'(sm) << 44) | offset;
    endfunction

    function longint unsigned key_of(rvm_tb_op op, int lane, int b);
      longint unsigned a = longint'(op.req.lane[lane].addr) + b;
      if (op.req.space == RVM_SPACE_SHARED) return shared_key(op.sm, a & 64'h1FFFF);
      return a;
    endfunction

    // lane checks
    function rvm_err_e lane_error(rvm_tb_op op, int lane, int carve_ways, longint unsigned base,
                                  longint unsigned limit);
      rvm_sm_req_t r = op.req;
      longint unsigned a = longint'(r.lane[lane].addr);
      int unsigned n = size_bytes(r.size);
      if (r.op == RVM_OP_ATOMIC &&
          (r.space == RVM_SPACE_SHARED || n < 4 || (r.amo == RVM_AMO_FADD && n == 8) ||
           r.amo > RVM_AMO_FADD))
        return RVM_ERR_ATOMIC;
      if (a % n != 0) return RVM_ERR_MISALIGN;
      if (r.space == RVM_SPACE_SHARED) begin
        longint unsigned window = longint'(TB_L1_WAYS - carve_ways) * 32768;
        if ((a >> 17) != 0 || (a & 64'h1FFFF) + n > window) return RVM_ERR_SHARED;
      end else begin
        if (a < base * 4096 || a + n - 1 > limit * 4096 + 4095) return RVM_ERR_APERTURE;
      end
      return RVM_ERR_NONE;
    endfunction

    function void predict(rvm_tb_op op);
      rvm_sm_req_t r = op.req;
      int g = op.gwarp;
      bit fence = (r.op == RVM_OP_FENCE);
      op.malformed = (r.op > RVM_OP_FENCE) || (r.scope == RVM_SCOPE_RESERVED) ||
          (!fence && r.policy == RVM_POL_RESERVED) || (fence && r.sem == RVM_SEM_RESERVED) ||
          (r.warp >= num_warps) || fence_open[g];
      op.mode_window = mode_window[op.sm];
      op.active = (fence || op.malformed && fence) ? '0 : r.lane_mask;
      if (fence) op.active = '0;
      op.expect_status = op.malformed ? RVM_ERR_MALFORMED : RVM_ERR_NONE;
      for (int i = 0; i < RVM_LANES; i++) begin
        if (!r.lane_mask[i] || fence) continue;
        if (op.malformed) begin
          op.expect_err[i] = RVM_ERR_MALFORMED;
          op.alt_err[i] = RVM_ERR_MALFORMED;
        end else begin
          op.expect_err[i] = lane_error(op, i, carve[op.sm], ap_base, ap_limit);
          op.alt_err[i] = lane_error(op, i, carve_new[op.sm], ap_base_new, ap_limit_new);
        end
      end
    endfunction

    function bit ordered_before(rvm_tb_op w, int g, int unsigned s, rvm_tb_vc vc);
      if (w.gwarp == g) return w.seq < s;
      return vc.v[w.gwarp] >= w.seq;
    endfunction

    function void accept(rvm_tb_op op, longint unsigned now);
      int g = op.gwarp;
      seq[g]++;
      op.seq = seq[g];
      op.vc  = vc_full[g];
      predict(op);
      if (op.malformed) begin
        note_record(op);
        return;
      end
      if (op.req.op == RVM_OP_FENCE) begin
        fence_open[g] = 1;
        if (op.req.sem != RVM_SEM_RELEASE) acquire(op);
        return;
      end
      if (op.req.op == RVM_OP_STORE) record_store(op, now);
      if (op.req.op == RVM_OP_ATOMIC) record_atomic(op, now);
      for (int i = 0; i < RVM_LANES; i++) begin
        if (op.req.lane_mask[i] && (op.expect_err[i] != RVM_ERR_NONE ||
                                    op.alt_err[i] != RVM_ERR_NONE)) begin
          note_record(op);
          break;
        end
      end
    endfunction

    function void note_record(rvm_tb_op op);
      rvm_err_rec_t rec = '0;
      rec.event_type = RVM_EV_MALFORMED;
      rec.unit = RVM_UNIT_L1;
      rec.index = 4'(op.sm);
      rec.warp_valid = 1;
      rec.warp = op.req.warp;
      if (op.req.op != RVM_OP_FENCE) begin
        for (int i = 0; i < RVM_LANES; i++) begin
          if (op.req.lane_mask[i] && op.expect_err[i] != RVM_ERR_NONE) begin
            rec.addr = op.req.lane[i].addr;
            rec.syndrome = 8'(op.expect_err[i]);
            break;
          end
        end
      end else begin
        rec.syndrome = 8'(RVM_ERR_MALFORMED);
      end
      if (op.malformed) rec.syndrome = 8'(RVM_ERR_MALFORMED);
      records[op.sm].push_back(rec);
    endfunction

    function void acquire(rvm_tb_op op);
      int g = op.gwarp;
      rvm_tb_vc full = vc_full[g].clone();
      full.merge(pub_wg[op.sm]);
      if (op.req.scope != RVM_SCOPE_WG) begin
        rvm_tb_vc dev = vc_dev[g].clone();
        full.merge(pub_dev);
        dev.merge(pub_dev);
        if (op.req.scope == RVM_SCOPE_SYS) begin
          full.merge(pub_host);
          dev.merge(pub_host);
        end
        vc_dev[g] = dev;
      end
      vc_full[g] = full;
    endfunction

    // fence response: the release part is published here
    function void fence_done(rvm_tb_op op);
      int g = op.gwarp;
      if (op.malformed) return;
      fence_open[g] = 0;
      if (op.req.sem == RVM_SEM_ACQUIRE) return;
      pub_wg[op.sm].merge(vc_full[g]);
      if (pub_wg[op.sm].v[g] < op.seq) pub_wg[op.sm].v[g] = op.seq;
      if (op.req.scope != RVM_SCOPE_WG) begin
        pub_dev.merge(vc_dev[g]);
        if (pub_dev.v[g] < op.seq) pub_dev.v[g] = op.seq;
      end
    endfunction

    function bit lane_performs(rvm_tb_op op, int i);
      return op.req.lane_mask[i] && op.expect_err[i] == RVM_ERR_NONE &&
          (!op.mode_window || op.alt_err[i] == RVM_ERR_NONE);
    endfunction

    // a lane whose outcome depends on the pending mode may or may not write
    function bit lane_uncertain(rvm_tb_op op, int i);
      return op.req.lane_mask[i] && op.mode_window && op.expect_err[i] != op.alt_err[i];
    endfunction

    function void push_hist(longint unsigned key, logic [7:0] value, bit wild, int id);
      hist_entry_t e;
      e.wild  = wild;
      e.value = value;
      e.op_id = 32'(id);
      hist[key].push_back(e);
      if (hist[key].size() >= 48 && hist[key].size() % 32 == 0) prune(key);
    endfunction

    function void record_store(rvm_tb_op op, longint unsigned now);
      logic [7:0] value[longint unsigned];
      bit uncertain[longint unsigned];
      int unsigned n = size_bytes(op.req.size);
      op.id = writes.size();
      writes.push_back(op);
      for (int i = 0; i < RVM_LANES; i++) begin
        bit maybe = lane_uncertain(op, i);
        if (!lane_performs(op, i) && !lane_uncertain(op, i)) continue;
        for (int b = 0; b < int'(n); b++) begin
          longint unsigned k = key_of(op, i, b);
          value[k] = op.req.lane[i].data[8*b+:8];
          uncertain[k] = maybe;
        end
      end
      foreach (value[k]) push_hist(k, value[k], uncertain[k], op.id);
      foreach (value[k]) if (amo_shadow.exists(k & ~longint'(7))) amo_unknown[k&~longint'(7)] = 1;
    endfunction

    function void record_atomic(rvm_tb_op op, longint unsigned now);
      int unsigned n = size_bytes(op.req.size);
      bit wide = (n == 8);
      op.id = writes.size();
      writes.push_back(op);
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned word;
        logic [63:0] old_value, new_value;
        bit known;
        if (!lane_performs(op, i) && !lane_uncertain(op, i)) continue;
        word  = longint'(op.req.lane[i].addr);
        known = !lane_uncertain(op, i) && (amo_shadow.exists(word) && !amo_unknown.exists(word));
        if (known) begin
          old_value = amo_shadow[word];
          if (!wide) old_value = {32'd0, old_value[31:0]};
          new_value = amo_result(rvm_amo_e'(op.req.amo), wide, old_value, op.req.lane[i].data,
                                 op.req.lane[i].compare);
          op.amo_exact[i] = env.amo_private(word);
          op.amo_expect[i] = old_value;
          amo_shadow[word] = wide ? new_value : {amo_shadow[word][63:32], new_value[31:0]};
        end
        for (int b = 0; b < int'(n); b++)
        push_hist(word + b, known ? new_value[8*b+:8] : 8'h00, !known || !env.amo_private(word),
                  op.id);
      end
    endfunction

    // start exact tracking of an atomic word
    function void track_word(longint unsigned word);
      logic [63:0] v;
      for (int b = 0; b < 8; b++) v[8*b+:8] = current_value(word + b);
      amo_shadow[word] = v;
    endfunction

    // value of a byte when every write is ordered, for directed set-up
    function logic [7:0] current_value(longint unsigned key);
      if (hist.exists(key) && hist[key].size() != 0) return hist[key][$].value;
      return init_value(key);
    endfunction

    function bit write_hidden(rvm_tb_op w, rvm_tb_op later);
      return ordered_before(w, later.gwarp, later.seq, later.vc);
    endfunction

    // per-byte window check of a load lane
    // a write is hidden when a write ordered before the load knew of it
    function bit byte_ok(longint unsigned key, rvm_tb_op load, longint unsigned now,
                         logic [7:0] seen);
      rvm_tb_op ordered[$];
      int unsigned known[int];
      if (!hist.exists(key) || hist[key].size() == 0) begin
        if (key[62]) return 1;
        return init_value(key) == seen;
      end
      foreach (hist[key][i]) begin
        rvm_tb_op w = writes[hist[key][i].op_id];
        if (ordered_before(w, load.gwarp, load.seq, load.vc)) ordered.push_back(w);
      end
      if (ordered.size() == 0) begin
        if (key[62]) return 1;
        if (init_value(key) == seen) return 1;
      end
      foreach (hist[key][i]) begin
        rvm_tb_op w = writes[hist[key][i].op_id];
        int x = w.gwarp;
        if (w.accept_cycle >= now) continue;
        if (w.gwarp == load.gwarp && w.seq > load.seq) continue;
        if (!hist[key][i].wild && hist[key][i].value != seen) continue;
        if (!known.exists(x)) begin
          int unsigned k = 0;
          foreach (ordered[j]) begin
            int unsigned v = (ordered[j].gwarp == x) ? ordered[j].seq - 1 : ordered[j].vc.v[x];
            if (v > k) k = v;
          end
          known[x] = k;
        end
        if (w.seq > known[x]) return 1;
      end
      return 0;
    endfunction

    // the value a synchronized load must return, for messages
    function string window_text(longint unsigned key, rvm_tb_op load, longint unsigned now);
      string s = $sformatf("init %02x", key[62] ? 8'h00 : init_value(key));
      if (!hist.exists(key)) return s;
      foreach (hist[key][i]) begin
        rvm_tb_op w = writes[hist[key][i].op_id];
        s = {
          s,
          $sformatf(
              " | %02x%s sm%0d w%0d seq%0d @%0d%s",
              hist[key][i].value,
              hist[key][i].wild ? "*" : "",
              w.sm,
              w.req.warp,
              w.seq,
              w.accept_cycle,
              ordered_before(
                  w, load.gwarp, load.seq, load.vc
              ) ? " ordered" : ""
          )
        };
      end
      return s;
    endfunction

    // drop writes that every observer has a newer ordered write for
    function void prune(longint unsigned key);
      int unsigned known[];
      hist_entry_t keep[$];
      rvm_tb_op everywhere[$];
      int unsigned covered[int];
      known = env.global_knowledge();
      foreach (hist[key][j]) begin
        rvm_tb_op later = writes[hist[key][j].op_id];
        if (known[later.gwarp] >= later.seq) everywhere.push_back(later);
      end
      foreach (hist[key][i]) begin
        rvm_tb_op w = writes[hist[key][i].op_id];
        int x = w.gwarp;
        if (!covered.exists(x)) begin
          int unsigned k = 0;
          foreach (everywhere[j]) begin
            int unsigned v = (everywhere[j].gwarp == x) ? everywhere[j].seq - 1 : everywhere[j].vc.v[x];
            if (v > k) k = v;
          end
          covered[x] = k;
        end
        if (w.seq > covered[x]) keep.push_back(hist[key][i]);
      end
      hist[key] = keep;
    endfunction

    function void note_read_fault(longint unsigned sector_addr, int kind, longint unsigned now);
      read_fault_sector[sector_addr] = 1;
      read_faults++;
    endfunction

    function void note_write_fault(longint unsigned addr, longint unsigned now);
      longint unsigned line_addr = addr & ~longint'(127);
      write_faults++;
      if (!write_fault_line.exists(line_addr)) write_fault_line[line_addr] = 0;
      write_fault_line[line_addr]++;
      if (write_fault_line[line_addr] >= 3) sticky_possible = 1;
    endfunction

    function void note_memory_write(axi_write_t wr);
      longint unsigned line_addr = longint'(wr.addr) & ~longint'(127);
      if (write_fault_line.exists(line_addr)) write_fault_line.delete(line_addr);
    endfunction

    // shared words not wholly written since reset or the last apply hold no valid parity
    function bit shared_word_unwritten(rvm_tb_op op, int lane);
      longint unsigned a = longint'(op.req.lane[lane].addr);
      longint unsigned first = a & 64'h1FFFC;
      longint unsigned last = (a + size_bytes(op.req.size) - 1) & 64'h1FFFF;
      for (longint unsigned b = first; b <= (last | 3); b++) begin
        longint unsigned k = shared_key(op.sm, b);
        bit written = 0;
        if (hist.exists(k)) foreach (hist[k][i]) if (!hist[k][i].wild) written = 1;
        if (!written) return 1;
      end
      return 0;
    endfunction

    function bit data_error_allowed(rvm_tb_op op, int lane);
      longint unsigned a = longint'(op.req.lane[lane].addr);
      if (op.req.space == RVM_SPACE_SHARED)
        return !strict_shared && shared_word_unwritten(op, lane);
      return read_fault_sector.exists(a & ~longint'(31));
    endfunction

    // host write to memory, ordered before later system acquires
    function void host_write(longint unsigned addr, logic [7:0] value, longint unsigned now);
      rvm_tb_op op = new();
      seq[host]++;
      op.gwarp = host;
      op.sm = -1;
      op.seq = seq[host];
      op.vc = vc_full[host];
      op.accept_cycle = now;
      op.id = writes.size();
      writes.push_back(op);
      push_hist(addr, value, 0, op.id);
      pub_host.v[host] = seq[host];
    endfunction

    // carve-out and aperture shadows
    function void carve_written(int sm, int ways);
      carve_new[sm]   = ways;
      mode_window[sm] = 1;
    endfunction

    function void aperture_written(longint unsigned base, longint unsigned limit);
      ap_base_new  = base;
      ap_limit_new = limit;
      foreach (mode_window[i]) mode_window[i] = 1;
    endfunction

    function void mode_applied(int sm);
      carve[sm] = carve_new[sm];
      ap_base = ap_base_new;
      ap_limit = ap_limit_new;
      mode_window[sm] = 0;
      forget_shared(sm);
    endfunction

    function void forget_shared(int sm);
      longint unsigned keys[$];
      foreach (hist[k]) if (k[62] && int'(k[47:44]) == sm) keys.push_back(k);
      foreach (keys[i]) hist.delete(keys[i]);
    endfunction
  endclass

  // response checks and watchdog
  class rvm_tb_scoreboard;
    rvm_tb_env env;
    rvm_tb_ref ref_model;
    rvm_tb_op inflight[][int];
    int unsigned checked_lanes;
    int unsigned checked_requests;
    int unsigned data_errors_seen;
    longint unsigned last_progress;

    function new(rvm_tb_env env, rvm_tb_ref ref_model, int num_sms);
      this.env = env;
      this.ref_model = ref_model;
      inflight = new[num_sms];
    endfunction

    function void reset();
      foreach (inflight[i]) inflight[i].delete();
    endfunction

    function int pending();
      int n = 0;
      foreach (inflight[i]) n += inflight[i].num();
      return n;
    endfunction

    function void add(rvm_tb_op op);
      int key = int'(op.req.warp) * 256 + int'(op.req.tag);
      if (inflight[op.sm].exists(key))
        env.fail($sformatf("sm%0d warp %0d tag %0d issued twice", op.sm, op.req.warp, op.req.tag));
      inflight[op.sm][key] = op;
    endfunction

    function void beat(int sm, rvm_sm_rsp_t rsp);
      int key = int'(rsp.warp) * 256 + int'(rsp.tag);
      rvm_tb_op op;
      longint unsigned now = env.cycle;
      last_progress = now;
      if (!inflight[sm].exists(key)) begin
        env.fail($sformatf(
                 "sm%0d response warp %0d tag %0d matches no request", sm, rsp.warp, rsp.tag));
        return;
      end
      op = inflight[sm][key];
      op.beats++;
      if (op.req.op == RVM_OP_LOAD && !op.malformed)
        env.beat_bytes += $countones(rsp.lane_mask) * size_bytes(op.req.size);
      if ((rsp.lane_mask & op.answered) != 0)
        env.fail($sformatf(
                 "%s: lanes %08x answered twice", op.describe(), rsp.lane_mask & op.answered));
      if ((rsp.lane_mask & ~op.active) != 0)
        env.fail($sformatf(
                 "%s: beat answers inactive lanes %08x", op.describe(), rsp.lane_mask & ~op.active
                 ));
      if (!rsp.last && rsp.lane_mask == 0)
        env.fail($sformatf("%s: empty beat without last", op.describe()));
      if (op.malformed && !rsp.last)
        env.fail($sformatf("%s: malformed request answered in more than one beat", op.describe()));
      check_status(op, rsp);
      for (int i = 0; i < RVM_LANES; i++) begin
        if (!rsp.lane_mask[i]) begin
          if (rsp.lane_err[i] != RVM_ERR_NONE || rsp.lane_data[i] != 0)
            env.fail($sformatf(
                     "%s: lane %0d outside the beat has err %0d data %h",
                     op.describe(),
                     i,
                     rsp.lane_err[i],
                     rsp.lane_data[i]
                     ));
          continue;
        end
        check_lane(op, i, rsp.lane_err[i], rsp.lane_data[i], now);
      end
      op.answered |= rsp.lane_mask;
      if (rsp.last) finish(op, now);
    endfunction

    function void check_status(rvm_tb_op op, rvm_sm_rsp_t rsp);
      rvm_err_e want = op.expect_status;
      op.status = rsp.status;
      if (rsp.status == want) return;
      if (op.req.op == RVM_OP_FENCE && !op.malformed && rsp.status == RVM_ERR_WRITE &&
          op.req.sem != RVM_SEM_ACQUIRE && op.req.scope != RVM_SCOPE_WG &&
          (op.status_write_ok || ref_model.sticky_possible))
        return;
      env.fail($sformatf("%s: status %0d, expected %0d", op.describe(), rsp.status, want));
    endfunction

    function void check_lane(rvm_tb_op op, int i, rvm_err_e err, logic [63:0] data,
                             longint unsigned now);
      rvm_err_e want = op.expect_err[i];
      int unsigned n = size_bytes(op.req.size);
      op.result[i] = data;
      op.result_err[i] = err;
      checked_lanes++;
      if (err != want && !(op.mode_window && err == op.alt_err[i])) begin
        // a shared store lane never answers DATA, whatever the parity of the word
        if (err == RVM_ERR_DATA && want == RVM_ERR_NONE && op.req.op != RVM_OP_STORE &&
            ref_model.data_error_allowed(
                op, i
            )) begin
          data_errors_seen++;
          return;
        end
        if (err == RVM_ERR_DATA && want == RVM_ERR_NONE && op.req.op != RVM_OP_STORE) begin
          if (op.req.space == RVM_SPACE_SHARED && env.shm_parity_ok) begin
            data_errors_seen++;
            env.shm_data_lanes++;
            return;
          end
          if (op.req.space == RVM_SPACE_GLOBAL && env.defer_data) begin
            data_errors_seen++;
            env.defer_data_lane(op, i);
            return;
          end
        end
        env.fail($sformatf(
                 "%s: lane %0d addr %h err %0d, expected %0d%s",
                 op.describe(),
                 i,
                 op.req.lane[i].addr,
                 err,
                 want,
                 op.mode_window ? $sformatf(
                     " or %0d", op.alt_err[i]
                 ) : ""
                 ));
        return;
      end
      if (err != RVM_ERR_NONE) return;
      if (op.req.op == RVM_OP_ATOMIC) begin
        if (n == 4 && data[63:32] != 0)
          env.fail($sformatf(
                   "%s: lane %0d atomic old value %h not zero-extended", op.describe(), i, data));
        if (op.amo_exact[i] && data != op.amo_expect[i])
          env.fail($sformatf(
                   "%s: lane %0d atomic old value %h, expected %h",
                   op.describe(),
                   i,
                   data,
                   op.amo_expect[i]
                   ));
        return;
      end
      if (op.req.op != RVM_OP_LOAD) return;
      if (n < 8 && (data >> (8 * n)) != 0)
        env.fail($sformatf("%s: lane %0d data %h not zero-extended", op.describe(), i, data));
      if (op.no_data_check || op.shared_unknown) return;
      for (int b = 0; b < int'(n); b++) begin
        longint unsigned key = ref_model.key_of(op, i, b);
        if (!ref_model.byte_ok(key, op, now, data[8*b+:8])) begin
          env.fail($sformatf(
                   "%s: lane %0d byte %h read %02x outside its window [%s]",
                   op.describe(),
                   i,
                   key,
                   data[8*b+:8],
                   ref_model.window_text(
                       key, op, now
                   )
                   ));
          return;
        end
      end
    endfunction

    function void finish(rvm_tb_op op, longint unsigned now);
      int key = int'(op.req.warp) * 256 + int'(op.req.tag);
      rvm_tb_warp warp = env.sms[op.sm].warps[op.issuer];
      if (op.answered != op.active)
        env.fail($sformatf(
                 "%s: last beat with lanes %08x answered, expected %08x",
                 op.describe(),
                 op.answered,
                 op.active
                 ));
      if (op.req.op == RVM_OP_FENCE && !op.malformed && op.req.sem != RVM_SEM_RELEASE &&
          op.req.scope != RVM_SCOPE_WG && warp.reads_outstanding != 0)
        env.fail($sformatf(
                 "%s: acquire answered with %0d loads of the warp outstanding",
                 op.describe(),
                 warp.reads_outstanding
                 ));
      if (!op.malformed && (op.req.op == RVM_OP_LOAD || op.req.op == RVM_OP_ATOMIC))
        warp.reads_outstanding--;
      env.note_read_done(op, now);
      if (env.shm_parity_ok && op.req.op == RVM_OP_LOAD && op.req.space == RVM_SPACE_SHARED)
        parity_lanes_agree(op);
      if (op.req.op == RVM_OP_FENCE) begin
        ref_model.fence_done(op);
        env.note_fence_done(op, now);
      end
      op.done = 1;
      op.done_cycle = now;
      inflight[op.sm].delete(key);
      checked_requests++;
      env.note_done(op);
      env.sms[op.sm].release_op(op);
    endfunction

    // lanes that read the same shared words see one parity outcome
    function void parity_lanes_agree(rvm_tb_op op);
      rvm_err_e seen[longint unsigned];
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned words;
        if (!op.req.lane_mask[i] || op.expect_err[i] != RVM_ERR_NONE) continue;
        if (op.result_err[i] != RVM_ERR_NONE && op.result_err[i] != RVM_ERR_DATA) continue;
        words = (longint'(op.req.lane[i].addr) & 64'h1FFFF) >> 2;
        if (op.req.size == RVM_SIZE_8) words = words | (longint'(1) << 40);
        if (!seen.exists(words)) seen[words] = op.result_err[i];
        else if (seen[words] != op.result_err[i])
          env.fail($sformatf(
                   "%s: lane %0d addr %h err %0d, another lane of the same word %0d",
                   op.describe(),
                   i,
                   op.req.lane[i].addr,
                   op.result_err[i],
                   seen[words]
                   ));
      end
    endfunction

    function void watchdog(longint unsigned now);
      foreach (inflight[s]) begin
        int expired[$];
        foreach (inflight[s][k]) begin
          if (now - inflight[s][k].accept_cycle > WATCHDOG_CYCLES) expired.push_back(k);
        end
        foreach (expired[i]) begin
          rvm_tb_op op = inflight[s][expired[i]];
          env.hang($sformatf("watchdog: %s waiting since cycle %0d", op.describe(), op.accept_cycle
                   ));
        end
      end
    endfunction
  endclass

  // random traffic of one warp
  class rvm_tb_prog_random extends rvm_tb_prog;
    rvm_tb_rng rng;
    int remaining;
    int unsigned load_pct = 45;
    int unsigned store_pct = 35;
    int unsigned atomic_pct = 0;
    int unsigned fence_pct = 8;
    int unsigned shared_pct = 10;
    int unsigned bad_per_10k = 0;
    int unsigned empty_mask_pct = 1;
    longint unsigned hot_base = 40'h00_0010_0000;
    longint unsigned hot_size = 8192;
    longint unsigned wide_base = 40'h00_0400_0000;
    longint unsigned wide_size = 2 * 1024 * 1024;
    longint unsigned sys_base = 40'h00_0080_0000;
    longint unsigned sys_size = 4096;
    longint unsigned amo_base;
    longint unsigned counter_base = 40'h00_0020_8000;
    int unsigned counters = 16;
    longint unsigned shared_window;
    longint unsigned lines[$];
    int gwarp;

    function new(longint unsigned seed, int ops, int gwarp);
      rng = new(seed);
      remaining = ops;
      this.gwarp = gwarp;
      amo_base = 40'h00_0020_0000 + 64 * gwarp;
    endfunction

    function void lane_addresses(rvm_tb_op o, longint unsigned base, longint unsigned size,
                                 int unsigned n);
      int pattern = rng.below(5);
      longint unsigned start = base + (rng.below(int'(size / n)) * n);
      int unsigned stride = n * (1 + rng.below(40));
      for (int i = 0; i < RVM_LANES; i++) begin
        longint unsigned a;
        case (pattern)
          0: a = start + i * n;
          1: a = start + i * stride;
          2: a = base + rng.below(int'(size / n)) * n;
          3: a = start;
          default: a = (i % 2 == 0) ? start + (i / 2) * n : base + rng.below(int'(size / n)) * n;
        endcase
        a = base + ((a - base) % size);
        o.req.lane[i].addr = rvm_addr_t'(a);
        o.req.lane[i].data = rng.next();
        o.req.lane[i].compare = rng.next();
      end
      if (lines.size() != 0) begin
        longint unsigned one = lines[rng.below(lines.size())];
        for (int i = 0; i < RVM_LANES; i++) begin
          longint unsigned line = (pattern == 2) ? lines[rng.below(lines.size())] : one;
          o.req.lane[i].addr =
              rvm_addr_t'(line + ((pattern == 0) ? (i * n) % 128 : rng.below(128 / n) * n));
        end
      end
      if (rng.percent(empty_mask_pct)) o.req.lane_mask = '0;
      else if (rng.percent(60)) o.req.lane_mask = '1;
      else o.req.lane_mask = rvm_lane_mask_t'(rng.next());
    endfunction

    function void corrupt(rvm_tb_op o);
      case (rng.below(
          8
      ))
        0: o.req.op = rvm_op_e'(3'(4 + rng.below(4)));
        1: o.req.scope = RVM_SCOPE_RESERVED;
        2:
        if (o.req.op == RVM_OP_FENCE) o.req.sem = RVM_SEM_RESERVED;
        else o.req.policy = RVM_POL_RESERVED;
        3: o.warp_override = 48 + rng.below(16);
        4: begin
          if (o.req.size == RVM_SIZE_1) o.req.size = RVM_SIZE_4;
          o.req.lane[rng.below(32)].addr += 1;
        end
        5: begin
          o.req.op   = RVM_OP_ATOMIC;
          o.req.size = RVM_SIZE_2;
        end
        6: begin
          o.req.space = RVM_SPACE_SHARED;
          o.req.lane[rng.below(32)].addr = 40'h1_0000_0000;
        end
        default: o.req.lane[rng.below(32)].addr[16:0] = 17'h1FFF8;
      endcase
    endfunction

    virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                    longint unsigned now);
      rvm_tb_op o;
      int unsigned pick;
      int unsigned n;
      if (remaining <= 0) return null;
      remaining--;
      pick = rng.below(100);
      if (pick < fence_pct) begin
        o = make_fence(rvm_sem_e'(2'(rng.below(3))), rvm_scope_e'(2'(rng.below(3))));
      end else if (pick < fence_pct + atomic_pct) begin
        bit counter = rng.percent(30);
        o = make_req(
            RVM_OP_ATOMIC,
            RVM_SPACE_GLOBAL,
            counter ? 2'd3 : 2'd2,
            rvm_scope_e'(2'(rng.below(
                2
            ))),
            rvm_policy_e'(2'(rng.below(
                3)))
        );
        o.req.amo = counter ? RVM_AMO_ADD : rvm_amo_e'(4'(rng.below(11)));
        if (!counter && o.req.amo != RVM_AMO_FADD && rng.percent(50)) o.req.size = RVM_SIZE_8;
        for (int i = 0; i < RVM_LANES; i++) begin
          int word = rng.below(4);
          longint unsigned a;
          if (counter) a = counter_base + 8 * rng.below(counters);
          else a = amo_base + 16 * word + ((o.req.size == RVM_SIZE_8) ? 0 : 8);
          o.req.lane[i].addr = rvm_addr_t'(a);
          o.req.lane[i].data = counter ? 64'd1 : rng.next();
          o.req.lane[i].compare = rng.percent(50) ? 64'd0 : rng.next();
          if (o.req.amo == RVM_AMO_FADD) o.req.lane[i].data = {32'd0, 2'b00, rng.next() >> 34};
        end
        o.req.lane_mask = rvm_lane_mask_t'(rng.next()) & rvm_lane_mask_t'(32'h0000_000F << (4 * rng.below(
            8)));
      end else begin
        bit store = rng.below(load_pct + store_pct) >= load_pct;
        bit shared = shared_window != 0 && rng.percent(shared_pct);
        int region = rng.below(100);
        n = 1 << rng.below(4);
        o = make_req(
            store ? RVM_OP_STORE : RVM_OP_LOAD,
            shared ? RVM_SPACE_SHARED : RVM_SPACE_GLOBAL,
            2'($clog2(
                n
            )),
            rvm_scope_e'(2'(rng.below(
                3
            ))),
            rvm_policy_e'(2'(rng.below(
                3)))
        );
        if (shared) lane_addresses(o, 0, shared_window, n);
        else if (region < 60) lane_addresses(o, hot_base, hot_size, n);
        else if (region < 85) lane_addresses(o, wide_base, wide_size, n);
        else if (sys_size != 0) begin
          lane_addresses(o, sys_base, sys_size, n);
          o.req.sys_shared = 1;
        end else lane_addresses(o, hot_base, hot_size, n);
      end
      if (bad_per_10k != 0 && rng.below(10000) < bad_per_10k) corrupt(o);
      return o;
    endfunction

    virtual function bit finished();
      return remaining <= 0;
    endfunction
  endclass

  class rvm_tb_env;
    int num_sms;
    int num_slices;
    int num_ports;
    int num_warps;
    int slice_bits;
    int set_bits;
    int unsigned rd_ids;
    int unsigned rd_sectors;
    int unsigned wr_ids;
    longint unsigned seed;
    string test_name;

    rvm_tb_rng rng;
    rvm_tb_sm sms[];
    rvm_tb_axi axis[];
    rvm_tb_mem mem;
    rvm_tb_apb apb;
    rvm_tb_ref ref_model;
    rvm_tb_scoreboard sb;

    longint unsigned cycle;
    int unsigned errors;
    bit flags[int];
    bit private_words[longint unsigned];
    int write_open[longint unsigned];
    event tick;

    // reset control
    int reset_request;
    bit in_reset = 1;
    bit rst_n;
    longint unsigned since_reset;

    // release latency probe
    bit probe_valid[];
    rvm_rsp_flit_t probe_flit[];
    longint unsigned last_ack[][TB_WARPS];
    longint unsigned last_read[][TB_WARPS];
    int release_latency_max = -1;
    int release_latency_count;
    int unsigned acks_seen;
    int release_late_count;
    int unsigned release_after_read;
    string release_worst;

    // error records drained during traffic
    rvm_err_rec_t seen_records[$];
    bit collecting;
    bit collector_running;
    longint unsigned queue_empty_cycle;
    int unsigned overflow_count;

    // fault injection: plusargs of the RAM hook and lanes answered with DATA
    int unsigned flip_width;
    int unsigned flip_single_ppm;
    int unsigned flip_double_ppm;
    bit defer_data;
    bit shm_parity_ok;
    int unsigned shm_data_lanes;
    longint unsigned data_sectors[$];
    string data_lane_text[$];

    // AXI write beats per sector with WUSER and full strobes, in arrival order
    bit log_writes;
    longint unsigned written_sector[$];
    bit written_user[$];
    bit written_full[$];
    longint unsigned written_cycle[$];

    // throughput counters
    longint unsigned load_bytes;
    longint unsigned beat_bytes;
    longint unsigned read_beats_total;
    longint unsigned requests_accepted;

    int unsigned knowledge[];
    longint unsigned knowledge_cycle;
    bit knowledge_valid;

    function new(int num_sms, int num_slices, int num_ports, int num_warps, int l2_sets,
                 int unsigned rd_ids, int unsigned rd_sectors, int unsigned wr_ids,
                 longint unsigned seed);
      this.num_sms = num_sms;
      this.num_slices = num_slices;
      this.num_ports = num_ports;
      this.num_warps = num_warps;
      this.slice_bits = $clog2(num_slices);
      this.set_bits = $clog2(l2_sets);
      this.rd_ids = rd_ids;
      this.rd_sectors = rd_sectors;
      this.wr_ids = wr_ids;
      this.seed = seed;
      rng = new(seed);
      mem = new();
      ref_model = new(this, num_sms, num_warps);
      sb = new(this, ref_model, num_sms);
      apb = new(this);
      sms = new[num_sms];
      foreach (sms[i]) sms[i] = new(this, i, seed * 1000 + 17 * i + 1);
      axis = new[num_ports];
      foreach (axis[i]) axis[i] = new(this, i, mem, seed * 1000 + 31 * i + 500);
      probe_valid = new[2 * num_sms];
      probe_flit = new[2 * num_sms];
      last_ack = new[num_sms];
      foreach (last_ack[s, w]) last_ack[s][w] = 0;
      last_read = new[num_sms];
      foreach (last_read[s, w]) last_read[s][w] = 0;
      void'($value$plusargs("rvm_flip_width=%d", flip_width));
      void'($value$plusargs("rvm_flip_single_ppm=%d", flip_single_ppm));
      void'($value$plusargs("rvm_flip_double_ppm=%d", flip_double_ppm));
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
      $fflush();
      if (errors >= MAX_ERRORS) begin
        $display("test-top: %s FAIL after %0d errors", test_name, errors);
        $fflush();
        $fatal(1, "too many errors");
      end
    endfunction

    // a watchdog expiry ends the test at once
    function void hang(string msg);
      int shown = 0;
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
      foreach (sb.inflight[s]) begin
        foreach (sb.inflight[s][k]) begin
          if (shown < 12)
            $display(
                "  waiting: %s since cycle %0d",
                sb.inflight[s][k].describe(),
                sb.inflight[s][k].accept_cycle
            );
          shown++;
        end
      end
      $display("  %0d requests waiting", shown);
      $display("test-top: %s FAIL, watchdog", test_name);
      $fflush();
      $fatal(1, "watchdog");
    endfunction

    function void note(string msg);
      $display("cycle %0d: %s", cycle, msg);
      $fflush();
    endfunction

    function bit flag_set(int f);
      return flags.exists(f) && flags[f];
    endfunction

    function void set_flag(int f);
      flags[f] = 1;
    endfunction

    function bit amo_private(longint unsigned word);
      return private_words.exists(word);
    endfunction

    function void open_write(longint unsigned line, int port);
      if (write_open.exists(line))
        fail($sformatf("axi%0d second write to line %h while one is outstanding", port, line << 7));
      write_open[line] = port;
    endfunction

    function void close_write(longint unsigned line);
      if (write_open.exists(line)) write_open.delete(line);
    endfunction

    function void note_read_beat(int port);
      read_beats_total++;
    endfunction

    // smallest knowledge of each warp over every observer that can still load
    function uint_list_t global_knowledge();
      if (knowledge_valid && cycle - knowledge_cycle < 64) return knowledge;
      knowledge = new[ref_model.total + 1];
      foreach (knowledge[x]) knowledge[x] = 32'hFFFF_FFFF;
      foreach (sms[s]) begin
        foreach (sms[s].warps[w]) begin
          int g = s * TB_WARPS + w;
          if (sms[s].warps[w].prog == null) continue;
          foreach (knowledge[x]) begin
            int unsigned k = (x == g) ? ref_model.seq[g] : ref_model.vc_full[g].v[x];
            if (k < knowledge[x]) knowledge[x] = k;
          end
        end
      end
      foreach (sb.inflight[s]) begin
        foreach (sb.inflight[s][key]) begin
          rvm_tb_op op = sb.inflight[s][key];
          foreach (knowledge[x]) begin
            int unsigned k = (x == op.gwarp) ? op.seq - 1 : op.vc.v[x];
            if (k < knowledge[x]) knowledge[x] = k;
          end
        end
      end
      knowledge_cycle = cycle;
      knowledge_valid = 1;
      return knowledge;
    endfunction

    function void accept(int sm, rvm_tb_op op);
      rvm_tb_warp warp = sms[sm].warps[op.issuer];
      op.gwarp = sm * TB_WARPS + int'(op.req.warp);
      op.accept_cycle = cycle;
      op.accepted = 1;
      ref_model.accept(op, cycle);
      if (op.req.op == RVM_OP_FENCE) warp.fence_open = 1;
      if (!op.malformed && (op.req.op == RVM_OP_LOAD || op.req.op == RVM_OP_ATOMIC))
        warp.reads_outstanding++;
      if (op.req.space == RVM_SPACE_SHARED && op.mode_window) op.shared_unknown = 1;
      sb.add(op);
      sb.last_progress = cycle;
      requests_accepted++;
    endfunction

    function void note_done(rvm_tb_op op);
      if (op.req.op == RVM_OP_LOAD && !op.malformed)
        load_bytes += $countones(op.active) * size_bytes(op.req.size);
    endfunction

    function void note_fence_done(rvm_tb_op op, longint unsigned now);
      rvm_tb_warp warp = sms[op.sm].warps[op.issuer];
      warp.fence_open = 0;
      // an acq_rel response also waits for its acquire, so only plain releases are timed
      if (op.malformed || op.req.sem != RVM_SEM_RELEASE || op.req.scope == RVM_SCOPE_WG) return;
      begin
        longint unsigned ack = last_ack[op.sm][op.req.warp];
        longint unsigned read = last_read[op.sm][op.req.warp];
        longint unsigned from = (read > ack) ? read : ack;
        int latency;
        if (from <= op.accept_cycle) return;
        latency = int'(now - from);
        if (read > ack) release_after_read++;
        if (latency > release_latency_max) begin
          release_latency_max = latency;
          release_worst = $sformatf(
              "%s accepted %0d, last ack %0d, last load or atomic %0d, answered %0d",
              op.describe(),
              op.accept_cycle,
              ack,
              read,
              now
          );
        end
        if (latency > 12) release_late_count++;
        release_latency_count++;
      end
    endfunction

    // final beat of a load or atomic at the SM port
    function void note_read_done(rvm_tb_op op, longint unsigned now);
      if (op.malformed || !(op.req.op == RVM_OP_LOAD || op.req.op == RVM_OP_ATOMIC)) return;
      last_read[op.sm][op.req.warp] = now;
    endfunction

    // a lane answered with DATA where only a record can justify it
    function void defer_data_lane(rvm_tb_op op, int lane);
      longint unsigned sector = longint'(op.req.lane[lane].addr) & ~longint'(31);
      data_sectors.push_back(sector);
      data_lane_text.push_back(
          $sformatf(
          "%s lane %0d addr %h at cycle %0d", op.describe(), lane, op.req.lane[lane].addr, cycle));
    endfunction

    function void log_write_beat(longint unsigned sector, bit user, bit full);
      if (!log_writes) return;
      written_sector.push_back(sector);
      written_user.push_back(user);
      written_full.push_back(full);
      written_cycle.push_back(cycle);
    endfunction

    // record queue drained in the background while traffic runs
    task collect_records();
      rvm_err_rec_t rec;
      bit valid;
      collector_running = 1;
      while (collecting) begin
        read_record(rec, valid);
        if (valid) seen_records.push_back(rec);
        else begin
          queue_empty_cycle = cycle;
          wait_cycles(4);
        end
      end
      collector_running = 0;
    endtask

    task start_collector();
      collecting = 1;
      fork
        collect_records();
      join_none
      while (!collector_running) @(tick);
    endtask

    // stop the collector, empty the queue and add up the dropped records
    task stop_collector();
      rvm_err_rec_t recs[$];
      logic [31:0] dropped;
      collecting = 0;
      while (collector_running) @(tick);
      wait_cycles(200);
      drain_records(recs);
      foreach (recs[i]) seen_records.push_back(recs[i]);
      csr_read(CSR_ERR_OVERFLOW, dropped);
      overflow_count += dropped[15:0];
      if (dropped != 0) csr_write(CSR_ERR_OVERFLOW, 0);
    endtask

    // wait until every record made so far has been read
    task settle_records();
      longint unsigned start;
      wait_cycles(100);
      start = cycle;
      while (queue_empty_cycle <= start) begin
        @(tick);
        if (cycle - start > 20000) begin
          fail("error queue not drained after 20000 cycles");
          return;
        end
      end
    endtask

    function int count_records(rvm_event_e ev, longint unsigned addr = 0, bit any_addr = 1);
      int n = 0;
      foreach (seen_records[i])
      if (seen_records[i].event_type == ev && (any_addr || longint'(seen_records[i].addr) == addr))
        n++;
      return n;
    endfunction

    // every DATA lane needs a record of its sector that allows it
    function void check_data_lanes();
      int unmatched = 0;
      foreach (data_sectors[i]) begin
        longint unsigned a = data_sectors[i];
        if (count_records(
                RVM_EV_ECC_DOUBLE, a, 0
            ) + count_records(
                RVM_EV_POISON_READ, a, 0
            ) + count_records(
                RVM_EV_AXI_READ, a, 0
            ) != 0)
          continue;
        unmatched++;
        if (unmatched <= 5)
          fail($sformatf(
               "DATA without an ECC_DOUBLE, POISON_READ or AXI_READ record of sector %h: %s%s",
               a,
               data_lane_text[i],
               overflow_count != 0 ? $sformatf(
                   " (%0d records dropped at a full queue)", overflow_count
               ) : ""
               ));
      end
      if (unmatched > 5) fail($sformatf("%0d DATA lanes without a record in all", unmatched));
    endfunction

    // ECC records come from the sector's slice with a nonzero syndrome and no warp
    function void check_slice_records();
      foreach (seen_records[i]) begin
        rvm_err_rec_t r = seen_records[i];
        if (r.event_type != RVM_EV_ECC_SINGLE && r.event_type != RVM_EV_ECC_DOUBLE) continue;
        if (r.unit != RVM_UNIT_SLICE || r.warp_valid || r.addr[4:0] != 0 || r.syndrome == 0 ||
            int'(r.index) >= num_slices)
          fail($sformatf(
               "ECC record event %0d unit %0d index %0d warp valid %0d addr %h syndrome %0d",
               r.event_type,
               r.unit,
               r.index,
               r.warp_valid,
               r.addr,
               r.syndrome
               ));
        else if (int'(rvm_slice_of(
                rvm_line_t'(r.addr >> 7), 1'b0, slice_bits, set_bits
            )) != int'(r.index))
          fail($sformatf("ECC record of sector %h from slice %0d", r.addr, r.index));
      end
    endfunction

    function void show_records();
      int n[16];
      string s = "";
      foreach (n[i]) n[i] = 0;
      foreach (seen_records[i]) n[seen_records[i].event_type]++;
      foreach (n[i]) if (n[i] != 0) s = {s, $sformatf(" event %0d: %0d", i, n[i])};
      note($sformatf("records read%s, %0d dropped at a full queue", s, overflow_count));
    endfunction

    function void on_reset();
      foreach (sms[i]) sms[i].reset();
      foreach (axis[i]) axis[i].reset();
      apb.reset();
      sb.reset();
      ref_model.reset_traffic(mem);
      write_open.delete();
      knowledge_valid = 0;
    endfunction

    // one cycle: drive before the edge, sample after inputs settle
    function void drive();
      if (reset_request > 0) begin
        if (!in_reset) on_reset();
        in_reset = 1;
        reset_request--;
      end else if (in_reset) begin
        in_reset = 0;
        since_reset = 0;
      end
      rst_n = !in_reset;
      if (in_reset) begin
        foreach (sms[i]) begin
          sms[i].req_valid = 0;
          sms[i].rsp_ready = 0;
        end
        foreach (axis[i]) begin
          axis[i].ar_ready = 0;
          axis[i].aw_ready = 0;
          axis[i].w_ready  = 0;
          axis[i].r_valid  = 0;
          axis[i].b_valid  = 0;
        end
        apb.psel = 0;
        apb.penable = 0;
        return;
      end
      foreach (sms[i]) sms[i].drive(cycle);
      foreach (axis[i]) axis[i].drive(cycle);
      apb.drive();
    endfunction

    function void check_reset_outputs();
      foreach (sms[i]) begin
        if (sms[i].req_ready_in) fail($sformatf("sm%0d sm_req_ready high in reset", i));
        if (sms[i].rsp_valid_in) fail($sformatf("sm%0d sm_rsp_valid high in reset", i));
      end
      foreach (axis[i]) begin
        if (axis[i].aw_valid_in || axis[i].w_valid_in || axis[i].ar_valid_in)
          fail($sformatf("axi%0d valid high in reset", i));
        if (axis[i].r_ready_in || axis[i].b_ready_in)
          fail($sformatf("axi%0d RREADY or BREADY high in reset", i));
      end
      if (apb.pready_in || apb.pslverr_in) fail("apb_pready or apb_pslverr high in reset");
    endfunction

    function void sample (bit irq);
      if (in_reset) begin
        check_reset_outputs();
        if (irq) fail("irq high in reset");
        cycle++;
        return;
      end
      since_reset++;
      foreach (probe_valid[i]) begin
        if (probe_valid[i] && probe_flit[i].kind == RVM_RSP_ACK) begin
          last_ack[i/2][probe_flit[i].warp] = cycle;
          acks_seen++;
        end
      end
      foreach (sms[i]) sms[i].sample_request(cycle);
      foreach (sms[i]) sms[i].sample_response(cycle);
      if (since_reset >= 4 && !apb.pready_in) fail("apb_pready low outside reset");
      if (since_reset >= 3) begin
        foreach (axis[i]) axis[i].sample(cycle);
      end else begin
        foreach (axis[i]) begin
          if (axis[i].aw_valid_in || axis[i].w_valid_in || axis[i].ar_valid_in)
            fail($sformatf("axi%0d valid while leaving reset", i));
        end
      end
      apb.sample();
      if (cycle % 64 == 0) sb.watchdog(cycle);
      if (busy() && cycle - sb.last_progress > STALL_CYCLES)
        hang($sformatf("no request accepted or answered for %0d cycles", STALL_CYCLES));
      if (!busy()) sb.last_progress = cycle;
      cycle++;
    endfunction

    function bit busy();
      foreach (sms[i]) if (sms[i].busy()) return 1;
      return sb.pending() != 0;
    endfunction

    // test helpers
    task wait_cycles(int n);
      repeat (n) @(tick);
    endtask

    task wait_idle(int limit = 200000);
      longint unsigned start = cycle;
      while (busy()) begin
        @(tick);
        if (cycle - start > limit) begin
          fail(
              $sformatf(
              "traffic not finished after %0d cycles, %0d requests outstanding", limit, sb.pending()
              ));
          return;
        end
      end
    endtask

    task do_reset(int cycles);
      reset_request = cycles;
      while (reset_request > 0 || in_reset) @(tick);
    endtask

    task apb_access(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                    output logic [31:0] rdata, output bit slverr);
      apb.start(write, addr, data, strb);
      do @(tick); while (!apb.done);
      rdata  = apb.rdata;
      slverr = apb.slverr;
    endtask

    task csr_write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit err;
      apb_access(1, addr, data, 4'hF, unused, err);
      if (err) fail($sformatf("apb write %h = %h answered with pslverr", addr, data));
    endtask

    task csr_read(logic [11:0] addr, output logic [31:0] data);
      bit err;
      apb_access(0, addr, 0, 4'h0, data, err);
      if (err) fail($sformatf("apb read %h answered with pslverr", addr));
    endtask

    task set_carve(int sm, int ways);
      logic [31:0] pending;
      longint unsigned start = cycle;
      csr_write(CSR_CARVE + 12'(4 * sm), 32'(ways));
      ref_model.carve_written(sm, ways);
      wait_applied(sm);
    endtask

    task wait_applied(int sm);
      logic [31:0] pending;
      longint unsigned start = cycle;
      do begin
        csr_read(CSR_MODE_PENDING, pending);
        if (cycle - start > 20000) begin
          fail($sformatf("carve-out of sm%0d not applied after 20000 cycles", sm));
          break;
        end
      end while (pending[sm]);
      ref_model.mode_applied(sm);
    endtask

    task set_aperture(longint unsigned base_page, longint unsigned limit_page);
      logic [31:0] pending;
      longint unsigned start = cycle;
      csr_write(CSR_APERTURE_BASE, 32'(base_page));
      csr_write(CSR_APERTURE_LIMIT, 32'(limit_page));
      ref_model.aperture_written(base_page, limit_page);
      do begin
        csr_read(CSR_MODE_PENDING, pending);
        if (cycle - start > 20000) begin
          fail("aperture not applied after 20000 cycles");
          break;
        end
      end while (pending != 0);
      foreach (sms[i]) ref_model.mode_applied(i);
    endtask

    // read one record from the queue
    task read_record(output rvm_err_rec_t rec, output bit valid);
      logic [31:0] info, lo, hi;
      csr_read(CSR_ERR_INFO, info);
      rec   = '0;
      valid = info[31];

      // a record arriving after an empty ERR_INFO read would be removed unseen by ERR_ADDR_HI
      if (!valid) return;
      csr_read(CSR_ERR_ADDR_LO, lo);
      csr_read(CSR_ERR_ADDR_HI, hi);
      rec.event_type = rvm_event_e'(info[3:0]);
      rec.unit = rvm_unit_e'(info[5:4]);
      rec.index = info[11:8];
      rec.warp = info[21:16];
      rec.warp_valid = info[22];
      rec.uncontained = info[23];
      rec.addr = {hi[7:0], lo};
      rec.syndrome = hi[15:8];
    endtask

    task drain_records(output rvm_err_rec_t recs[$]);
      rvm_err_rec_t rec;
      bit valid;
      recs.delete();
      for (int i = 0; i < 64; i++) begin
        read_record(rec, valid);
        if (!valid) break;
        recs.push_back(rec);
      end
    endtask

    function void start_prog(int sm, int warp, rvm_tb_prog prog);
      sms[sm].warps[warp].prog = prog;
    endfunction

    function void end_progs();
      foreach (sms[s]) foreach (sms[s].warps[w]) sms[s].warps[w].prog = null;
    endfunction

    function void set_backpressure(int unsigned gap_pct, int unsigned rsp_ready_pct,
                                   int unsigned axi_ready_pct);
      foreach (sms[i]) begin
        sms[i].gap_pct = gap_pct;
        sms[i].rsp_ready_pct = rsp_ready_pct;
      end
      foreach (axis[i]) begin
        axis[i].ar_ready_pct = axi_ready_pct;
        axis[i].aw_ready_pct = axi_ready_pct;
        axis[i].w_ready_pct  = axi_ready_pct;
      end
    endfunction

    // run a single request on one warp and wait for its response
    task run_op(int sm, int warp, rvm_tb_op op, int limit = 30000);
      rvm_tb_prog p = new();
      longint unsigned start = cycle;
      p.add(op);
      start_prog(sm, warp, p);
      while (!op.done) begin
        @(tick);
        if (cycle - start > limit) begin
          fail($sformatf("request of sm%0d warp %0d not answered", sm, warp));
          return;
        end
      end
    endtask

    function void expect_lane(rvm_tb_op op, int lane, rvm_err_e err, logic [63:0] data,
                              bit check_data, string what);
      if (!op.done) begin
        fail($sformatf("%s: request not answered", what));
        return;
      end
      if (op.result_err[lane] != err)
        fail($sformatf("%s: lane %0d err %0d, expected %0d", what, lane, op.result_err[lane], err));
      else if (check_data && op.result[lane] != data)
        fail($sformatf("%s: lane %0d data %h, expected %h", what, lane, op.result[lane], data));
    endfunction

    function void trigger();
      ->tick;
    endfunction

    function int checked();
      return sb.checked_requests;
    endfunction

    task finish_test(int min_checked = 1);
      wait_idle();
      if (sb.pending() != 0) fail($sformatf("%0d requests never answered", sb.pending()));
      if (sb.checked_requests < min_checked)
        fail($sformatf(
             "only %0d responses checked, at least %0d needed", sb.checked_requests, min_checked));
      $display("checked %0d responses, %0d lanes, %0d DATA lanes on faulted sectors, %0d cycles",
               sb.checked_requests, sb.checked_lanes, sb.data_errors_seen, cycle);
      if (errors == 0) begin
        $display("test-top: %s PASS", test_name);
        $fflush();
        $finish;
      end else begin
        $display("test-top: %s FAIL with %0d errors", test_name, errors);
        $fflush();
        $fatal(1, "test failed");
      end
    endtask
  endclass


  // message-passing consumer: spin on the flag, acquire, read the data
  class rvm_tb_prog_mp_consumer extends rvm_tb_prog;
    longint unsigned flag_addr;
    longint unsigned data_addr;
    rvm_scope_e scope;
    rvm_scope_e flag_scope;
    bit flag_in_flight;
    int rounds;
    int round = 1;
    int state;
    rvm_tb_op flag_op;
    rvm_tb_op fence_op;
    logic [RVM_LANES-1:0][63:0] expect_rounds[$];
    int done_flag_base;
    int unsigned spins;
    int unsigned early_acquires;

    virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                    longint unsigned now);
      rvm_tb_op o;
      if (round > rounds) return null;
      case (state)
        0: begin
          o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, flag_scope, RVM_POL_NORMAL);
          set_lane(o, 0, flag_addr);
          flag_op = o;
          fence_op = null;
          state   = flag_in_flight ? 1 : 2;
          spins++;
          return o;
        end
        1: begin
          fence_op = make_fence(RVM_SEM_ACQUIRE, scope);
          state = 3;
          return fence_op;
        end
        4: begin
          o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
          for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, data_addr + 8 * i);
          state = 5;
          return o;
        end
        6: begin
          fence_op = make_fence(RVM_SEM_ACQUIRE, scope);
          state = 7;
          return fence_op;
        end
        default: return null;
      endcase
    endfunction

    virtual function void complete(rvm_tb_env env, rvm_tb_op op);
      bit flag_ok;
      if (op == flag_op) begin
        flag_ok = op.result_err[0] == RVM_ERR_NONE && op.result[0] == 64'(round);
        if (flag_in_flight) begin
          if (fence_op != null && fence_op.done) state = flag_ok ? 4 : 0;
          else if (flag_ok) early_acquires++;
        end else begin
          state = flag_ok ? 6 : 0;
        end
        return;
      end
      if (op == fence_op) begin
        if (flag_in_flight) begin
          if (flag_op.done)
            state = (flag_op.result_err[0] == RVM_ERR_NONE && flag_op.result[0] == 64'(round)) ?
                4 : 0;
        end else begin
          state = 4;
        end
        return;
      end
      if (op.req.op == RVM_OP_LOAD && state == 5) begin
        for (int i = 0; i < RVM_LANES; i++)
        if (op.result_err[i] != RVM_ERR_NONE || op.result[i] != expect_rounds[round-1][i])
          env.fail($sformatf(
                   "message passing sm%0d warp %0d round %0d: lane %0d read %h err %0d, published %h",
                   op.sm,
                   op.req.warp,
                   round,
                   i,
                   op.result[i],
                   op.result_err[i],
                   expect_rounds[round-1][i]
                   ));
        env.set_flag(done_flag_base + round);
        round++;
        state = 0;
      end
    endfunction

    virtual function bit finished();
      return round > rounds;
    endfunction
  endclass

  // shared state of the spin-lock test
  class rvm_tb_lock_state;
    int holder = -1;
    int unsigned completed;
    int unsigned failed_cas;
  endclass

  // spin lock: CAS to take it, counters read and written under it, plain store to free it
  class rvm_tb_prog_lock extends rvm_tb_prog;
    rvm_tb_lock_state shared;
    rvm_tb_rng rng;
    longint unsigned lock_addr;
    longint unsigned counter_addr[2];
    int owner;
    int rounds;
    int state;
    longint unsigned resume_cycle;
    rvm_tb_op waiting;
    logic [63:0] counter_value[2];

    function new(rvm_tb_lock_state shared, longint unsigned seed, longint unsigned lock_addr,
                 longint unsigned far_counter, int owner, int rounds);
      this.shared = shared;
      rng = new(seed);
      this.lock_addr = lock_addr;
      counter_addr[0] = lock_addr + 8;
      counter_addr[1] = far_counter;
      this.owner = owner;
      this.rounds = rounds;
    endfunction

    virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                    longint unsigned now);
      rvm_tb_op o;
      if (rounds == 0 || waiting != null || now < resume_cycle) return null;
      case (state)
        0: begin
          o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
          o.req.amo = RVM_AMO_CAS;
          set_lane(o, 0, lock_addr, 64'(owner), 64'd0);
        end
        1: o = make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV);
        2: begin
          o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
          set_lane(o, 0, counter_addr[0]);
          set_lane(o, 1, counter_addr[1]);
        end
        3: begin
          o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
          set_lane(o, 0, counter_addr[0], counter_value[0] + 1);
          set_lane(o, 1, counter_addr[1], counter_value[1] + 1);
        end
        4: o = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV);
        default: begin
          o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
          set_lane(o, 0, lock_addr, 64'd0);
          shared.holder = -1;
        end
      endcase
      waiting = o;
      return o;
    endfunction

    virtual function void complete(rvm_tb_env env, rvm_tb_op op);
      string who = $sformatf("lock sm%0d warp %0d", op.sm, op.req.warp);
      if (op != waiting) return;
      waiting = null;
      if (op.req.op != RVM_OP_FENCE && op.result_err[0] != RVM_ERR_NONE) begin
        env.fail($sformatf("%s: state %0d answered with error %0d", who, state, op.result_err[0]));
        rounds = 0;
        return;
      end
      if (op.req.op == RVM_OP_FENCE && op.status != RVM_ERR_NONE)
        env.fail($sformatf("%s: fence status %0d", who, op.status));
      case (state)
        0: begin
          if (op.result[0] == 0) begin
            if (shared.holder >= 0)
              env.fail($sformatf("%s: took the lock held by owner %0d", who, shared.holder));
            shared.holder = owner;
            state = 1;
          end else begin
            shared.failed_cas++;
            resume_cycle = env.cycle + rng.below(24);
          end
        end
        2: begin
          counter_value[0] = op.result[0];
          counter_value[1] = op.result[1];
          for (int k = 0; k < 2; k++)
          if (op.result[k] != 64'(shared.completed) || op.result_err[k] != RVM_ERR_NONE)
            env.fail($sformatf(
                     "%s: counter %0d read %h under the lock, %0d sections completed",
                     who,
                     k,
                     op.result[k],
                     shared.completed
                     ));
          shared.completed++;
          state = 3;
        end
        5: begin
          rounds--;
          state = 0;
          resume_cycle = env.cycle + rng.below(16);
        end
        default: state++;
      endcase
    endfunction

    virtual function bit finished();
      return rounds == 0 && waiting == null;
    endfunction
  endclass

  class rvm_tb_tests;
    rvm_tb_env env;
    rvm_tb_rng rng;

    function new(rvm_tb_env env);
      this.env = env;
      rng = new(env.seed * 7 + 3);
    endfunction

    task run(string name);
      while (env.in_reset || env.since_reset < 2) env.wait_cycles(1);
      case (name)
        "first_access": first_access();
        "csr_regs": csr_regs();
        "single_access": single_access();
        "coalescing": coalescing();
        "checker_errors": checker_errors();
        "fence_open": fence_open();
        "shared_banks": shared_banks();
        "carve_traffic": carve_traffic();
        "byte_mask": byte_mask();
        "mp_wg": message_passing(RVM_SCOPE_WG, 0);
        "mp_dev": message_passing(RVM_SCOPE_DEV, 0);
        "mp_dev_flag_in_flight": message_passing(RVM_SCOPE_DEV, 1);
        "mp_wg_flag_in_flight": message_passing(RVM_SCOPE_WG, 1);
        "sb_wg": store_buffering(RVM_SCOPE_WG);
        "sb_dev": store_buffering(RVM_SCOPE_DEV);
        "fill_race": fill_race();
        "write_order": write_order();
        "partial_uncached": partial_uncached();
        "fill_error": fill_error();
        "write_error": write_error();
        "sys_acquire_fill": sys_acquire_fill();
        "atomics": atomics();
        "reset_mid": reset_mid();
        "release_latency": release_latency();
        "random", "random_seed2", "random_seed3": random_traffic(0, 60, 0);
        "random_long": random_traffic(0, 150, 0);
        "random_atomics": random_traffic(0, 60, 10);
        "random_faults": random_faults();
        "random_faults_full", "random_faults_mixed": random_faults_full();
        "ecc_single": ecc_single();
        "ecc_double": ecc_double();
        "l1_parity": l1_parity();
        "atomic_lock": atomic_lock();
        "atomic_victim": atomic_victim();
        "fill_race_atomic": fill_race_atomic();
        "perf_l2_hit": perf_l2_hit();
        "perf_stream": perf_stream();
        default: env.fail({"unknown test ", name});
      endcase
      env.finish_test();
    endtask

    function rvm_tb_op one_lane(rvm_op_e op, longint unsigned addr, int size_code,
                                rvm_scope_e scope = RVM_SCOPE_WG,
                                rvm_policy_e policy = RVM_POL_NORMAL, logic [63:0] data = '0);
      rvm_tb_op o = make_req(op, RVM_SPACE_GLOBAL, 2'(size_code), scope, policy);
      set_lane(o, 0, addr, data);
      return o;
    endfunction

    function logic [63:0] memory_word(longint unsigned addr, int n);
      logic [63:0] v = '0;
      for (int b = 0; b < n; b++) v[8*b+:8] = env.mem.read(addr + b);
      return v;
    endfunction

    // address of a line in a chosen slice, for the small and full hashes alike
    function longint unsigned line_in_slice(longint unsigned base, int slice, int index);
      longint unsigned a = base + 128 * index;
      for (int k = 0; k < 64; k++) begin
        longint unsigned c = a + 128 * k * 1024;
        if (int'(rvm_slice_of(rvm_line_t'(c >> 7), 1'b0, env.slice_bits, env.set_bits)) == slice)
          return c;
        c = a + 128 * k;
        if (int'(rvm_slice_of(rvm_line_t'(c >> 7), 1'b0, env.slice_bits, env.set_bits)) == slice)
          return c;
      end
      return a;
    endfunction

    // background traffic of some warps, optionally aimed at one slice
    function void background(int first_warp, int warps, int ops, int slice = -1);
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = first_warp; w < first_warp + warps; w++) begin
          rvm_tb_prog_random p = new(env.seed * 7777 + s * 100 + w, ops, s * TB_WARPS + w);
          p.fence_pct  = 4;
          p.shared_pct = 0;
          if (slice >= 0) begin
            for (longint unsigned a = 40'h00_0030_0000; p.lines.size() < 16; a += 128)
            if (int'(rvm_slice_of(
                    rvm_line_t'(a >> 7), 1'b0, env.slice_bits, env.set_bits
                )) == slice)
              p.lines.push_back(a);
            p.sys_size = 0;
          end
          env.start_prog(s, w, p);
        end
      end
    endfunction

    task first_access();
      rvm_tb_op ops[$];
      logic [31:0] id;
      bit err;
      longint unsigned first;
      env.set_backpressure(0, 100, 100);
      env.reset_request = 6;
      while (!env.in_reset) env.wait_cycles(1);
      for (int s = 0; s < env.num_sms; s++) begin
        rvm_tb_op st = one_lane(
            RVM_OP_STORE,
            40'h00_0004_0000 + 128 * s,
            3,
            RVM_SCOPE_WG,
            RVM_POL_NORMAL,
            64'hA5A5_0000_0000_0000 | s
        );
        rvm_tb_prog p = new();
        p.add(st);
        ops.push_back(st);
        env.start_prog(s, 0, p);
      end
      while (env.in_reset || env.since_reset < 2) env.wait_cycles(1);
      first = env.cycle;
      env.apb_access(0, CSR_ID, 0, 4'h0, id, err);
      if (env.since_reset != 4)
        env.fail(
            $sformatf(
            "APB read in the first cycle after reset completed %0d cycles late", env.since_reset - 4
            ));
      if (err || id != 32'h52564D53) env.fail($sformatf("ID read %h, pslverr %0d", id, err));
      env.wait_idle();
      foreach (ops[i]) begin
        if (!ops[i].done) env.fail("request from the first cycle after reset not answered");
        else if (ops[i].accept_cycle > first + RESET_SWEEP_LIMIT)
          env.fail($sformatf(
                   "sm%0d request accepted %0d cycles after reset, limit %0d",
                   i,
                   ops[i].accept_cycle - first,
                   RESET_SWEEP_LIMIT
                   ));
        else
          env.note($sformatf(
                   "sm%0d request accepted %0d cycles after reset", i, ops[i].accept_cycle - first
                   ));
      end
      single_access();
    endtask

    task csr_regs();
      logic [31:0] v;
      bit err;
      env.apb_access(0, CSR_ID, 0, 0, v, err);
      if (err || v != 32'h52564D53) env.fail($sformatf("ID %h", v));
      env.apb_access(0, CSR_VERSION, 0, 0, v, err);
      if (err || v != 32'h0000_0100) env.fail($sformatf("VERSION %h", v));
      env.apb_access(0, CSR_CONFIG, 0, 0, v, err);
      if (err || v != {8'd16, 8'(env.num_ports), 8'(env.num_slices), 8'(env.num_sms)})
        env.fail($sformatf("CONFIG %h", v));
      env.apb_access(0, CSR_APERTURE_LIMIT, 0, 0, v, err);
      if (err || v != 32'h0FFF_FFFF) env.fail($sformatf("APERTURE_LIMIT reset %h", v));
      env.apb_access(0, CSR_APERTURE_BASE, 0, 0, v, err);
      if (err || v != 0) env.fail($sformatf("APERTURE_BASE reset %h", v));
      for (int s = 0; s < env.num_sms; s++) begin
        env.apb_access(0, CSR_CARVE + 12'(4 * s), 0, 0, v, err);
        if (err || v != 4) env.fail($sformatf("CARVE_%0d reset %h", s, v));
      end
      env.apb_access(0, CSR_ERR_STATUS, 0, 0, v, err);
      if (err || v != 0) env.fail($sformatf("ERR_STATUS reset %h", v));
      env.apb_access(0, CSR_ERR_INFO, 0, 0, v, err);
      if (err || v != 0) env.fail($sformatf("ERR_INFO of an empty queue %h", v));

      // rejected writes
      env.apb_access(1, CSR_ID, 32'h1234, 4'hF, v, err);
      if (!err || v != 0) env.fail("write to ID not answered with pslverr");
      env.apb_access(1, CSR_CARVE, 32'd5, 4'hF, v, err);
      if (!err) env.fail("CARVE value 5 not answered with pslverr");
      env.apb_access(1, CSR_CARVE, 32'd1, 4'h3, v, err);
      if (!err) env.fail("write with pstrb 3 not answered with pslverr");
      env.apb_access(0, CSR_CARVE, 0, 0, v, err);
      if (err || v != 4) env.fail($sformatf("CARVE_0 changed by rejected writes to %h", v));
      env.apb_access(0, CSR_MAINT_CMD, 0, 0, v, err);
      if (!err || v != 0) env.fail("read of absent MAINT_CMD not answered with pslverr");
      env.apb_access(0, CSR_COUNTER, 0, 0, v, err);
      if (!err) env.fail("read of absent COUNTER_0 not answered with pslverr");
      env.apb_access(0, 12'h3F0, 0, 0, v, err);
      if (!err) env.fail("read of unmapped 0x3F0 not answered with pslverr");
      env.apb_access(0, CSR_CARVE + 12'(4 * env.num_sms), 0, 0, v, err);
      if (!err && env.num_sms < 16)
        env.fail("read of CARVE past num_sms not answered with pslverr");

      // read and write registers
      env.apb_access(1, CSR_IRQ_ENABLE, 32'h7, 4'hF, v, err);
      if (err || v != 0) env.fail("IRQ_ENABLE write");
      env.apb_access(0, CSR_IRQ_ENABLE, 0, 0, v, err);
      if (err || v != 7) env.fail($sformatf("IRQ_ENABLE read %h", v));
      env.apb_access(1, CSR_HASH, 32'h1, 4'hF, v, err);
      env.apb_access(0, CSR_HASH, 0, 0, v, err);
      if (err || v != 32'h1) env.fail($sformatf("HASH read %h, SELECT 1 and ACTIVE 0 expected", v));
      env.apb_access(1, CSR_HASH, 32'h0, 4'hF, v, err);
      for (int ways = 0; ways <= 4; ways++) begin
        env.set_carve(0, ways);
        env.apb_access(0, CSR_CARVE, 0, 0, v, err);
        if (err || v != 32'(ways))
          env.fail($sformatf("CARVE_0 read %h after writing %0d", v, ways));
      end
      env.set_aperture(28'h10, 28'hFFFF);
      env.apb_access(0, CSR_APERTURE_BASE, 0, 0, v, err);
      if (v != 32'h10) env.fail($sformatf("APERTURE_BASE read %h", v));
      env.apb_access(0, CSR_APERTURE_LIMIT, 0, 0, v, err);
      if (v != 32'hFFFF) env.fail($sformatf("APERTURE_LIMIT read %h", v));
      env.set_aperture(0, 28'hFFF_FFFF);

      // one access to count the test as checked
      single_access();
    endtask

    // one store and the loads of it from every SM
    task single_access();
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned a = 40'h00_0001_0000 + 64 * s + 8;
        logic [63:0] d = {32'hC0DE_0000 + 32'(s), 32'h1234_5678};
        rvm_tb_op st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, d);
        rvm_tb_op ld_wg = one_lane(RVM_OP_LOAD, a, 3);
        rvm_tb_op ld_dev = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
        rvm_tb_op ld_half = one_lane(RVM_OP_LOAD, a + 4, 2, RVM_SCOPE_WG, RVM_POL_UNCACHED);
        env.run_op(s, 0, st);
        env.run_op(s, 0, ld_wg);
        env.run_op(s, 0, ld_dev);
        env.run_op(s, 0, ld_half);
        env.expect_lane(ld_wg, 0, RVM_ERR_NONE, d, 1, "WG load after store");
        env.expect_lane(ld_dev, 0, RVM_ERR_NONE, d, 1, "DEV load after store");
        env.expect_lane(ld_half, 0, RVM_ERR_NONE, {32'd0, d[63:32]}, 1, "upper word load");
      end
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned a = 40'h00_0002_0000 + 128 * s;
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3);
        env.run_op(s, 1, ld);
        env.expect_lane(ld, 0, RVM_ERR_NONE, memory_word(a, 8), 1, "cold load");
      end
    endtask

    // lane patterns stored and read back by the same warp
    task coalescing();
      env.set_backpressure(10, 70, 70);
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 5; w++) begin
          rvm_tb_prog p = new();
          longint unsigned base = 40'h00_0100_0000 + 40'h10_0000 * w + 40'h1_0000 * s;
          for (int size = 0; size < 4; size++) begin
            int unsigned n = 1 << size;
            rvm_tb_op st = make_req(
                RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            for (int i = 0; i < RVM_LANES; i++) begin
              longint unsigned a;
              case (w)
                0: a = base + i * n;
                1: a = base + i * 128 + 32 * (i % 4);
                2: a = base + rng.below(64 * 1024 / n) * n;
                3: a = base + (i / 2) * n;
                default: a = base + ((i * 7) % 32) * n + ((i % 3) * 4096);
              endcase
              set_lane(st, i, a, rng.next());
            end
            p.add(st);
            for (int k = 0; k < 3; k++) begin
              rvm_tb_op ld = make_req(
                  RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'(size), rvm_scope_e'(2'(k)), rvm_policy_e'(2'(k))
              );
              ld.req.lane_mask = st.req.lane_mask;
              ld.req.lane = st.req.lane;
              p.add(ld);
            end
            // mixed sizes over the same bytes
            if (size == 3) begin
              rvm_tb_op ld = make_req(
                  RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd0, RVM_SCOPE_WG, RVM_POL_NORMAL
              );
              for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, st.req.lane[i/8].addr + i % 8);
              p.add(ld);
            end
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
    endtask

    task checker_errors();
      rvm_tb_prog p = new();
      rvm_tb_op ops[$];
      rvm_tb_op o;
      rvm_err_rec_t recs[$];
      logic [31:0] v;
      env.set_backpressure(0, 100, 100);
      env.set_carve(0, 2);
      env.set_aperture(28'h100, 28'h1FFFF);

      // global lanes: good, misaligned, below and above the aperture
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0000);
      set_lane(o, 1, 40'h00_0010_0102);
      set_lane(o, 2, 40'h00_000F_FFFC);
      set_lane(o, 3, 40'h00_2000_0000);
      set_lane(o, 4, 40'h00_1FFF_FFFC);
      set_lane(o, 7, 40'h00_000F_FFFE);
      ops.push_back(o);

      // shared lanes: good, past the window, high bits, misaligned past the window
      o = make_req(RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h0_0000, 64'h1111);
      set_lane(o, 1, 40'h0_FFF8, 64'h2222);
      set_lane(o, 2, 40'h1_0000, 64'h3333);
      set_lane(o, 3, 40'h2_0000, 64'h4444);
      set_lane(o, 4, 40'h1_0004, 64'h5555);
      ops.push_back(o);

      // atomic checks
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd1, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0200, 64'd1);
      set_lane(o, 5, 40'h00_0010_0203, 64'd1);
      ops.push_back(o);
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_SHARED, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h0_0100, 64'd1);
      ops.push_back(o);
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      o.req.amo = RVM_AMO_FADD;
      set_lane(o, 0, 40'h00_0010_0300, 64'd1);
      ops.push_back(o);
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      o.req.amo = rvm_amo_e'(4'd12);
      set_lane(o, 3, 40'h00_0010_0300, 64'd1);
      ops.push_back(o);
      o = make_req(RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      set_lane(o, 1, 40'h00_0010_0302, 64'd1);
      set_lane(o, 2, 40'h00_0000_0300, 64'd1);
      ops.push_back(o);

      // malformed requests
      o = make_req(rvm_op_e'(3'd5), RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0000);
      set_lane(o, 9, 40'h00_0010_0040);
      ops.push_back(o);
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_RESERVED, RVM_POL_NORMAL);
      set_lane(o, 2, 40'h00_0010_0000);
      ops.push_back(o);
      o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_RESERVED);
      set_lane(o, 2, 40'h00_0010_0000, 64'hBAD);
      ops.push_back(o);
      ops.push_back(make_fence(RVM_SEM_RESERVED, RVM_SCOPE_DEV));
      ops.push_back(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_RESERVED));
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0000);
      o.warp_override = 50;
      ops.push_back(o);

      // empty lane mask and a store whose failed lanes must not write
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      ops.push_back(o);
      foreach (ops[i]) p.add(ops[i]);
      o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0400, 64'h0123_4567_89AB_CDEF);
      set_lane(o, 1, 40'h00_0010_0444, 64'hFFFF_FFFF_FFFF_FFFF);
      p.add(o);
      o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      set_lane(o, 0, 40'h00_0010_0400);
      set_lane(o, 1, 40'h00_0010_0440);
      set_lane(o, 2, 40'h00_0010_0448);
      p.add(o);
      env.start_prog(0, 5, p);
      env.wait_idle();

      // one record per failing request, in order
      env.drain_records(recs);
      if (recs.size() != env.ref_model.records[0].size())
        env.fail($sformatf(
                 "%0d error records, expected %0d", recs.size(), env.ref_model.records[0].size()));
      foreach (recs[i]) begin
        rvm_err_rec_t want;
        if (i >= env.ref_model.records[0].size()) break;
        want = env.ref_model.records[0][i];
        if (recs[i].event_type != want.event_type || recs[i].unit != want.unit ||
            recs[i].index != want.index || recs[i].warp_valid != want.warp_valid ||
            recs[i].warp != want.warp || recs[i].addr != want.addr ||
            recs[i].syndrome != want.syndrome)
          env.fail($sformatf(
                   "record %0d: event %0d unit %0d index %0d warp %0d/%0d addr %h syndrome %0d, expected event %0d unit %0d index %0d warp %0d/%0d addr %h syndrome %0d",
                   i,
                   recs[i].event_type,
                   recs[i].unit,
                   recs[i].index,
                   recs[i].warp_valid,
                   recs[i].warp,
                   recs[i].addr,
                   recs[i].syndrome,
                   want.event_type,
                   want.unit,
                   want.index,
                   want.warp_valid,
                   want.warp,
                   want.addr,
                   want.syndrome
                   ));
      end
      env.csr_read(CSR_ERR_OVERFLOW, v);
      if (v != 0) env.fail($sformatf("ERR_OVERFLOW %0d", v));
      env.set_aperture(0, 28'hFFF_FFFF);
    endtask

    task fence_open();
      rvm_tb_prog p = new();
      rvm_tb_op fence = make_fence(RVM_SEM_ACQ_REL, RVM_SCOPE_DEV);
      rvm_tb_op early = one_lane(RVM_OP_LOAD, 40'h00_0005_0000, 3);
      rvm_tb_op st = one_lane(
          RVM_OP_STORE, 40'h00_0005_0080, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'h55
      );
      rvm_err_rec_t recs[$];
      env.set_backpressure(0, 100, 100);
      early.ignore_fence = 1;
      p.add(st);
      p.add(fence);
      p.add(early);
      env.sms[0].rsp_ready_pct = 0;
      env.start_prog(0, 7, p);
      env.wait_cycles(400);
      env.sms[0].rsp_ready_pct = 100;
      env.wait_idle();
      env.expect_lane(early, 0, RVM_ERR_MALFORMED, 0, 0, "request behind an open fence");
      if (early.status != RVM_ERR_MALFORMED)
        env.fail($sformatf("request behind an open fence has status %0d", early.status));
      env.drain_records(recs);
      if (recs.size() != 1 || recs[0].event_type != RVM_EV_MALFORMED || recs[0].warp != 7)
        env.fail($sformatf(
                 "%0d records after the open-fence request, one MALFORMED expected", recs.size()));
      single_access();
    endtask

    task shared_banks();
      env.ref_model.strict_shared = 1;
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 6; w++) begin
          rvm_tb_prog p = new();
          for (int size = 0; size < 4; size++) begin
            int unsigned n = 1 << size;
            rvm_tb_op st = make_req(
                RVM_OP_STORE, RVM_SPACE_SHARED, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_SHARED, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            longint unsigned base = 40'h0_2000 * w;
            for (int i = 0; i < RVM_LANES; i++) begin
              longint unsigned a;
              case (w)
                0: a = base + i * n;
                1: a = base + i * 8 + (i % 2) * 4 * (n < 4);
                2: a = base + i * 128;
                3: a = base;
                4: a = base + (i % 4) * 128 + (i / 4) * n;
                default: a = base + rng.below(8192 / n) * n;
              endcase
              set_lane(st, i, a, rng.next());
            end
            ld.req.lane_mask = st.req.lane_mask;
            ld.req.lane = st.req.lane;
            p.add(st);
            p.add(ld);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();

      // publish across warps of one SM with WG fences
      for (int s = 0; s < env.num_sms; s++) begin
        rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
        for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, 40'h0_F000 + 8 * i, rng.next());
        ld.req.lane_mask = st.req.lane_mask;
        ld.req.lane = st.req.lane;
        env.run_op(s, 10, st);
        env.run_op(s, 10, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG));
        env.run_op(s, 11, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG));
        env.run_op(s, 11, ld);
        for (int i = 0; i < RVM_LANES; i++)
        env.expect_lane(ld, i, RVM_ERR_NONE, st.req.lane[i].data, 1,
                        "shared data after WG acquire");
      end
    endtask

    // every carve-out value, changed while traffic runs
    task carve_traffic();
      env.set_backpressure(10, 80, 80);
      for (int round = 0; round < 5; round++) begin
        int ways = (round + 2) % 5;
        for (int s = 0; s < env.num_sms; s++) begin
          for (int w = 0; w < 8; w++) begin
            rvm_tb_prog_random p = new(
                env.seed * 5000 + round * 100 + s * 10 + w, 30, s * TB_WARPS + w
            );
            p.shared_window = 128 * 1024;
            p.shared_pct = 30;
            env.start_prog(s, w, p);
          end
        end
        env.wait_cycles(100);
        for (int s = 0; s < env.num_sms; s++) begin
          env.csr_write(CSR_CARVE + 12'(4 * s), 32'(ways));
          env.ref_model.carve_written(s, ways);
        end
        for (int s = 0; s < env.num_sms; s++) env.wait_applied(s);
        env.wait_idle();

        // window edges at this value
        for (int s = 0; s < env.num_sms; s++) begin
          longint unsigned window = longint'(TB_L1_WAYS - ways) * 32768;
          rvm_tb_op o = make_req(
              RVM_OP_STORE, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_SHARED, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          set_lane(o, 0, 0, 64'h0F0F);
          set_lane(o, 1, (window >= 8) ? window - 8 : 0, 64'h7777);
          set_lane(o, 2, window, 64'h8888);
          set_lane(o, 3, 40'h1_FFF8, 64'h9999);
          ld.req.lane_mask = o.req.lane_mask;
          ld.req.lane = o.req.lane;
          env.run_op(s, 20, o);
          env.run_op(s, 20, ld);
          env.expect_lane(ld, 2, RVM_ERR_SHARED, 0, 0, "shared lane at the window end");
          // at zero ways the last word is also lane 3's address, and the higher lane wins
          if (ways == 0) env.expect_lane(ld, 1, RVM_ERR_NONE, 64'h9999, 1, "last shared word");
          else if (ways < 4) env.expect_lane(ld, 1, RVM_ERR_NONE, 64'h7777, 1, "last shared word");
          else env.expect_lane(ld, 1, RVM_ERR_SHARED, 0, 0, "no shared window");
        end
      end
      begin
        rvm_err_rec_t recs[$];
        env.drain_records(recs);
      end
    endtask

    // byte-masked stores to sectors resident in the L1
    task byte_mask();
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned line = 40'h00_0006_0000 + 40'h1000 * s;
        rvm_tb_prog p = new();
        rvm_tb_op warm = make_req(
            RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
        );
        for (int i = 0; i < RVM_LANES; i++) set_lane(warm, i, line + 4 * i);
        p.add(warm);
        for (int k = 0; k < 12; k++) begin
          int size = k % 3;
          rvm_tb_op st = make_req(
              RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'(size), RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          set_lane(st, 0, line + rng.below(128 >> size) * (1 << size), rng.next());
          set_lane(st, 1, line + rng.below(128 >> size) * (1 << size), rng.next());
          for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, line + 4 * i);
          p.add(st);
          p.add(ld);
        end
        p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        env.start_prog(s, 2, p);
      end
      env.wait_idle();

      // the merged lines seen from other warps and the other SM
      for (int s = 0; s < env.num_sms; s++) begin
        for (int t = 0; t < env.num_sms; t++) begin
          longint unsigned line = 40'h00_0006_0000 + 40'h1000 * s;
          rvm_tb_op ld = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          for (int i = 0; i < 16; i++) set_lane(ld, i, line + 8 * i);
          env.run_op(t, 3, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
          env.run_op(t, 3, ld);
        end
      end
    endtask

    task message_passing(rvm_scope_e scope, bit flag_in_flight);
      int rounds = 12;
      int producer_sm = 0;
      int consumer_sm = (scope == RVM_SCOPE_WG) ? 0 : env.num_sms - 1;
      longint unsigned data_addr = line_in_slice(40'h00_0008_0000, 0, 0);
      longint unsigned flag_addr = line_in_slice(40'h00_0008_8000, 0, 1);
      rvm_tb_prog producer = new();
      rvm_tb_prog_mp_consumer consumer = new();
      logic [RVM_LANES-1:0][63:0] round_data;
      env.set_backpressure(5, 90, 60);
      consumer.flag_addr = flag_addr;
      consumer.data_addr = data_addr;
      consumer.scope = scope;
      consumer.flag_scope = (scope == RVM_SCOPE_WG) ? RVM_SCOPE_WG : RVM_SCOPE_DEV;
      consumer.flag_in_flight = flag_in_flight;
      consumer.rounds = rounds;
      consumer.done_flag_base = 1000;

      // flag starts at zero, published to everyone
      env.run_op(producer_sm, 1, one_lane(
                 RVM_OP_STORE, flag_addr, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'd0));
      env.run_op(producer_sm, 1, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      background(20, 12, 150, 0);
      for (int r = 1; r <= rounds; r++) begin
        rvm_tb_op st = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
        for (int i = 0; i < RVM_LANES; i++) begin
          logic [63:0] d = {32'(r), 32'(rng.next())};
          set_lane(st, i, data_addr + 8 * i, d);
          round_data[i] = d;
        end
        consumer.expect_rounds.push_back(round_data);
        if (r > 1) producer.add(make_item(ITEM_WAIT_FLAG, 1000 + r - 1));
        producer.add(st);
        producer.add(make_fence(RVM_SEM_RELEASE, scope));
        producer.add(one_lane(RVM_OP_STORE, flag_addr, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'(r)));
      end
      env.start_prog(producer_sm, 1, producer);
      env.start_prog(consumer_sm, 2, consumer);
      env.wait_idle(400000);
      if (consumer.round <= rounds)
        env.fail($sformatf("consumer stopped in round %0d", consumer.round));
      env.note($sformatf(
               "message passing: %0d flag loads, %0d flag loads returned before the acquire",
               consumer.spins,
               consumer.early_acquires
               ));
    endtask

    task store_buffering(rvm_scope_e scope);
      int rounds = 16;
      int both_old = 0;
      int sm_b = (scope == RVM_SCOPE_WG) ? 0 : env.num_sms - 1;
      longint unsigned x = line_in_slice(40'h00_0009_0000, 0, 0);
      longint unsigned y = line_in_slice(40'h00_0009_8000, 1 % env.num_slices, 0);
      env.set_backpressure(5, 90, 60);
      env.run_op(0, 1, one_lane(RVM_OP_STORE, x, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 0));
      env.run_op(0, 1, one_lane(RVM_OP_STORE, y, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 0));
      env.run_op(0, 1, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      background(20, 12, 200, 0);
      for (int r = 1; r <= rounds; r++) begin
        rvm_tb_prog pa = new();
        rvm_tb_prog pb = new();
        rvm_tb_op   la = one_lane(RVM_OP_LOAD, y, 3, scope);
        rvm_tb_op   lb = one_lane(RVM_OP_LOAD, x, 3, scope);
        pa.add(one_lane(RVM_OP_STORE, x, 3, scope, RVM_POL_NORMAL, 64'(r)));
        pa.add(make_fence(RVM_SEM_ACQ_REL, scope));
        pa.add(la);
        pb.add(make_item(ITEM_DELAY, rng.below(6)));
        pb.add(one_lane(RVM_OP_STORE, y, 3, scope, RVM_POL_NORMAL, 64'(r)));
        pb.add(make_fence(RVM_SEM_ACQ_REL, scope));
        pb.add(lb);
        env.start_prog(0, 3, pa);
        env.start_prog(sm_b, 4, pb);
        while (!la.done || !lb.done) env.wait_cycles(1);
        if (la.result[0] < 64'(r) && lb.result[0] < 64'(r)) begin
          both_old++;
          env.fail($sformatf("store buffering round %0d: both loads returned the old value", r));
        end
      end
      env.wait_idle();
      env.note($sformatf("store buffering: %0d of %0d rounds saw both old values", both_old, rounds
               ));
    endtask

    // a store, an acquire and an atomic racing an L1 fill
    task fill_race();
      longint unsigned l1 = 40'h00_000A_0000;
      longint unsigned l2 = 40'h00_000A_1000;
      rvm_tb_op a_ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_op b_st = one_lane(
          RVM_OP_STORE, l1 + 8, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'hFEED_0001
      );
      rvm_tb_op c_ld = one_lane(RVM_OP_LOAD, l1 + 8, 3);
      rvm_tb_op c_ld2 = one_lane(RVM_OP_LOAD, l1 + 8, 3);
      rvm_tb_prog pa = new();
      rvm_tb_prog pb = new();
      rvm_tb_prog pc = new();
      env.set_backpressure(0, 100, 100);
      for (int i = 0; i < 16; i++) set_lane(a_ld, i, l1 + 8 * i);
      pa.add(a_ld);
      pb.add(make_item(ITEM_DELAY, 6));
      pb.add(b_st);
      pb.add(make_item(ITEM_SET_FLAG, 1));
      pc.add(make_item(ITEM_WAIT_FLAG, 1));
      pc.add(make_item(ITEM_DELAY, 2));
      pc.add(c_ld);
      env.start_prog(0, 0, pa);
      env.start_prog(0, 1, pb);
      env.start_prog(0, 2, pc);
      env.wait_idle();
      if (c_ld.accept_cycle > b_st.accept_cycle)
        env.expect_lane(c_ld, 0, RVM_ERR_NONE, 64'hFEED_0001, 1,
                        "load after a store racing a fill");
      env.run_op(0, 2, c_ld2);
      env.expect_lane(c_ld2, 0, RVM_ERR_NONE, 64'hFEED_0001, 1, "load after the raced fill ended");

      // another SM publishes while this SM's fill is in flight
      if (env.num_sms > 1) begin
        rvm_tb_op a2 = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
        rvm_tb_op p_st = one_lane(RVM_OP_STORE, l2, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'hFEED_0002);
        rvm_tb_op c2 = one_lane(RVM_OP_LOAD, l2, 3);
        rvm_tb_prog p0 = new();
        rvm_tb_prog p1 = new();
        rvm_tb_prog p2 = new();
        for (int i = 0; i < 16; i++) set_lane(a2, i, l2 + 8 * i);
        p0.add(a2);
        p1.add(make_item(ITEM_DELAY, 4));
        p1.add(p_st);
        p1.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        p1.add(make_item(ITEM_SET_FLAG, 2));
        p2.add(make_item(ITEM_WAIT_FLAG, 2));
        p2.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        p2.add(c2);
        env.start_prog(0, 4, p0);
        env.start_prog(1, 4, p1);
        env.start_prog(0, 5, p2);
        env.wait_idle();
        env.expect_lane(c2, 0, RVM_ERR_NONE, 64'hFEED_0002, 1,
                        "load after a DEV acquire racing a fill");
        if (!a2.done || a2.accept_cycle + 100 < c2.accept_cycle)
          env.note("the acquire did not overlap the fill");
      end
    endtask

    // write-throughs of one line completed out of order by memory
    task write_order();
      env.set_backpressure(0, 100, 70);
      foreach (env.axis[i]) begin
        env.axis[i].b_latency_min = 5;
        env.axis[i].b_latency_max = 300;
      end
      for (int s = 0; s < env.num_sms; s++) begin
        rvm_tb_prog p = new();
        for (int k = 0; k < 24; k++) begin
          longint unsigned a = 40'h00_0081_0000 + 40'h1000 * s + 128 * (k % 3) + 8 * (k % 5);
          rvm_tb_op st = one_lane(
              RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, {32'(s), 32'(k)}
          );
          st.req.sys_shared = 1;
          p.add(st);
          if (k % 6 == 5) begin
            rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_SYS);
            ld.req.sys_shared = 1;
            p.add(ld);
          end
        end
        p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS));
        env.start_prog(s, 6, p);
      end
      env.wait_idle();

      // a system release leaves every stored byte in memory
      for (int s = 0; s < env.num_sms; s++) begin
        for (int k = 0; k < 24; k++) begin
          longint unsigned a = 40'h00_0081_0000 + 40'h1000 * s + 128 * (k % 3) + 8 * (k % 5);
          int last = k;
          for (int j = k; j < 24; j++)
          if ((128 * (j % 3) + 8 * (j % 5)) == (128 * (k % 3) + 8 * (k % 5))) last = j;
          if (memory_word(a, 8) != {32'(s), 32'(last)})
            env.fail($sformatf(
                     "memory at %h holds %h after the SYS release, expected %h",
                     a,
                     memory_word(
                         a, 8
                     ),
                     {
                       32'(s), 32'(last)
                     }
                     ));
        end
      end
    endtask

    // partial uncached store, then a load miss before the write response
    task partial_uncached();
      env.set_backpressure(0, 100, 100);
      foreach (env.axis[i]) begin
        env.axis[i].b_latency_min = 300;
        env.axis[i].b_latency_max = 400;
      end
      for (int s = 0; s < env.num_sms; s++) begin
        longint unsigned line = 40'h00_000C_0000 + 40'h2000 * s;
        rvm_tb_prog p = new();
        rvm_tb_op st = one_lane(
            RVM_OP_STORE, line + 36, 2, RVM_SCOPE_WG, RVM_POL_UNCACHED, 64'hCAFE_F00D
        );
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
        for (int i = 0; i < 16; i++) set_lane(ld, i, line + 8 * i);
        p.add(st);
        p.add(make_item(ITEM_DELAY, 30));
        p.add(ld);
        env.start_prog(s, 8, p);
        env.wait_idle();
        for (int i = 0; i < 16; i++) begin
          logic [63:0] want = memory_word(line + 8 * i, 8);
          if (i == 4) want[63:32] = 32'hCAFE_F00D;
          env.expect_lane(ld, i, RVM_ERR_NONE, want, 1, "load after a partial uncached store");
        end
      end
    endtask

    // a failed beat of a merged fill costs only the lanes of that sector
    task fill_error();
      env.set_backpressure(0, 100, 100);
      for (int kind = 1; kind <= 3; kind++) begin
        longint unsigned line = 40'h00_000D_0000 + 40'h1000 * kind;
        rvm_tb_op loads[$];
        rvm_err_rec_t recs[$];
        env.axis[0].read_fault[line+64] = kind;
        for (int port = 1; port < env.num_ports; port++) env.axis[port].read_fault[line+64] = kind;
        for (int s = 0; s < env.num_sms; s++) begin
          for (int w = 0; w < 3; w++) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            rvm_tb_prog p = new();
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, line + 4 * ((i + 8 * w) % 32));
            p.add(ld);
            loads.push_back(ld);
            env.start_prog(s, w, p);
          end
        end
        env.wait_idle();
        foreach (loads[k]) begin
          for (int i = 0; i < RVM_LANES; i++) begin
            longint unsigned a = longint'(loads[k].req.lane[i].addr);
            bool_check(loads[k], i, (a - line) / 32 == 2, a);
          end
        end
        for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault.delete();

        // the sector was not installed, a reload fetches it again
        begin
          rvm_tb_op again = make_req(
              RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          for (int i = 0; i < 8; i++) set_lane(again, i, line + 64 + 4 * i);
          env.run_op(0, 9, again);
          for (int i = 0; i < 8; i++)
          env.expect_lane(again, i, RVM_ERR_NONE, memory_word(line + 64 + 4 * i, 4), 1,
                          "reload of a failed sector");
        end
        env.drain_records(recs);
        if (recs.size() != 1) env.fail($sformatf("%0d records for one failed beat", recs.size()));
        else begin
          rvm_event_e want = (kind == 3) ? RVM_EV_POISON_READ : RVM_EV_AXI_READ;
          logic [7:0] syndrome = (kind == 1) ? 8'd2 : (kind == 2) ? 8'd3 : 8'd0;
          if (recs[0].event_type != want || recs[0].unit != RVM_UNIT_SLICE ||
              recs[0].addr != rvm_addr_t'(line + 64) || recs[0].syndrome != syndrome ||
              recs[0].warp_valid)
            env.fail($sformatf(
                     "record event %0d unit %0d addr %h syndrome %0d, expected %0d %0d %h %0d",
                     recs[0].event_type,
                     recs[0].unit,
                     recs[0].addr,
                     recs[0].syndrome,
                     want,
                     RVM_UNIT_SLICE,
                     line + 64,
                     syndrome
                     ));
        end
      end

      // bytes merged into a failed fill still reach memory
      begin
        longint unsigned line = 40'h00_000D_8000;
        rvm_tb_op st = one_lane(
            RVM_OP_STORE, line + 40, 2, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'h0BAD_F111
        );
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, line + 40, 2, RVM_SCOPE_DEV);
        rvm_err_rec_t recs[$];
        rvm_tb_op rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV);
        rel.status_write_ok = 1;
        for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault[line+32] = 1;
        env.run_op(0, 10, st);
        env.run_op(0, 10, rel);
        env.wait_cycles(400);
        env.run_op(0, 10, ld);
        env.expect_lane(ld, 0, RVM_ERR_NONE, 64'h0BAD_F111, 1, "store merged into a failed fill");
        for (int port = 0; port < env.num_ports; port++) env.axis[port].read_fault.delete();
        env.drain_records(recs);
      end
    endtask

    function void bool_check(rvm_tb_op ld, int lane, bit failed, longint unsigned a);
      if (failed) env.expect_lane(ld, lane, RVM_ERR_DATA, 0, 0, "lane on the failed sector");
      else env.expect_lane(ld, lane, RVM_ERR_NONE, memory_word(a, 4), 1, "lane on a good sector");
    endfunction

    // write errors: retried, persistent on a write-through, persistent on a write-back
    task write_error();
      longint unsigned a = 40'h00_0082_0000;
      longint unsigned line = a & ~longint'(127);
      rvm_err_rec_t recs[$];
      rvm_tb_op st, rel;
      logic [31:0] v;
      int lost;
      env.set_backpressure(0, 100, 100);

      // one error, then the retry lands
      for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[line] = 1;
      st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, 64'h1111_2222_3333_4444);
      st.req.sys_shared = 1;
      rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
      env.run_op(0, 12, st);
      env.run_op(0, 12, rel);
      if (rel.status != RVM_ERR_NONE)
        env.fail($sformatf("release after a retried write has status %0d", rel.status));
      if (memory_word(a, 8) != 64'h1111_2222_3333_4444)
        env.fail("retried write-through not in memory");
      env.drain_records(recs);
      if (recs.size() != 1 || recs[0].event_type != RVM_EV_AXI_WRITE || recs[0].syndrome != 1)
        env.fail(
            $sformatf(
            "%0d records for one write error, one AXI_WRITE with attempt 1 expected", recs.size()));

      // three errors on a write-through
      for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[line] = 3;
      st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_SYS, RVM_POL_NORMAL, 64'h5555_6666_7777_8888);
      st.req.sys_shared = 1;
      rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
      rel.status_write_ok = 1;
      env.ref_model.sticky_possible = 1;
      env.run_op(0, 12, st);
      env.run_op(0, 12, rel);
      if (rel.status != RVM_ERR_WRITE)
        env.fail($sformatf(
                 "release after a failed write-through has status %0d, WRITE expected", rel.status
                 ));
      if (memory_word(a, 8) != 64'h1111_2222_3333_4444)
        env.fail("failed write-through changed memory");
      rel = make_fence(RVM_SEM_RELEASE, RVM_SCOPE_SYS);
      env.run_op(0, 12, rel);
      if (rel.status != RVM_ERR_NONE) env.fail("sticky write error not cleared by the release");
      env.drain_records(recs);
      if (recs.size() != 3)
        env.fail($sformatf(
                 "%0d records for a write-through failing three times, 3 expected", recs.size()));
      foreach (recs[i])
        if (recs[i].event_type != RVM_EV_AXI_WRITE || recs[i].syndrome != 8'(i + 1) ||
          recs[i].uncontained)
          env.fail($sformatf(
                   "record %0d event %0d syndrome %0d", i, recs[i].event_type, recs[i].syndrome));
      for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault.delete();

      // dirty victims whose write-backs always fail
      env.csr_write(CSR_IRQ_STATUS, 32'h7);
      env.csr_write(CSR_IRQ_ENABLE, 32'h4);
      begin
        rvm_tb_prog p = new();
        longint unsigned base = 40'h00_0100_0000;
        for (int k = 0; k < 20; k++) begin
          longint unsigned la = base + longint'(k) * (longint'(128) << (env.slice_bits + env.set_bits + 4));
          rvm_tb_op s2 = make_req(
              RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
          );
          for (int i = 0; i < 16; i++) set_lane(s2, i, la + 8 * i, rng.next());
          for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault[la] = 3;
          p.add(s2);
        end
        p.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        env.start_prog(0, 13, p);
        env.wait_idle();
        env.wait_cycles(3000);
      end
      env.drain_records(recs);
      lost = 0;
      foreach (recs[i])
        if (recs[i].event_type == RVM_EV_LOST_WRITE) begin
          lost++;
          if (!recs[i].uncontained || recs[i].syndrome != 3)
            env.fail($sformatf(
                     "LOST_WRITE record with uncontained %0d syndrome %0d",
                     recs[i].uncontained,
                     recs[i].syndrome
                     ));
        end
      if (lost == 0) env.fail("no LOST_WRITE record after write-backs failed three times");
      env.csr_read(CSR_IRQ_STATUS, v);
      if (!v[2]) env.fail($sformatf("IRQ_STATUS %h without FATAL after a lost write", v));
      if (env.errors == 0 && lost != 0) env.note($sformatf("%0d lost write-backs logged", lost));
      env.csr_write(CSR_IRQ_STATUS, 32'h7);
      for (int port = 0; port < env.num_ports; port++) env.axis[port].write_fault.delete();
    endtask

    // system acquire racing a system-shared L2 fill and a host write
    task sys_acquire_fill();
      longint unsigned a = 40'h00_0083_0000;
      rvm_tb_op warm = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
      rvm_tb_op acq = make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_SYS);
      rvm_tb_op ld = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_DEV);
      rvm_tb_op ld_wg = one_lane(RVM_OP_LOAD, a, 3, RVM_SCOPE_WG);
      rvm_tb_prog p0 = new();
      int other = env.num_sms - 1;
      env.set_backpressure(0, 100, 100);
      foreach (env.axis[i]) env.axis[i].snapshot_at_ar = 1;
      warm.req.sys_shared = 1;
      ld.req.sys_shared = 1;
      ld_wg.req.sys_shared = 1;
      p0.add(warm);
      env.start_prog(0, 14, p0);
      while (env.axis[0].reads_accepted == 0) env.wait_cycles(1);
      env.wait_cycles(2);
      for (int b = 0; b < 8; b++) begin
        env.mem.write(a + b, 8'h60 + 8'(b));
        env.ref_model.host_write(a + b, 8'h60 + 8'(b), env.cycle);
      end
      env.run_op(other, 14, acq);
      env.run_op(other, 14, ld);
      env.run_op(other, 14, ld_wg);
      env.expect_lane(ld, 0, RVM_ERR_NONE, 64'h6766_6564_6362_6160, 1,
                      "DEV load after a SYS acquire that raced a fill");
      env.expect_lane(ld_wg, 0, RVM_ERR_NONE, 64'h6766_6564_6362_6160, 1,
                      "WG load after a SYS acquire that raced a fill");
      if (warm.done && warm.done_cycle < acq.accept_cycle)
        env.note("the system acquire did not overlap the fill");
      env.wait_idle();
      foreach (env.axis[i]) env.axis[i].snapshot_at_ar = 0;
    endtask

    task atomics();
      rvm_tb_prog p;
      longint unsigned counter = 40'h00_0020_8000;
      int total = 0;
      logic [31:0] fp_cases[$] = '{
          32'h3F800000,
          32'h3F800000,
          32'h00000001,
          32'h80000001,
          32'h7F7FFFFF,
          32'h7F7FFFFF,
          32'h7FC00001,
          32'h3F800000,
          32'hFF800000,
          32'h7F800000,
          32'h00400000,
          32'h00400000,
          32'h3F800001,
          32'hB3800000,
          32'h4B800000,
          32'h3F800000,
          32'h4B7FFFFF,
          32'h3F000000,
          32'h80000000,
          32'h80000000
      };
      env.set_backpressure(5, 90, 80);

      // private words of each warp, exact old values
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 8; w++) begin
          longint unsigned base = 40'h00_0020_0000 + 64 * (s * TB_WARPS + w);
          p = new();
          for (int k = 0; k < 4; k++) begin
            env.private_words[base+16*k]   = 1;
            env.private_words[base+16*k+8] = 1;
            env.ref_model.track_word(base + 16 * k);
            env.ref_model.track_word(base + 16 * k + 8);
          end
          for (int n = 0; n < 30; n++) begin
            rvm_tb_op o = make_req(
                RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
            );
            int lanes = 1 + rng.below(4);
            o.req.amo = rvm_amo_e'(4'(rng.below(11)));
            if (o.req.amo != RVM_AMO_FADD && rng.percent(50)) o.req.size = RVM_SIZE_8;
            for (int i = 0; i < lanes; i++) begin
              int word = rng.below(4);
              set_lane(o, i * 8 + rng.below(8),
                       base + 16 * word + ((o.req.size == RVM_SIZE_8) ? 0 : 8), rng.next(),
                       rng.percent(50) ? 64'd0 : rng.next());
            end
            if (o.req.amo == RVM_AMO_CAS && rng.percent(50)) begin
              for (int i = 0; i < RVM_LANES; i++) o.req.lane[i].compare = 0;
            end
            p.add(o);
          end
          env.start_prog(s, w, p);
        end
      end

      // one shared counter from every SM
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 8; w < 16; w++) begin
          p = new();
          for (int n = 0; n < 10; n++) begin
            rvm_tb_op o = make_req(
                RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL
            );
            int lanes = 1 + rng.below(32);
            for (int i = 0; i < lanes; i++) set_lane(o, i, counter, 64'd1);
            total += lanes;
            p.add(o);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      begin
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, counter, 3, RVM_SCOPE_DEV);
        logic [63:0] start = memory_word(counter, 8);
        env.run_op(0, 20, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
        env.run_op(0, 20, ld);
        ld.no_data_check = 1;
        env.expect_lane(ld, 0, RVM_ERR_NONE, start + 64'(total), 1,
                        "counter after every atomic add");
      end

      // FP32 add cases against the reference adder
      for (int k = 0; k + 1 < fp_cases.size(); k += 2) begin
        longint unsigned word = 40'h00_0021_0000 + 8 * k;
        rvm_tb_op init = one_lane(
            RVM_OP_STORE, word, 2, RVM_SCOPE_WG, RVM_POL_NORMAL, {32'd0, fp_cases[k]}
        );
        rvm_tb_op add = one_lane(
            RVM_OP_ATOMIC, word, 2, RVM_SCOPE_DEV, RVM_POL_NORMAL, {32'd0, fp_cases[k+1]}
        );
        rvm_tb_op ld = one_lane(RVM_OP_LOAD, word, 2, RVM_SCOPE_DEV);
        add.req.amo = RVM_AMO_FADD;
        env.run_op(0, 21, init);
        env.run_op(0, 21, add);
        env.run_op(0, 21, ld);
        env.expect_lane(add, 0, RVM_ERR_NONE, {32'd0, fp_cases[k]}, 1, "FADD old value");
        env.expect_lane(ld, 0, RVM_ERR_NONE, {32'd0, fp32_add(fp_cases[k], fp_cases[k+1])}, 1,
                        $sformatf("FADD %h + %h", fp_cases[k], fp_cases[k+1]));
      end
    endtask

    task reset_mid();
      logic [31:0] v;
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
      random_start(0, 100, 0);
      env.wait_cycles(3000);
      env.note($sformatf("reset with %0d requests outstanding", env.sb.pending()));
      env.do_reset(20);
      env.end_progs();
      while (env.since_reset < 2) env.wait_cycles(1);
      first_access_checks();
      env.csr_read(CSR_CARVE, v);
      if (v != 4) env.fail($sformatf("CARVE_0 reads %0d after reset, 4 expected", v));
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 1);
      random_start(0, 40, 0);
      env.wait_idle();
    endtask

    task first_access_checks();
      logic [31:0] id;
      bit err;
      rvm_tb_op ops[$];
      longint unsigned first = env.cycle;
      for (int s = 0; s < env.num_sms; s++) begin
        rvm_tb_op   ld = one_lane(RVM_OP_LOAD, 40'h00_0004_1000 + 128 * s, 3);
        rvm_tb_prog p = new();
        p.add(ld);
        ops.push_back(ld);
        env.sms[s].gap_pct = 0;
        env.start_prog(s, 47, p);
      end
      env.apb_access(0, CSR_ID, 0, 4'h0, id, err);
      if (env.since_reset != 4)
        env.fail($sformatf(
                 "APB read in the first cycle after reset took until cycle %0d", env.since_reset));
      if (err || id != 32'h52564D53) env.fail($sformatf("ID read %h after reset", id));
      env.wait_idle();
      foreach (ops[i])
        if (ops[i].done && ops[i].accept_cycle > first + RESET_SWEEP_LIMIT)
          env.fail($sformatf(
                   "sm%0d request accepted %0d cycles after reset", i, ops[i].accept_cycle - first
                   ));
    endtask

    task release_latency();
      env.set_backpressure(0, 100, 90);
      env.sms[0].sticky = 1;
      background(30, 4, 100, -1);
      for (int w = 0; w < 16; w++) begin
        rvm_tb_prog p = new();
        for (int r = 0; r < 12; r++) begin
          int stores = 1 + rng.below(3);
          for (int k = 0; k < stores; k++) begin
            rvm_tb_op st = make_req(
                RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            longint unsigned base = 40'h00_0050_0000 + 40'h1000 * w + 128 * rng.below(32);
            for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, base + 8 * (i % 16), rng.next());
            p.add(st);
          end

          // loads that miss to memory, so some releases wait for a load instead of an ack
          if (rng.percent(50)) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD,
                RVM_SPACE_GLOBAL,
                2'd2,
                rng.percent(
                    50
                ) ? RVM_SCOPE_DEV : RVM_SCOPE_WG,
                RVM_POL_NORMAL
            );
            longint unsigned base = 40'h00_0060_0000 + 40'h4000 * w + 128 * (4 * r + rng.below(4));
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 4 * i);
            p.add(ld);
          end
          p.add(make_fence(
                (r % 3 == 2) ? RVM_SEM_ACQ_REL : RVM_SEM_RELEASE,
                (r % 4 == 3) ? RVM_SCOPE_SYS : RVM_SCOPE_DEV
                ));
          p.add(make_item(ITEM_DELAY, rng.below(20)));
        end
        env.start_prog(0, w, p);
      end
      env.wait_idle();
      if (env.release_latency_count == 0)
        env.fail("no release waited for an acknowledgment or a load");
      $display("release latency: max %0d cycles (target 12)", env.release_latency_max);
      $display(
          "releases measured %0d, %0d timed from a load, %0d later than 12 cycles, %0d acks seen",
          env.release_latency_count, env.release_after_read, env.release_late_count, env.acks_seen);
      if (env.release_after_read == 0) env.fail("no release was timed from a load");
      if (env.release_latency_max > 12)
        env.fail($sformatf(
                 "release answered %0d cycles late: %s", env.release_latency_max, env.release_worst
                 ));
    endtask

    function void random_start(int unsigned bad_per_10k, int ops, int unsigned atomic_pct);
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog_random p = new(
              env.seed * 100000 + s * 100 + w + env.cycle, ops, s * TB_WARPS + w
          );
          p.bad_per_10k = bad_per_10k;
          p.atomic_pct = atomic_pct;
          p.shared_window = longint'(TB_L1_WAYS - env.ref_model.carve[s]) * 32768;
          env.start_prog(s, w, p);
        end
      end
    endfunction

    function void setup_private_atomics();
      for (int g = 0; g < env.num_sms * TB_WARPS; g++) begin
        longint unsigned base = 40'h00_0020_0000 + 64 * g;
        for (int k = 0; k < 8; k++) begin
          env.private_words[base+8*k] = 1;
          env.ref_model.track_word(base + 8 * k);
        end
      end
    endfunction

    task random_traffic(int unsigned bad_per_10k, int ops, int unsigned atomic_pct);
      env.set_backpressure(15, 80, 75);
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
      if (atomic_pct != 0) setup_private_atomics();
      random_start(bad_per_10k, ops, atomic_pct);
      env.wait_idle();
    endtask

    task random_faults();
      foreach (env.axis[i]) begin
        env.axis[i].slverr_ppm = 400;
        env.axis[i].decerr_ppm = 300;
        env.axis[i].poison_ppm = 300;
        env.axis[i].write_err_ppm = 1000;
      end
      random_traffic(200, 80, 0);
      env.note($sformatf(
               "%0d read faults and %0d write faults injected, %0d DATA lanes",
               env.ref_model.read_faults,
               env.ref_model.write_faults,
               env.sb.data_errors_seen
               ));
      begin
        rvm_err_rec_t recs[$];
        env.drain_records(recs);
        if (recs.size() == 0) env.fail("no error records after malformed requests");
      end
    endtask

    // lines of one slice and one L2 set: equal line[11:0], so equal slice and low index bits
    function longint unsigned set_line(longint unsigned base, int k);
      return base + longint'(k) * (longint'(1) << 19);
    endfunction

    // random loads and stores with the error queue drained throughout
    task fault_traffic(int unsigned bad_per_10k, int ops, int unsigned shared_pct = 10);
      env.set_backpressure(15, 80, 75);
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
      env.start_collector();
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog_random p = new(
              env.seed * 100000 + s * 100 + w + env.cycle, ops, s * TB_WARPS + w
          );
          p.bad_per_10k = bad_per_10k;
          p.shared_pct = shared_pct;
          p.shared_window = longint'(TB_L1_WAYS - env.ref_model.carve[s]) * 32768;
          env.start_prog(s, w, p);
        end
      end

      // the mix of 2% malformed requests at 120 requests per warp runs for about 215,000 cycles
      env.wait_idle(380000);
    endtask

    function void require_flips(int width);
      if (env.flip_width != width || env.flip_single_ppm + env.flip_double_ppm == 0)
        env.fail($sformatf("test needs +rvm_flip_width=%0d and a flip rate", width));
    endfunction

    task ecc_single();
      require_flips(288);
      if (env.flip_double_ppm != 0) env.fail("ecc_single runs without double flips");
      fault_traffic(0, 80);
      env.stop_collector();
      env.show_records();
      env.check_slice_records();
      if (env.count_records(RVM_EV_ECC_SINGLE) == 0) env.fail("no ECC_SINGLE record");
      for (int e = RVM_EV_ECC_DOUBLE; e <= RVM_EV_POISON_WRITE; e++)
        if (env.count_records(rvm_event_e'(e)) != 0)
          env.fail($sformatf(
                   "%0d records of event %0d with single flips only",
                   env.count_records(
                       rvm_event_e'(e)
                   ),
                   e
                   ));
    endtask

    // one line as 32 words, store data counting up from seed_value
    function rvm_tb_op line_op(rvm_op_e op, longint unsigned line, rvm_scope_e scope,
                               logic [63:0] seed_value = 0);
      rvm_tb_op o = make_req(op, RVM_SPACE_GLOBAL, 2'd2, scope, RVM_POL_NORMAL);
      for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, line + 4 * i, seed_value + 64'(i));
      return o;
    endfunction

    function rvm_tb_op sector_store(longint unsigned sector, logic [63:0] seed_value);
      rvm_tb_op o = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
      for (int i = 0; i < 8; i++) set_lane(o, i, sector + 4 * i, seed_value + 64'(i));
      return o;
    endfunction

    // sectors of a line whose lanes came back with DATA
    function bit [3:0] data_sectors(rvm_tb_op ld);
      bit [3:0] m = '0;
      for (int i = 0; i < RVM_LANES; i++) if (ld.result_err[i] == RVM_ERR_DATA) m[i/8] = 1;
      return m;
    endfunction

    // push a line out of the L2 with loads of other lines of its set
    task evict_line(longint unsigned line, int round);
      rvm_tb_prog p = new();
      for (int k = 1; k <= 40; k++) begin
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL);
        set_lane(ld, 0, set_line(line, 64 * round + k));
        p.add(ld);
      end
      env.start_prog(0, 40, p);
      env.wait_idle();
      env.wait_cycles(300);
    endtask

    // index of the last logged write beat of a sector, or -1
    function int last_write(longint unsigned sector, longint unsigned after);
      int found = -1;
      foreach (env.written_sector[i])
      if (env.written_sector[i] == sector && env.written_cycle[i] > after) found = i;
      return found;
    endfunction

    // poison of a dirty sector: reads, write-back with WUSER, clear by a full-sector store
    task poison_sequence();
      longint unsigned line = 40'h00_0066_0000;
      longint unsigned sector;
      bit [3:0] bad = '0;
      rvm_tb_op ld;
      int tries = 0;
      int k;
      longint unsigned mark;
      longint unsigned poisoned_at;
      env.log_writes = 1;
      env.set_backpressure(0, 100, 100);

      // dirty a line, then read it until a double flip meets a sector
      while (bad == 0 && tries < 40) begin
        line = line + 40'h1000;
        env.run_op(0, 41, line_op(RVM_OP_STORE, line, RVM_SCOPE_WG, 64'h5A00 * (tries + 1)));
        for (int n = 0; n < 60 && bad == 0; n++) begin
          ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
          env.run_op(0, 41, ld);
          bad = data_sectors(ld);
          poisoned_at = ld.accept_cycle;
        end
        tries++;
      end
      if (bad == 0) begin
        env.fail("no double flip met a dirty sector in 2400 line reads");
        return;
      end
      k = 0;
      while (!bad[k]) k++;
      sector = line + 32 * k;
      env.note($sformatf("sector %h met a double flip while dirty", sector));

      // poisoned: every later read answers DATA
      for (int n = 0; n < 4; n++) begin
        ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        env.run_op(0, 41, ld);
        if (!data_sectors(ld) [k])
          env.fail($sformatf("read %0d of poisoned sector %h answered without DATA", n, sector));
      end

      // every write of the sector from now on carries WUSER, and one leaves a POISON_WRITE record
      evict_line(line, 1);
      begin
        int writes = 0;
        foreach (env.written_sector[i]) begin
          if (env.written_sector[i] != sector || env.written_cycle[i] < poisoned_at) continue;
          writes++;
          if (!env.written_user[i])
            env.fail($sformatf(
                     "write of poisoned sector %h at cycle %0d without WUSER",
                     sector,
                     env.written_cycle[i]
                     ));
        end
        if (writes == 0)
          env.fail($sformatf("poisoned sector %h not written back after eviction", sector));
        if (!env.mem.poisoned(sector))
          env.fail($sformatf("memory does not hold poison for sector %h", sector));
      end
      env.settle_records();
      if (env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) == 0)
        env.fail($sformatf("no ECC_DOUBLE record for sector %h", sector));
      if (env.count_records(
              RVM_EV_POISON_WRITE, sector & ~longint'(127), 0
          ) + env.count_records(
              RVM_EV_POISON_WRITE, sector, 0
          ) == 0) begin
        bit any = 0;
        foreach (env.seen_records[i])
        if (env.seen_records[i].event_type == RVM_EV_POISON_WRITE &&
            longint'(env.seen_records[i].addr) >> 7 == sector >> 7)
          any = 1;
        if (!any) env.fail($sformatf("no POISON_WRITE record for the line of sector %h", sector));
      end

      // a reload from memory answers DATA
      ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
      env.run_op(0, 41, ld);
      if (!data_sectors(ld) [k])
        env.fail($sformatf("reload of poisoned sector %h answered without DATA", sector));

      // a full-sector store clears the poison
      begin
        int doubles;
        env.settle_records();
        doubles = env.count_records(RVM_EV_ECC_DOUBLE, sector, 0);
        env.run_op(0, 41, sector_store(sector, 64'h7700_0000));
        ld = line_op(RVM_OP_LOAD, line, RVM_SCOPE_DEV);
        env.run_op(0, 41, ld);
        env.settle_records();
        if (data_sectors(ld) [k] && env.count_records(RVM_EV_ECC_DOUBLE, sector, 0) == doubles)
          env.fail($sformatf("sector %h still answers DATA after a full-sector store", sector));
        for (int i = 8 * k; i < 8 * k + 8; i++)
        if (ld.result_err[i] == RVM_ERR_NONE && ld.result[i] != 64'h7700_0000 + 64'(i - 8 * k))
          env.fail($sformatf("lane %0d read %h after the full-sector store", i, ld.result[i]));
        if (data_sectors(ld) [k]) env.note("a new double flip met the sector after the store");
        else begin
          mark = env.cycle;
          evict_line(line, 2);
          begin
            int w = last_write(sector, mark);
            if (w < 0) env.fail($sformatf("sector %h not written back after its store", sector));
            else if (env.written_user[w] || !env.written_full[w])
              env.fail($sformatf(
                       "write-back of cleared sector %h with WUSER %0d, full strobes %0d",
                       sector,
                       env.written_user[w],
                       env.written_full[w]
                       ));
            else if (env.mem.poisoned(sector))
              env.fail($sformatf("memory still holds poison for sector %h", sector));
          end
        end
      end
    endtask

    task ecc_double();
      require_flips(288);
      env.defer_data = 1;
      // a partial store to a poisoned sector makes the next DEV or SYS release report WRITE
      env.ref_model.sticky_possible = 1;
      fault_traffic(0, 60);
      poison_sequence();
      env.stop_collector();
      env.show_records();
      env.check_slice_records();
      env.check_data_lanes();
      if (env.count_records(RVM_EV_ECC_DOUBLE) == 0) env.fail("no ECC_DOUBLE record");
      env.note($sformatf("%0d DATA lanes matched to records", env.data_sectors.size()));
    endtask

    // shared words written in full first, so DATA can only come from a parity error
    task l1_parity();
      require_flips(34);
      env.set_backpressure(10, 85, 80);
      for (int s = 0; s < env.num_sms; s++) env.set_carve(s, 2);
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 8; w++) begin
          rvm_tb_prog p = new();
          for (int k = 0; k < 64; k++) begin
            rvm_tb_op st = make_req(
                RVM_OP_STORE, RVM_SPACE_SHARED, 2'd2, RVM_SCOPE_WG, RVM_POL_NORMAL
            );
            longint unsigned base = 128 * (w * 64 + k);
            for (int i = 0; i < RVM_LANES; i++) set_lane(st, i, base + 4 * i, rng.next());
            p.add(st);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      env.ref_model.strict_shared = 1;
      env.shm_parity_ok = 1;
      env.start_collector();
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog_random p = new(env.seed * 100000 + s * 100 + w, 80, s * TB_WARPS + w);
          p.shared_pct = 45;
          p.sys_size = 0;
          p.fence_pct = 4;
          p.shared_window = 65536;
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      env.stop_collector();
      env.show_records();
      env.note($sformatf("%0d shared lanes answered DATA", env.shm_data_lanes));
      if (env.shm_data_lanes == 0) env.fail("no shared-memory lane met a parity error");
      if (env.count_records(RVM_EV_SHM_PARITY) == 0) env.fail("no SHM_PARITY record");
      if (env.count_records(RVM_EV_L1_PARITY) == 0) env.fail("no L1_PARITY record");
      foreach (env.seen_records[i]) begin
        rvm_err_rec_t r = env.seen_records[i];
        if (r.event_type == RVM_EV_SHM_PARITY &&
            (r.unit != RVM_UNIT_L1 || !r.warp_valid || int'(r.index) >= env.num_sms))
          env.fail(
              $sformatf(
              "SHM_PARITY record unit %0d index %0d warp valid %0d", r.unit, r.index, r.warp_valid
              ));
        if (r.event_type == RVM_EV_L1_PARITY && (r.unit != RVM_UNIT_L1 || r.addr[6:0] != 0))
          env.fail($sformatf("L1_PARITY record unit %0d addr %h", r.unit, r.addr));
        if (r.event_type != RVM_EV_SHM_PARITY && r.event_type != RVM_EV_L1_PARITY &&
            r.event_type != RVM_EV_MALFORMED)
          env.fail($sformatf("record of event %0d with L1 flips only", r.event_type));
      end
    endtask

    // 2% malformed requests, L2 data flips from the plusargs, 1e-3 AXI error responses
    task random_faults_full();
      require_flips(288);
      foreach (env.axis[i]) begin
        env.axis[i].slverr_ppm = 500;
        env.axis[i].decerr_ppm = 500;
        env.axis[i].write_err_ppm = 1000;
      end
      env.defer_data = 1;
      if (env.flip_double_ppm != 0) env.ref_model.sticky_possible = 1;
      fault_traffic(200, 120);
      env.stop_collector();
      env.show_records();
      env.note($sformatf(
               "%0d read faults and %0d write faults injected, %0d DATA lanes",
               env.ref_model.read_faults,
               env.ref_model.write_faults,
               env.sb.data_errors_seen
               ));
      env.check_slice_records();
      env.check_data_lanes();
      if (env.flip_double_ppm == 0 && env.count_records(RVM_EV_ECC_DOUBLE) != 0)
        env.fail("ECC_DOUBLE record with single flips only");
      if (env.count_records(RVM_EV_MALFORMED) == 0) env.fail("no MALFORMED record");
    endtask

    task atomic_lock();
      longint unsigned lock_addr = 40'h00_0068_0040;
      longint unsigned far_counter = 40'h00_0069_0100;
      rvm_tb_lock_state shared = new();
      int owners = 0;
      rvm_tb_op init = make_req(RVM_OP_STORE, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL);
      rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
      env.set_backpressure(5, 90, 85);
      set_lane(init, 0, lock_addr, 0);
      set_lane(init, 1, lock_addr + 8, 0);
      set_lane(init, 2, far_counter, 0);
      env.run_op(0, 0, init);
      env.run_op(0, 0, make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 6; w++) begin
          rvm_tb_prog_lock p = new(
              shared, env.seed * 31 + 7 * s + w, lock_addr, far_counter, 1 + s * TB_WARPS + w, 5
          );
          env.start_prog(s, w, p);
          owners++;
        end
      end
      background(20, 2, 60, -1);
      env.wait_idle();
      env.run_op(1, 9, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      set_lane(ld, 0, lock_addr);
      set_lane(ld, 1, lock_addr + 8);
      set_lane(ld, 2, far_counter);
      env.run_op(1, 9, ld);
      env.expect_lane(ld, 0, RVM_ERR_NONE, 0, 1, "lock word at the end");
      env.expect_lane(ld, 1, RVM_ERR_NONE, 64'(owners * 5), 1, "counter beside the lock");
      env.expect_lane(ld, 2, RVM_ERR_NONE, 64'(owners * 5), 1, "counter in another line");
      if (shared.completed != owners * 5)
        env.fail($sformatf("%0d critical sections, %0d expected", shared.completed, owners * 5));
      env.note($sformatf(
               "%0d critical sections, %0d failed CAS", shared.completed, shared.failed_cas));
    endtask

    // atomics and plain stores to the sectors of more lines than one L2 set holds
    task atomic_victim();
      longint unsigned base = 40'h00_006A_0000;
      int lines = 24;
      int writers = 2 * env.num_sms;
      int adds[];
      logic [63:0] last_value[longint unsigned];
      logic [63:0] start[];
      env.set_backpressure(5, 90, 80);
      env.log_writes = 1;
      adds = new[lines];
      start = new[lines];
      foreach (adds[k]) begin
        adds[k]  = 0;
        start[k] = memory_word(set_line(base, k), 8);
      end
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < 8; w++) begin
          rvm_tb_prog p = new();
          int writer = s * 8 + w;
          for (int n = 0; n < 40; n++) begin
            int k = rng.below(lines);
            rvm_tb_op o = make_req(
                RVM_OP_ATOMIC, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL
            );
            int lanes = 1 + rng.below(4);
            o.req.amo = RVM_AMO_ADD;
            for (int i = 0; i < lanes; i++)
            set_lane(o, 4 * i + rng.below(4), set_line(base, k), 64'd1);
            adds[k] += lanes;
            p.add(o);

            // the other words of sector 0 each have one writer
            if (rng.percent(50)) begin
              int word = 1 + rng.below(3);
              int line_k = rng.below(lines);
              if ((line_k * 3 + word) % (8 * env.num_sms) == writer) begin
                longint unsigned a = set_line(base, line_k) + 8 * word;
                logic [63:0] v = rng.next();
                rvm_tb_op st = one_lane(RVM_OP_STORE, a, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, v);
                last_value[a] = v;
                p.add(st);
              end
            end
            if (rng.percent(20)) begin
              rvm_tb_op ld = make_req(
                  RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_WG, RVM_POL_NORMAL
              );
              set_lane(ld, 0, set_line(base, lines + rng.below(24)) + 64);
              p.add(ld);
            end
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      env.run_op(0, 30, make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
      for (int k = 0; k < lines; k++) begin
        rvm_tb_op ld = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd3, RVM_SCOPE_DEV, RVM_POL_NORMAL);
        longint unsigned line = set_line(base, k);
        for (int word = 0; word < 4; word++) set_lane(ld, word, line + 8 * word);
        env.run_op(0, 30, ld);
        env.expect_lane(ld, 0, RVM_ERR_NONE, start[k] + 64'(adds[k]), 1, $sformatf(
                        "counter of line %h", line));
        for (int word = 1; word < 4; word++)
        if (last_value.exists(line + 8 * word))
          env.expect_lane(ld, word, RVM_ERR_NONE, last_value[line+8*word], 1, $sformatf(
                          "stored word %h beside the counter", line + 8 * word));
      end
      // the counters must have left the L2 under the pressure at least once
      begin
        int written = 0;
        foreach (env.written_sector[i])
        for (int k = 0; k < lines; k++) if (env.written_sector[i] == set_line(base, k)) written++;
        env.note($sformatf(
                 "%0d stored words checked, %0d write-backs of counter sectors",
                 last_value.num(),
                 written
                 ));
        if (written == 0)
          env.fail("no counter sector was written back, the set was not overfilled");
      end
    endtask

    // an atomic meets a fill of its line in flight for another warp
    task fill_race_atomic();
      env.set_backpressure(0, 100, 100);
      for (int d = 0; d <= 36; d += 3) begin
        longint unsigned line = 40'h00_006C_0000 + 40'h1000 * d;
        logic [63:0] old_same = memory_word(line + 8, 8);
        logic [63:0] old_dev = memory_word(line + 16, 8);
        rvm_tb_op fill = line_op(RVM_OP_LOAD, line, RVM_SCOPE_WG);
        rvm_tb_op amo = one_lane(RVM_OP_ATOMIC, line + 8, 3, RVM_SCOPE_WG, RVM_POL_NORMAL, 64'd5);
        rvm_tb_op after_same = one_lane(RVM_OP_LOAD, line + 8, 3);
        rvm_tb_op after_wg = one_lane(RVM_OP_LOAD, line + 8, 3);
        rvm_tb_op amo_dev = one_lane(
            RVM_OP_ATOMIC, line + 16, 3, RVM_SCOPE_DEV, RVM_POL_NORMAL, 64'd9
        );
        rvm_tb_op after_dev = one_lane(RVM_OP_LOAD, line + 16, 3);
        rvm_tb_prog pa = new();
        rvm_tb_prog pb = new();
        rvm_tb_prog pc = new();
        rvm_tb_prog pd = new();
        rvm_tb_prog pe = new();
        amo.req.amo = RVM_AMO_ADD;
        amo_dev.req.amo = RVM_AMO_ADD;
        pa.add(fill);
        pb.add(make_item(ITEM_DELAY, d));
        pb.add(amo);
        pb.add(after_same);
        pb.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_WG));
        pb.add(make_item(ITEM_SET_FLAG, 100 + d));
        pc.add(make_item(ITEM_WAIT_FLAG, 100 + d));
        pc.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_WG));
        pc.add(after_wg);
        env.start_prog(0, 0, pa);
        env.start_prog(0, 1, pb);
        env.start_prog(0, 2, pc);
        if (env.num_sms > 1) begin
          pd.add(make_item(ITEM_DELAY, d));
          pd.add(amo_dev);
          pd.add(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
          pd.add(make_item(ITEM_SET_FLAG, 200 + d));
          pe.add(make_item(ITEM_WAIT_FLAG, 200 + d));
          pe.add(make_fence(RVM_SEM_ACQUIRE, RVM_SCOPE_DEV));
          pe.add(after_dev);
          env.start_prog(1, 3, pd);
          env.start_prog(0, 4, pe);
        end
        env.wait_idle();
        env.expect_lane(amo, 0, RVM_ERR_NONE, old_same, 1, "atomic old value during a fill");
        env.expect_lane(after_same, 0, RVM_ERR_NONE, old_same + 5, 1, $sformatf(
                        "same-warp load after an atomic racing a fill, delay %0d", d));
        env.expect_lane(after_wg, 0, RVM_ERR_NONE, old_same + 5, 1, $sformatf(
                        "WG-acquired load after an atomic racing a fill, delay %0d", d));
        if (env.num_sms > 1) begin
          env.expect_lane(amo_dev, 0, RVM_ERR_NONE, old_dev, 1, "other-SM atomic old value");
          env.expect_lane(after_dev, 0, RVM_ERR_NONE, old_dev + 9, 1, $sformatf(
                          "DEV-acquired load after another SM's atomic, delay %0d", d));
        end
        if (fill.done && amo.accept_cycle > fill.done_cycle)
          env.note($sformatf("delay %0d: the atomic came after the fill", d));
      end
    endtask

    task perf_l2_hit();
      longint unsigned footprint = 2 * 1024 * 1024;
      longint unsigned base = 40'h00_4000_0000;
      longint unsigned lines = footprint / 128;
      longint unsigned start_bytes, start_cycle;
      real bytes_per_cycle, pct;
      env.set_backpressure(0, 100, 100);
      foreach (env.sms[i]) env.sms[i].max_outstanding = 4;

      // warm the footprint into the L2
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog p = new();
          for (
              longint unsigned l = s * env.num_warps + w;
              l < lines;
              l += env.num_sms * env.num_warps
          ) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
            );
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * l + 4 * i);
            ld.no_data_check = 1;
            p.add(ld);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_idle();
      env.note("footprint warm");

      // measured window
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog p = new();
          for (int k = 0; k < 600; k++) begin
            longint unsigned l = rng.below(int'(lines));
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL
            );
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * l + 4 * i);
            ld.no_data_check = (k % 16 != 0);
            p.add(ld);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_cycles(500);
      start_bytes = env.beat_bytes;
      start_cycle = env.cycle;
      env.wait_cycles(20000);
      bytes_per_cycle = real'(env.beat_bytes - start_bytes) / real'(env.cycle - start_cycle);
      pct = 100.0 * bytes_per_cycle / 512.0;
      $display("L2-hit throughput: %0.1f B/cycle = %0.1f%% of 512 (target 85%%)", bytes_per_cycle,
               pct);
      if (pct < 85.0) $display("L2-hit throughput: MISSED, %0.1f%% against 85%%", pct);
      env.end_progs();
      env.wait_idle();
    endtask

    task perf_stream();
      longint unsigned start_beats, start_cycle;
      real pct;
      env.set_backpressure(0, 100, 100);
      foreach (env.sms[i]) env.sms[i].max_outstanding = 4;
      for (int s = 0; s < env.num_sms; s++) begin
        for (int w = 0; w < env.num_warps; w++) begin
          rvm_tb_prog p = new();
          longint unsigned base = 40'h01_0000_0000 + 40'h100_0000 * s + 40'h8_0000 * w;
          for (int k = 0; k < 200; k++) begin
            rvm_tb_op ld = make_req(
                RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_STREAM
            );
            for (int i = 0; i < RVM_LANES; i++) set_lane(ld, i, base + 128 * k + 4 * i);
            ld.no_data_check = (k % 16 != 0);
            p.add(ld);
          end
          env.start_prog(s, w, p);
        end
      end
      env.wait_cycles(2000);
      start_beats = env.read_beats_total;
      start_cycle = env.cycle;
      env.wait_cycles(6000);
      pct = 100.0 * real'(env.read_beats_total - start_beats) /
          (real'(env.cycle - start_cycle) * real'(env.num_ports));
      $display("streaming reads: %0.1f%% of AXI read bandwidth (target 90%%)", pct);
      if (pct < 90.0) $display("streaming reads: MISSED, %0.1f%% against 90%%", pct);
      env.end_progs();
      env.wait_idle();
    endtask
  endclass

endpackage
