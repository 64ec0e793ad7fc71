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
  // shared counters sit above the private atomic words of every warp of 16 SMs
  longint unsigned counter_base = 40'h00_0021_8000;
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
