const
  NSM: 2;
  NWARP: 2;
  NLINE: 2;
  NMSHR: 2;
  NWAIT: 2;
  NL2MSHR: 2;
  NL2WAIT: 3;
  RQCAP: 2;
  RSCAP: 6;
  NPC: 4;
  NREG: 2;
  NEPOCH: 4;
  MAXCOUNT: 3;

  -- protocol rules, 1 as specified, 0 for the faulty variant
  ACQ_WAITS_READS: 1;
  REL_WAITS_READS: 1;
  SYS_CLEAR_AFTER_ACKS: 1;
  SWEEP_CLOSES_MSHRS: 1;

  -- litmus programs
  T_MP_DEV: 0;
  T_SB_DEV: 1;
  T_MP_SYS: 2;
  T_SB_SYS: 3;
  T_MP_HOST: 4;
  T_LB_DEV: 5;
  NTEST: 6;

  -- line X lives in slice 0, line Y in slice 1
  X: 0;
  Y: 1;

type
  sm_t: 0..NSM-1;
  warp_t: 0..NWARP-1;
  line_t: 0..NLINE-1;
  mshr_t: 0..NMSHR-1;
  mshr_opt_t: 0..NMSHR;
  l2mshr_t: 0..NL2MSHR-1;
  l2mshr_opt_t: 0..NL2MSHR;
  val_t: 0..1;
  pc_t: 0..NPC-1;
  reg_t: 0..NREG-1;
  epoch_t: 0..NEPOCH-1;
  test_t: 0..NTEST-1;
  count_t: 0..MAXCOUNT;
  host_t: 0..2;

  op_t: enum { OP_LD, OP_ST, OP_FENCE, OP_END };
  scope_t: enum { WG, DEV, SYS };
  sem_t: enum { ACQ, REL, ACQREL };
  phase_t: enum { PH_NONE, PH_REL, PH_ACQ, PH_SYS };
  rq_kind_t: enum { RQ_RD, RQ_WR, RQ_SINV };
  rs_kind_t: enum { RS_FILL, RS_ACK, RS_SACK };
  l2state_t: enum { M_FREE, M_MEM, M_DATA };

  instr_t: record
    op: op_t;
    line: line_t;
    scope: scope_t;
    sem: sem_t;
    reg: reg_t;
  end;

  rq_t: record
    kind: rq_kind_t;
    mshr: mshr_t;
    sysrd: boolean;
    value: val_t;
    warp: warp_t;
  end;

  rs_t: record
    kind: rs_kind_t;
    mshr: mshr_t;
    value: val_t;
    warp: warp_t;
    slice: line_t;
  end;

  waiter_t: record
    warp: warp_t;
    reg: reg_t;
  end;

  l1_mshr_t: record
    busy: boolean;
    line: line_t;
    epoch: epoch_t;
    noinst: boolean;
    nwait: 0..NWAIT;
    wait: array[0..NWAIT-1] of waiter_t;
  end;

  l1_t: record
    valid: array[line_t] of boolean;
    data: array[line_t] of val_t;
    epoch: epoch_t;
    mshr: array[mshr_t] of l1_mshr_t;
    sys_busy: boolean;
    sys_ack: array[line_t] of boolean;
  end;

  warp_state_t: record
    pc: pc_t;
    phase: phase_t;
    reads: count_t;
    writes: count_t;
    reg: array[reg_t] of val_t;
  end;

  l2_waiter_t: record
    sm: sm_t;
    mshr: mshr_t;
  end;

  l2_mshr_t: record
    state: l2state_t;
    closed: boolean;
    merged: boolean;
    wdata: val_t;
    data: val_t;
    nwait: 0..NL2WAIT;
    wait: array[0..NL2WAIT-1] of l2_waiter_t;
  end;

  slice_t: record
    valid: boolean;
    data: val_t;
    mshr: array[l2mshr_t] of l2_mshr_t;
    sweep_req: array[sm_t] of boolean;
  end;

  rq_chan_t: record
    n: 0..RQCAP;
    slot: array[0..RQCAP-1] of rq_t;
  end;

  rs_chan_t: record
    n: 0..RSCAP;
    slot: array[0..RSCAP-1] of rs_t;
  end;

var
  test: test_t;
  mem: array[line_t] of val_t;
  host_pc: host_t;
  l1: array[sm_t] of l1_t;
  warp: array[sm_t] of array[warp_t] of warp_state_t;
  l2: array[line_t] of slice_t;
  rq: array[sm_t] of array[line_t] of rq_chan_t;
  rs: array[sm_t] of rs_chan_t;

-- test programs

function test_scope(t: test_t): scope_t;
begin
  if t = T_MP_SYS | t = T_SB_SYS | t = T_MP_HOST then
    return SYS;
  end;
  return DEV;
end;

function sysline(t: test_t): boolean;
begin
  return t = T_MP_SYS | t = T_SB_SYS | t = T_MP_HOST;
end;

function mk(op: op_t; line: line_t; scope: scope_t; sem: sem_t; reg: reg_t): instr_t;
var i: instr_t;
begin
  i.op := op;
  i.line := line;
  i.scope := scope;
  i.sem := sem;
  i.reg := reg;
  return i;
end;

function prog(t: test_t; m: sm_t; w: warp_t; pc: pc_t): instr_t;
var sc: scope_t;
begin
  sc := test_scope(t);
  switch t
  case T_MP_DEV, T_MP_SYS:
    if m = 0 & w = 0 then
      switch pc
      case 0: return mk(OP_ST, X, WG, ACQ, 0);
      case 1: return mk(OP_FENCE, X, sc, REL, 0);
      case 2: return mk(OP_ST, Y, WG, ACQ, 0);
      else
      end;
    elsif m = 1 & w = 0 then
      switch pc
      case 0: return mk(OP_LD, Y, sc, ACQ, 0);
      case 1: return mk(OP_FENCE, X, sc, ACQ, 0);
      case 2: return mk(OP_LD, X, WG, ACQ, 1);
      else
      end;
    elsif m = 1 & w = 1 & pc = 0 then
      -- unsynchronized reader that may refill the consumer L1
      return mk(OP_LD, X, WG, ACQ, 0);
    end;
  case T_SB_DEV, T_SB_SYS:
    if w = 0 then
      switch pc
      case 0: return mk(OP_ST, m, WG, ACQ, 0);
      case 1: return mk(OP_FENCE, X, sc, ACQREL, 0);
      case 2: return mk(OP_LD, 1 - m, WG, ACQ, 0);
      else
      end;
    end;
  case T_MP_HOST:
    if m = 0 & w = 0 then
      switch pc
      case 0: return mk(OP_LD, Y, SYS, ACQ, 0);
      case 1: return mk(OP_FENCE, X, SYS, ACQ, 0);
      case 2: return mk(OP_LD, X, WG, ACQ, 1);
      else
      end;
    elsif m = 0 & w = 1 then
      if pc = 0 then
        return mk(OP_LD, X, WG, ACQ, 0);
      end;
    end;
  case T_LB_DEV:
    if w = 0 then
      switch pc
      case 0: return mk(OP_LD, m, DEV, ACQ, 0);
      case 1: return mk(OP_FENCE, X, DEV, (m = 0) ? REL : ACQ, 0);
      case 2: return mk(OP_ST, 1 - m, WG, ACQ, 0);
      else
      end;
    end;
  else
  end;
  return mk(OP_END, X, WG, ACQ, 0);
end;

function cur(m: sm_t; w: warp_t): instr_t;
begin
  return prog(test, m, w, warp[m][w].pc);
end;

function cur_op(m: sm_t; w: warp_t): op_t;
var i: instr_t;
begin
  i := cur(m, w);
  return i.op;
end;

function cur_scope(m: sm_t; w: warp_t): scope_t;
var i: instr_t;
begin
  i := cur(m, w);
  return i.scope;
end;

function cur_sem(m: sm_t; w: warp_t): sem_t;
var i: instr_t;
begin
  i := cur(m, w);
  return i.sem;
end;

-- channels

procedure send_rq(m: sm_t; s: line_t; r: rq_t);
begin
  if rq[m][s].n = RQCAP then
    error "request sent without a credit";
  end;
  rq[m][s].slot[rq[m][s].n] := r;
  rq[m][s].n := rq[m][s].n + 1;
end;

procedure pop_rq(m: sm_t; s: line_t);
begin
  for i: 0..RQCAP-1 do
    if i + 1 < rq[m][s].n then
      rq[m][s].slot[i] := rq[m][s].slot[i + 1];
    end;
  end;
  undefine rq[m][s].slot[rq[m][s].n - 1];
  rq[m][s].n := rq[m][s].n - 1;
end;

procedure send_rs(m: sm_t; r: rs_t);
begin
  if rs[m].n = RSCAP then
    error "response without a reserved slot";
  end;
  rs[m].slot[rs[m].n] := r;
  rs[m].n := rs[m].n + 1;
end;

procedure take_rs(m: sm_t; j: 0..RSCAP-1);
begin
  for i: 0..RSCAP-1 do
    if i >= j & i + 1 < rs[m].n then
      rs[m].slot[i] := rs[m].slot[i + 1];
    end;
  end;
  undefine rs[m].slot[rs[m].n - 1];
  rs[m].n := rs[m].n - 1;
end;

procedure ack(m: sm_t; w: warp_t);
var r: rs_t;
begin
  undefine r;
  r.kind := RS_ACK;
  r.warp := w;
  send_rs(m, r);
end;

procedure sys_ack(m: sm_t; s: line_t);
var r: rs_t;
begin
  undefine r;
  r.kind := RS_SACK;
  r.slice := s;
  send_rs(m, r);
end;

-- L1

function mshr_open(m: sm_t; k: mshr_t): boolean;
begin
  if !l1[m].mshr[k].busy then
    return false;
  end;
  return !l1[m].mshr[k].noinst & l1[m].mshr[k].epoch = l1[m].epoch;
end;

function open_mshr(m: sm_t; line: line_t): mshr_opt_t;
begin
  for k: mshr_t do
    if mshr_open(m, k) then
      if l1[m].mshr[k].line = line then
        return k;
      end;
    end;
  end;
  return NMSHR;
end;

function free_mshr(m: sm_t): mshr_opt_t;
begin
  for k: mshr_t do
    if !l1[m].mshr[k].busy then
      return k;
    end;
  end;
  return NMSHR;
end;

procedure free_l1_mshr(m: sm_t; k: mshr_t);
begin
  undefine l1[m].mshr[k];
  l1[m].mshr[k].busy := false;
end;

procedure invalidate_l1(m: sm_t);
begin
  for a: line_t do
    l1[m].valid[a] := false;
    undefine l1[m].data[a];
  end;
  l1[m].epoch := (l1[m].epoch + 1) % NEPOCH;
end;

procedure complete_fence(m: sm_t; w: warp_t);
begin
  warp[m][w].phase := PH_NONE;
  warp[m][w].pc := warp[m][w].pc + 1;
end;

function can_issue(m: sm_t; w: warp_t): boolean;
var i: instr_t;
    k: mshr_opt_t;
begin
  if warp[m][w].phase != PH_NONE then
    return false;
  end;
  i := cur(m, w);
  switch i.op
  case OP_END:
    return false;
  case OP_FENCE:
    return true;
  case OP_ST:
    return rq[m][i.line].n < RQCAP;
  case OP_LD:
    if i.scope = WG then
      if l1[m].valid[i.line] then
        return true;
      end;
      k := open_mshr(m, i.line);
      if k != NMSHR then
        return l1[m].mshr[k].nwait < NWAIT;
      end;
    end;
    return free_mshr(m) != NMSHR & rq[m][i.line].n < RQCAP;
  else
  end;
  return false;
end;

-- L2

function l2_open(s: line_t; k: l2mshr_t): boolean;
begin
  if l2[s].mshr[k].state = M_FREE then
    return false;
  end;
  return !l2[s].mshr[k].closed;
end;

function l2_open_mshr(s: line_t): l2mshr_opt_t;
begin
  for k: l2mshr_t do
    if l2_open(s, k) then
      return k;
    end;
  end;
  return NL2MSHR;
end;

function l2_free_mshr(s: line_t): l2mshr_opt_t;
begin
  for k: l2mshr_t do
    if l2[s].mshr[k].state = M_FREE then
      return k;
    end;
  end;
  return NL2MSHR;
end;

function slice_can_take(s: line_t; m: sm_t): boolean;
var k: l2mshr_opt_t;
begin
  if rq[m][s].n = 0 then
    return false;
  end;
  if rq[m][s].slot[0].kind != RQ_RD then
    return true;
  end;
  if rq[m][s].slot[0].sysrd then
    return l2_free_mshr(s) != NL2MSHR;
  end;
  if l2[s].valid then
    return true;
  end;
  k := l2_open_mshr(s);
  if k != NL2MSHR then
    return l2[s].mshr[k].nwait < NL2WAIT;
  end;
  return l2_free_mshr(s) != NL2MSHR;
end;

function nothing_to_sweep(s: line_t): boolean;
begin
  if !sysline(test) then
    return true;
  end;
  if l2[s].valid then
    return false;
  end;
  if SWEEP_CLOSES_MSHRS = 0 then
    return true;
  end;
  return l2_open_mshr(s) = NL2MSHR;
end;

procedure l2_alloc(s: line_t; k: l2mshr_t; closed: boolean; m: sm_t; lm: mshr_t);
begin
  l2[s].mshr[k].state := M_MEM;
  l2[s].mshr[k].closed := closed;
  l2[s].mshr[k].merged := false;
  l2[s].mshr[k].nwait := 1;
  l2[s].mshr[k].wait[0].sm := m;
  l2[s].mshr[k].wait[0].mshr := lm;
end;

function quiescent(): boolean;
begin
  for m: sm_t do
    if l1[m].sys_busy | rs[m].n != 0 then
      return false;
    end;
    for w: warp_t do
      if cur_op(m, w) != OP_END | warp[m][w].phase != PH_NONE then
        return false;
      end;
      if warp[m][w].reads != 0 | warp[m][w].writes != 0 then
        return false;
      end;
    end;
    for k: mshr_t do
      if l1[m].mshr[k].busy then
        return false;
      end;
    end;
    for s: line_t do
      if rq[m][s].n != 0 | l2[s].sweep_req[m] then
        return false;
      end;
    end;
  end;
  for s: line_t do
    for k: l2mshr_t do
      if l2[s].mshr[k].state != M_FREE then
        return false;
      end;
    end;
  end;
  return host_pc = 2;
end;

function l2_view(a: line_t): val_t;
begin
  if l2[a].valid then
    return l2[a].data;
  end;
  return mem[a];
end;

-- initial states

ruleset t: test_t; warm: boolean do
  startstate "litmus"
  begin
    test := t;
    host_pc := (t = T_MP_HOST) ? 0 : 2;
    for a: line_t do
      mem[a] := 0;
      l2[a].valid := warm;
      if warm then
        l2[a].data := 0;
      else
        undefine l2[a].data;
      end;
      for k: l2mshr_t do
        undefine l2[a].mshr[k];
        l2[a].mshr[k].state := M_FREE;
      end;
      for m: sm_t do
        l2[a].sweep_req[m] := false;
      end;
    end;
    for m: sm_t do
      for a: line_t do
        l1[m].valid[a] := false;
        undefine l1[m].data[a];
        l1[m].sys_ack[a] := false;
        undefine rq[m][a].slot;
        rq[m][a].n := 0;
      end;
      l1[m].epoch := 0;
      l1[m].sys_busy := false;
      for k: mshr_t do
        free_l1_mshr(m, k);
      end;
      undefine rs[m].slot;
      rs[m].n := 0;
      for w: warp_t do
        warp[m][w].pc := 0;
        warp[m][w].phase := PH_NONE;
        warp[m][w].reads := 0;
        warp[m][w].writes := 0;
        undefine warp[m][w].reg;
      end;
    end;

    -- warm caches start with stale copies that an acquire must remove
    if warm then
      switch t
      case T_MP_DEV, T_MP_SYS:
        l1[1].valid[X] := true;
        l1[1].data[X] := 0;
      case T_SB_DEV, T_SB_SYS:
        l1[0].valid[Y] := true;
        l1[0].data[Y] := 0;
        l1[1].valid[X] := true;
        l1[1].data[X] := 0;
      case T_MP_HOST:
        l1[0].valid[X] := true;
        l1[0].data[X] := 0;
      else
      end;
    end;
  end;
end;

-- warp issue through the coalescer and the L1 pipeline

ruleset m: sm_t; w: warp_t do
  rule "issue"
    can_issue(m, w)
  ==>
  var i: instr_t;
      k: mshr_opt_t;
      r: rq_t;
  begin
    i := cur(m, w);
    switch i.op
    case OP_LD:
      if i.scope = WG & l1[m].valid[i.line] then
        warp[m][w].reg[i.reg] := l1[m].data[i.line];
      else
        if i.scope = WG then
          k := open_mshr(m, i.line);
        else
          k := NMSHR;
        end;
        if k != NMSHR then
          l1[m].mshr[k].wait[l1[m].mshr[k].nwait].warp := w;
          l1[m].mshr[k].wait[l1[m].mshr[k].nwait].reg := i.reg;
          l1[m].mshr[k].nwait := l1[m].mshr[k].nwait + 1;
        else
          k := free_mshr(m);
          l1[m].mshr[k].busy := true;
          l1[m].mshr[k].line := i.line;
          l1[m].mshr[k].epoch := l1[m].epoch;
          -- device and system loads bypass the L1, so their MSHR is born closed
          l1[m].mshr[k].noinst := i.scope != WG;
          l1[m].mshr[k].nwait := 1;
          l1[m].mshr[k].wait[0].warp := w;
          l1[m].mshr[k].wait[0].reg := i.reg;
          undefine r;
          r.kind := RQ_RD;
          r.mshr := k;
          r.sysrd := i.scope = SYS & sysline(test);
          send_rq(m, i.line, r);
        end;
        warp[m][w].reads := warp[m][w].reads + 1;
      end;
      warp[m][w].pc := warp[m][w].pc + 1;

    case OP_ST:
      if l1[m].valid[i.line] then
        l1[m].data[i.line] := 1;
      end;
      for j: mshr_t do
        if l1[m].mshr[j].busy then
          if l1[m].mshr[j].line = i.line then
            l1[m].mshr[j].noinst := true;
          end;
        end;
      end;
      undefine r;
      r.kind := RQ_WR;
      r.value := 1;
      r.warp := w;
      send_rq(m, i.line, r);
      warp[m][w].writes := warp[m][w].writes + 1;
      warp[m][w].pc := warp[m][w].pc + 1;

    case OP_FENCE:
      if i.scope = WG then
        warp[m][w].pc := warp[m][w].pc + 1;
      elsif i.sem = ACQ then
        warp[m][w].phase := PH_ACQ;
      else
        warp[m][w].phase := PH_REL;
      end;

    else
      error "issue of an ended program";
    end;
  end;

  rule "release point"
    warp[m][w].phase = PH_REL & warp[m][w].writes = 0
    & (REL_WAITS_READS = 0 | warp[m][w].reads = 0)
  ==>
  begin
    if cur_sem(m, w) = ACQREL then
      warp[m][w].phase := PH_ACQ;
    else
      complete_fence(m, w);
    end;
  end;

  rule "device acquire"
    warp[m][w].phase = PH_ACQ & cur_scope(m, w) = DEV
    & (ACQ_WAITS_READS = 0 | warp[m][w].reads = 0)
  ==>
  begin
    invalidate_l1(m);
    complete_fence(m, w);
  end;

  rule "system acquire start"
    warp[m][w].phase = PH_ACQ & cur_scope(m, w) = SYS
    & (ACQ_WAITS_READS = 0 | warp[m][w].reads = 0)
    & !l1[m].sys_busy
    & forall s: line_t do rq[m][s].n < RQCAP end
  ==>
  var r: rq_t;
  begin
    l1[m].sys_busy := true;
    for s: line_t do
      l1[m].sys_ack[s] := false;
      undefine r;
      r.kind := RQ_SINV;
      send_rq(m, s, r);
    end;
    if SYS_CLEAR_AFTER_ACKS = 0 then
      invalidate_l1(m);
    end;
    warp[m][w].phase := PH_SYS;
  end;

  rule "system acquire end"
    warp[m][w].phase = PH_SYS
    & forall s: line_t do l1[m].sys_ack[s] end
  ==>
  begin
    if SYS_CLEAR_AFTER_ACKS = 1 then
      invalidate_l1(m);
    end;
    l1[m].sys_busy := false;
    for s: line_t do
      l1[m].sys_ack[s] := false;
    end;
    complete_fence(m, w);
  end;
end;

-- L1 response ports, always sinkable

ruleset m: sm_t; j: 0..RSCAP-1 do
  rule "l1 response"
    j < rs[m].n
  ==>
  var r: rs_t;
      ww: warp_t;
  begin
    r := rs[m].slot[j];
    take_rs(m, j);
    switch r.kind
    case RS_FILL:
      if !l1[m].mshr[r.mshr].busy then
        error "fill for an idle L1 MSHR";
      end;
      if mshr_open(m, r.mshr) then
        l1[m].valid[l1[m].mshr[r.mshr].line] := true;
        l1[m].data[l1[m].mshr[r.mshr].line] := r.value;
      end;
      for q: 0..NWAIT-1 do
        if q < l1[m].mshr[r.mshr].nwait then
          ww := l1[m].mshr[r.mshr].wait[q].warp;
          warp[m][ww].reg[l1[m].mshr[r.mshr].wait[q].reg] := r.value;
          if warp[m][ww].reads = 0 then
            error "read counter underflow";
          end;
          warp[m][ww].reads := warp[m][ww].reads - 1;
        end;
      end;
      free_l1_mshr(m, r.mshr);
    case RS_ACK:
      if warp[m][r.warp].writes = 0 then
        error "write acknowledgment with no write outstanding";
      end;
      warp[m][r.warp].writes := warp[m][r.warp].writes - 1;
    case RS_SACK:
      if !l1[m].sys_busy then
        error "system-invalidate acknowledgment with no system acquire";
      end;
      if l1[m].sys_ack[r.slice] then
        error "second system-invalidate acknowledgment from a slice";
      end;
      l1[m].sys_ack[r.slice] := true;
    end;
  end;
end;

-- L2 slices

ruleset s: line_t; m: sm_t do
  rule "slice request"
    slice_can_take(s, m)
  ==>
  var r: rq_t;
      f: rs_t;
      k: l2mshr_opt_t;
  begin
    r := rq[m][s].slot[0];
    pop_rq(m, s);
    switch r.kind
    case RQ_RD:
      if r.sysrd then
        -- system-scope load of a system-shared line reads memory
        k := l2_free_mshr(s);
        l2_alloc(s, k, true, m, r.mshr);
      elsif l2[s].valid then
        undefine f;
        f.kind := RS_FILL;
        f.mshr := r.mshr;
        f.value := l2[s].data;
        send_rs(m, f);
      else
        k := l2_open_mshr(s);
        if k != NL2MSHR then
          l2[s].mshr[k].wait[l2[s].mshr[k].nwait].sm := m;
          l2[s].mshr[k].wait[l2[s].mshr[k].nwait].mshr := r.mshr;
          l2[s].mshr[k].nwait := l2[s].mshr[k].nwait + 1;
        else
          k := l2_free_mshr(s);
          l2_alloc(s, k, false, m, r.mshr);
        end;
      end;

    case RQ_WR:
      if sysline(test) then
        mem[s] := r.value;
      end;
      k := l2_open_mshr(s);
      if k != NL2MSHR then
        if l2[s].valid then
          error "open L2 MSHR for a resident line";
        end;
        l2[s].mshr[k].merged := true;
        l2[s].mshr[k].wdata := r.value;
      else
        l2[s].valid := true;
        l2[s].data := r.value;
      end;
      ack(m, r.warp);

    case RQ_SINV:
      if l2[s].sweep_req[m] then
        error "second system-invalidate from one L1";
      end;
      if nothing_to_sweep(s) then
        sys_ack(m, s);
      else
        l2[s].sweep_req[m] := true;
      end;
    end;
  end;
end;

ruleset s: line_t do
  rule "system sweep"
    exists m: sm_t do l2[s].sweep_req[m] end
  ==>
  begin
    if l2[s].valid then
      l2[s].valid := false;
      undefine l2[s].data;
    end;
    if SWEEP_CLOSES_MSHRS = 1 then
      for k: l2mshr_t do
        if l2[s].mshr[k].state != M_FREE then
          l2[s].mshr[k].closed := true;
        end;
      end;
    end;
    for m: sm_t do
      if l2[s].sweep_req[m] then
        l2[s].sweep_req[m] := false;
        sys_ack(m, s);
      end;
    end;
  end;
end;

ruleset s: line_t; k: l2mshr_t do
  rule "memory read"
    l2[s].mshr[k].state = M_MEM
  ==>
  begin
    l2[s].mshr[k].data := mem[s];
    l2[s].mshr[k].state := M_DATA;
  end;

  rule "l2 fill"
    l2[s].mshr[k].state = M_DATA
  ==>
  var v: val_t;
      f: rs_t;
  begin
    if l2[s].mshr[k].merged then
      v := l2[s].mshr[k].wdata;
    else
      v := l2[s].mshr[k].data;
    end;
    if !l2[s].mshr[k].closed then
      if l2[s].valid then
        error "L2 install over a resident line";
      end;
      l2[s].valid := true;
      l2[s].data := v;
    end;
    for q: 0..NL2WAIT-1 do
      if q < l2[s].mshr[k].nwait then
        undefine f;
        f.kind := RS_FILL;
        f.mshr := l2[s].mshr[k].wait[q].mshr;
        f.value := v;
        send_rs(l2[s].mshr[k].wait[q].sm, f);
      end;
    end;
    undefine l2[s].mshr[k];
    l2[s].mshr[k].state := M_FREE;
  end;
end;

-- host agent writes data, then flag, straight to memory

rule "host write"
  host_pc < 2
==>
begin
  mem[host_pc] := 1;
  host_pc := host_pc + 1;
end;

rule "litmus complete"
  quiescent()
==>
begin
end;

-- properties

invariant "message passing: flag seen, data not older than the release"
  (test = T_MP_DEV | test = T_MP_SYS)
  & !isundefined(warp[1][0].reg[0]) & !isundefined(warp[1][0].reg[1])
  -> !(warp[1][0].reg[0] = 1 & warp[1][0].reg[1] = 0);

invariant "message passing from the host at system scope"
  test = T_MP_HOST
  & !isundefined(warp[0][0].reg[0]) & !isundefined(warp[0][0].reg[1])
  -> !(warp[0][0].reg[0] = 1 & warp[0][0].reg[1] = 0);

invariant "store buffering: not both loads old"
  (test = T_SB_DEV | test = T_SB_SYS)
  & !isundefined(warp[0][0].reg[0]) & !isundefined(warp[1][0].reg[0])
  -> !(warp[0][0].reg[0] = 0 & warp[1][0].reg[0] = 0);

invariant "load buffering: no load sees a later store"
  test = T_LB_DEV
  & !isundefined(warp[0][0].reg[0]) & !isundefined(warp[1][0].reg[0])
  -> !(warp[0][0].reg[0] = 1 & warp[1][0].reg[0] = 1);

invariant "every store reaches its point of coherence"
  quiescent() & test != T_MP_HOST
  -> (l2_view(X) = 1 & l2_view(Y) = 1 & (sysline(test) -> mem[X] = 1 & mem[Y] = 1));

cover "message passing, new data after flag"
  (test = T_MP_DEV | test = T_MP_SYS | test = T_MP_HOST)
  & !isundefined(warp[test = T_MP_HOST ? 0 : 1][0].reg[0])
  & !isundefined(warp[test = T_MP_HOST ? 0 : 1][0].reg[1])
  & warp[test = T_MP_HOST ? 0 : 1][0].reg[0] = 1
  & warp[test = T_MP_HOST ? 0 : 1][0].reg[1] = 1;

cover "store buffering, both loads new"
  (test = T_SB_DEV | test = T_SB_SYS)
  & !isundefined(warp[0][0].reg[0]) & !isundefined(warp[1][0].reg[0])
  & warp[0][0].reg[0] = 1 & warp[1][0].reg[0] = 1;
