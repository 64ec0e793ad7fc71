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
