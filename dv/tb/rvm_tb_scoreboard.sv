// response checks and watchdog
class rvm_tb_scoreboard;
  rvm_tb_env env;
  rvm_tb_ref ref_model;
  rvm_tb_op inflight[][int];
  int unsigned checked_lanes;
  int unsigned checked_requests;
  int unsigned data_errors_seen;
  int unsigned fence_done_max;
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

  // one response transfer: a beat, fence completions, or both
  function void transfer(int sm, rvm_sm_rsp_t rsp);
    longint unsigned now = env.cycle;
    if (!rsp.beat_valid && rsp.fence_done == '0)
      env.fail($sformatf("sm%0d response transfer carries neither a beat nor a fence completion", sm));
    if ((rsp.fence_error & ~rsp.fence_done) != '0)
      env.fail($sformatf(
               "sm%0d fence_error %012x outside fence_done %012x", sm, rsp.fence_error, rsp.fence_done
               ));
    if ($countones(rsp.fence_done) > fence_done_max) fence_done_max = $countones(rsp.fence_done);
    if (rsp.beat_valid) beat(sm, rsp);
    for (int w = 0; w < $bits(rsp.fence_done); w++) begin
      if (!rsp.fence_done[w]) continue;
      last_progress = now;
      fence_completion(sm, w, rsp.fence_error[w] ? RVM_ERR_WRITE : RVM_ERR_NONE, now);
    end
  endfunction

  // the accepted fence of warp w, of which at most one is open
  function void fence_completion(int sm, int w, rvm_err_e status, longint unsigned now);
    rvm_tb_op op;
    for (int tag = 0; tag < 256; tag++) begin
      int key = w * 256 + tag;
      if (!inflight[sm].exists(key)) continue;
      if (inflight[sm][key].req.op != RVM_OP_FENCE || inflight[sm][key].malformed) continue;
      op = inflight[sm][key];
      break;
    end
    if (op == null) begin
      env.fail($sformatf("sm%0d fence_done for warp %0d, which has no accepted fence open", sm, w));
      return;
    end
    op.beats++;
    check_status(op, status);
    finish(op, now);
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
    if (op.req.op == RVM_OP_FENCE && !op.malformed)
      env.fail($sformatf("%s: accepted fence answered by a beat, not by fence_done", op.describe()));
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
    check_status(op, rvm_err_e'(rsp.status));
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

  function void check_status(rvm_tb_op op, rvm_err_e status);
    rvm_err_e want = op.expect_status;
    op.status = status;
    if (status == want) return;
    if (op.req.op == RVM_OP_FENCE && !op.malformed && status == RVM_ERR_WRITE &&
        op.req.sem != RVM_SEM_ACQUIRE && op.req.scope != RVM_SCOPE_WG &&
        (op.status_write_ok || ref_model.sticky_possible))
      return;
    env.fail($sformatf("%s: status %0d, expected %0d", op.describe(), status, want));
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
