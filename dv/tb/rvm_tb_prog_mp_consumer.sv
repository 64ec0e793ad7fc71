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
