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
