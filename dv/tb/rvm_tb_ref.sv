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
  int unsigned prune_at[longint unsigned];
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
    prune_at.delete();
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
    if (hist[key].size() >= 48 && hist[key].size() % 32 == 0 &&
        (!prune_at.exists(key) || hist[key].size() >= prune_at[key]))
      prune(key);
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
  // a write is hidden when a write ordered before the load knew of it, and a write that the load
  // is ordered before, by program order or through fences, is never in the window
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
      if (ordered_before(load, w.gwarp, w.seq, w.vc)) continue;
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
      string order = "";
      if (ordered_before(w, load.gwarp, load.seq, load.vc)) order = " ordered";
      else if (ordered_before(load, w.gwarp, w.seq, w.vc)) order = " after";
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
            order
        )
      };
    end
    return s;
  endfunction

  // drop writes that every observer has a newer ordered write for
  function void prune(longint unsigned key);
    int unsigned known[];
    hist_entry_t entries[$] = hist[key];
    hist_entry_t keep[$];
    rvm_tb_op everywhere[$];
    int unsigned covered[int];
    known = env.global_knowledge();
    foreach (entries[j]) begin
      rvm_tb_op later = writes[entries[j].op_id];
      if (known[later.gwarp] >= later.seq) everywhere.push_back(later);
    end
    foreach (entries[i]) begin
      rvm_tb_op w = writes[entries[i].op_id];
      int x = w.gwarp;
      if (!covered.exists(x)) begin
        int unsigned k = 0;
        foreach (everywhere[j]) begin
          int unsigned v = (everywhere[j].gwarp == x) ? everywhere[j].seq - 1 : everywhere[j].vc.v[x];
          if (v > k) k = v;
        end
        covered[x] = k;
      end
      if (w.seq > covered[x]) keep.push_back(entries[i]);
    end
    hist[key] = keep;

    // A history that observers keep alive whole, such as one whose bytes each warp writes alone
    // while every other warp can still load them, is not pruned again until it has doubled.
    if (keep.size() * 4 > entries.size() * 3) prune_at[key] = 2 * entries.size();
    else if (prune_at.exists(key)) prune_at.delete(key);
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
