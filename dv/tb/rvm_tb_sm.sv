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
  bit rsp_waiting;
  rvm_sm_rsp_t rsp_waiting_payload;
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
    rsp_waiting = 0;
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
    if (rsp_waiting && !(rsp_valid_in && rsp_in == rsp_waiting_payload))
      env.fail($sformatf("sm%0d response dropped or changed while sm_rsp_ready was low", index));
    rsp_waiting = rsp_valid_in && !rsp_ready;
    rsp_waiting_payload = rsp_in;
    if (rsp_valid_in && rsp_ready) env.sb.transfer(index, rsp_in);
  endfunction

  function void release_op(rvm_tb_op op);
    rvm_tb_warp warp = warps[op.issuer];
    warp.outstanding--;
    warps[op.req.warp].tag_busy[op.req.tag] = 0;
    if (warp.prog != null) warp.prog.complete(env, op);
  endfunction
endclass
