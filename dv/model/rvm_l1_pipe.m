const
  NWARP: 2;
  NMSHR: 2;
  NWAIT: 2;
  OUTCAP: 2;
  NETCAP: 1;
  NRESP: 5;
  NEPOCH: 4;
  OPS_PER_WARP: 2;
  MAXV: 3;
  MAXCOUNT: 3;

  -- pipeline rules, 1 as specified, 0 for the faulty variant
  STORE_CLOSES_MSHR: 1;
  EPOCH_CHECK: 1;
  FORWARD_H: 1;
  FORWARD_C: 1;
  COUNT_AT_EMIT: 1;

  -- clock input choices
  IN_NONE: 0;
  IN_COALESCER: 1;
  IN_ACQUIRE: 2;
  IN_EVICT: 3;
  IN_INSTALL: 4;

type
  warp_t: 0..NWARP-1;
  mshr_t: 0..NMSHR-1;
  mshr_opt_t: 0..NMSHR;
  val_t: 0..MAXV;
  next_t: 0..MAXV+1;
  epoch_t: 0..NEPOCH-1;
  count_t: 0..MAXCOUNT;
  budget_t: 0..OPS_PER_WARP;
  input_t: 0..IN_INSTALL+NMSHR-1;

  op_t: enum { OP_NONE, OP_LD, OP_ST, OP_AT, OP_ACQ, OP_REL, OP_INV, OP_INST, OP_EVICT };
  fence_t: enum { F_NONE, F_REL, F_ACQ, F_ACQ_INV };
  net_kind_t: enum { N_RD, N_WR, N_AT };
  rsp_kind_t: enum { R_FILL, R_ACK, R_ATOM };

  stage_t: record
    op: op_t;
    warp: warp_t;
    mshr: mshr_t;
    snap: boolean;
    tag_snap: boolean;
    match: boolean;
    rd: array[warp_t] of 0..NWAIT;
  end;

  waiter_t: record
    warp: warp_t;
    floor: val_t;
  end;

  mshr_state_t: record
    busy: boolean;
    epoch: epoch_t;
    noinst: boolean;
    sealed: boolean;
    arrived: boolean;
    fill: val_t;
    nwait: 0..NWAIT;
    wait: array[0..NWAIT-1] of waiter_t;
  end;

  req_t: record
    kind: net_kind_t;
    warp: warp_t;
    mshr: mshr_t;
    value: val_t;
  end;

  rsp_t: record
    kind: rsp_kind_t;
    warp: warp_t;
    mshr: mshr_t;
    value: val_t;
  end;

  coal_t: record
    op: op_t;
    warp: warp_t;
  end;

var
  -- the one way of set 0: valid, whether it holds the modeled line, and that line's data. Another
  -- line of the set can take the way, so the tag compare can go stale.
  valid: boolean;
  tag: boolean;
  data: val_t;
  evicts_left: 0..1;
  epoch: epoch_t;
  mshr: array[mshr_t] of mshr_state_t;

  coal: coal_t;
  t_stage: stage_t;
  c_stage: stage_t;
  h_stage: stage_t;
  d_stage: stage_t;
  r_stage: stage_t;

  outq_n: 0..OUTCAP;
  outq: array[0..OUTCAP-1] of req_t;
  net_n: 0..NETCAP;
  net: array[0..NETCAP-1] of req_t;
  rsp_n: 0..NRESP;
  rsp: array[0..NRESP-1] of rsp_t;

  budget: array[warp_t] of budget_t;
  fence: array[warp_t] of fence_t;
  reads: array[warp_t] of count_t;
  writes: array[warp_t] of count_t;

  -- L2 copy, next value to write, oldest value a load may return
  l2v: val_t;
  next: next_t;
  floor: val_t;
  writes_left: 0..MAXV;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

function is_req(op: op_t): boolean;
begin
  return op = OP_LD | op = OP_ST | op = OP_AT;
end;

function in_th(op: op_t): 0..3;
var n: 0..3;
begin
  n := 0;
  if t_stage.op = op then n := n + 1; end;
  if c_stage.op = op then n := n + 1; end;
  if h_stage.op = op then n := n + 1; end;
  return n;
end;

function reqs_in_th(): 0..3;
var n: 0..3;
begin
  n := 0;
  if is_req(t_stage.op) then n := n + 1; end;
  if is_req(c_stage.op) then n := n + 1; end;
  if is_req(h_stage.op) then n := n + 1; end;
  return n;
end;

function free_mshrs(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for k: mshr_t do
    if !mshr[k].busy then n := n + 1; end;
  end;
  return n;
end;

function first_free(): mshr_opt_t;
begin
  for k: mshr_t do
    if !mshr[k].busy then return k; end;
  end;
  return NMSHR;
end;

function is_open(k: mshr_t): boolean;
begin
  if !mshr[k].busy then return false; end;
  if mshr[k].noinst then return false; end;
  return EPOCH_CHECK = 0 | mshr[k].epoch = epoch;
end;

-- a sealed MSHR has its last waiter and takes no more, but still installs
function open_mshr(): mshr_opt_t;
begin
  for k: mshr_t do
    if is_open(k) & !mshr[k].sealed then return k; end;
  end;
  return NMSHR;
end;

function install_in_pipe(k: mshr_t): boolean;
begin
  return (t_stage.op = OP_INST & t_stage.mshr = k)
       | (c_stage.op = OP_INST & c_stage.mshr = k)
       | (h_stage.op = OP_INST & h_stage.mshr = k);
end;

function writes_inside(w: warp_t): boolean;
begin
  if coal.op = OP_ST | coal.op = OP_AT then
    if coal.warp = w then return true; end;
  end;
  if (t_stage.op = OP_ST | t_stage.op = OP_AT) & t_stage.warp = w then return true; end;
  if (c_stage.op = OP_ST | c_stage.op = OP_AT) & c_stage.warp = w then return true; end;
  if (h_stage.op = OP_ST | h_stage.op = OP_AT) & h_stage.warp = w then return true; end;
  for i: 0..OUTCAP-1 do
    if i < outq_n then
      if outq[i].kind != N_RD & outq[i].warp = w then return true; end;
    end;
  end;
  for i: 0..NETCAP-1 do
    if i < net_n then
      if net[i].kind != N_RD & net[i].warp = w then return true; end;
    end;
  end;
  return false;
end;

function write_on_way(): boolean;
begin
  for i: 0..OUTCAP-1 do
    if i < outq_n then
      if outq[i].kind != N_RD then return true; end;
    end;
  end;
  for i: 0..NETCAP-1 do
    if i < net_n then
      if net[i].kind != N_RD then return true; end;
    end;
  end;
  return false;
end;

function can_enter(src: input_t): boolean;
begin
  switch src
  case IN_NONE:
    -- a bubble only while the pipeline holds work
    return t_stage.op != OP_NONE | c_stage.op != OP_NONE | h_stage.op != OP_NONE
         | d_stage.op != OP_NONE | r_stage.op != OP_NONE;
  case IN_COALESCER:
    if coal.op = OP_NONE then return false; end;
    if !is_req(coal.op) then return true; end;
    -- the coalescer emits only what H can finish without a stall
    if outq_n + reqs_in_th() >= OUTCAP then return false; end;
    if coal.op = OP_LD then
      return free_mshrs() > in_th(OP_LD);
    end;
    return true;
  case IN_ACQUIRE:
    return exists w: warp_t do fence[w] = F_ACQ & reads[w] = 0 end;
  case IN_EVICT:
    return evicts_left > 0;
  else
    return mshr[src - IN_INSTALL].busy & mshr[src - IN_INSTALL].arrived
         & !install_in_pipe(src - IN_INSTALL);
  end;
end;

procedure push_out(r: req_t);
begin
  if outq_n = OUTCAP then
    error "request output queue overflow";
  end;
  outq[outq_n] := r;
  outq_n := outq_n + 1;
end;

procedure push_rsp(r: rsp_t);
begin
  if rsp_n = NRESP then
    error "response without a reserved slot";
  end;
  rsp[rsp_n] := r;
  rsp_n := rsp_n + 1;
end;

procedure close_line();
begin
  if STORE_CLOSES_MSHR = 1 then
    for k: mshr_t do
      if mshr[k].busy then
        mshr[k].noinst := true;
      end;
    end;
  end;
end;

procedure do_h();
var hit: boolean;
    k: mshr_opt_t;
    r: req_t;
    v: val_t;
begin
  -- the valid bit is read in H, the tag compare was registered in C
  if is_req(h_stage.op) then
    if FORWARD_H = 1 then
      hit := valid & h_stage.match;
    else
      hit := h_stage.snap & h_stage.match;
    end;
  end;

  switch h_stage.op
  case OP_NONE:

  case OP_LD:
    if hit then
      if !tag then
        error "load hit a way that holds another line";
      end;
      if data < floor then
        error "load hit returned a value older than the L1 order allows";
      end;
      h_stage.rd[h_stage.warp] := 1;
    else
      k := open_mshr();
      if k != NMSHR & mshr[k].nwait < NWAIT then
        mshr[k].wait[mshr[k].nwait].warp := h_stage.warp;
        mshr[k].wait[mshr[k].nwait].floor := floor;
        mshr[k].nwait := mshr[k].nwait + 1;
      else
        if k != NMSHR then
          mshr[k].sealed := true;
        end;
        k := first_free();
        if k = NMSHR then
          error "load miss with no MSHR";
        end;
        mshr[k].busy := true;
        mshr[k].epoch := epoch;
        mshr[k].noinst := false;
        mshr[k].sealed := false;
        mshr[k].arrived := false;
        mshr[k].nwait := 1;
        mshr[k].wait[0].warp := h_stage.warp;
        mshr[k].wait[0].floor := floor;
        undefine r;
        r.kind := N_RD;
        r.mshr := k;
        push_out(r);
      end;
    end;

  case OP_ST, OP_AT:
    v := next;
    next := next + 1;
    floor := v;
    if h_stage.op = OP_ST then
      if hit then
        if !tag then
          error "store updated a way that holds another line";
        end;
        data := v;
      end;
    elsif hit then
      valid := false;
    end;
    close_line();
    undefine r;
    if h_stage.op = OP_ST then r.kind := N_WR; else r.kind := N_AT; end;
    r.warp := h_stage.warp;
    r.value := v;
    push_out(r);

  case OP_INV:
    valid := false;
    epoch := (epoch + 1) % NEPOCH;
    if l2v > floor then
      floor := l2v;
    end;
    for w: warp_t do
      if fence[w] = F_ACQ_INV then
        fence[w] := F_NONE;
      end;
    end;

  case OP_EVICT:
    valid := true;
    tag := false;

  case OP_INST:
    k := h_stage.mshr;
    if is_open(k) then
      valid := true;
      tag := true;
      data := mshr[k].fill;
    end;
    for q: 0..NWAIT-1 do
      if q < mshr[k].nwait then
        if mshr[k].fill < mshr[k].wait[q].floor then
          error "fill answered a waiter with a value older than the L1 order allows";
        end;
        h_stage.rd[mshr[k].wait[q].warp] := h_stage.rd[mshr[k].wait[q].warp] + 1;
      end;
    end;
    undefine mshr[k];
    mshr[k].busy := false;

  else
    error "unexpected operation in H";
  end;
end;

-- initial state

ruleset warm: boolean do
  startstate "reset"
  begin
    valid := warm;
    tag := true;
    data := 0;
    evicts_left := 1;
    epoch := 0;
    for k: mshr_t do
      undefine mshr[k];
      mshr[k].busy := false;
    end;
    undefine coal;
    coal.op := OP_NONE;
    clear_stage(t_stage);
    clear_stage(c_stage);
    clear_stage(h_stage);
    clear_stage(d_stage);
    clear_stage(r_stage);
    outq_n := 0;
    undefine outq;
    net_n := 0;
    undefine net;
    rsp_n := 0;
    undefine rsp;
    for w: warp_t do
      budget[w] := OPS_PER_WARP;
      fence[w] := F_NONE;
      reads[w] := 0;
      writes[w] := 0;
    end;
    l2v := 0;
    next := 1;
    floor := 0;
    writes_left := MAXV;
  end;
end;

-- warps hand one instruction at a time to the coalescer

ruleset w: warp_t; op: op_t do
  rule "warp issue"
    (op = OP_LD | op = OP_ST | op = OP_AT | op = OP_ACQ | op = OP_REL)
    & coal.op = OP_NONE & fence[w] = F_NONE & budget[w] > 0
    & ((op != OP_ST & op != OP_AT) | writes_left > 0)
  ==>
  begin
    if op = OP_ST | op = OP_AT then
      writes_left := writes_left - 1;
    end;
    coal.op := op;
    coal.warp := w;
    budget[w] := budget[w] - 1;
  end;
end;

-- one clock of the pipeline with the chosen T-stage input

ruleset src: input_t do
  rule "clock"
    can_enter(src)
  ==>
  var n: stage_t;
      w: warp_t;
  begin
    clear_stage(n);
    switch src
    case IN_NONE:

    case IN_COALESCER:
      w := coal.warp;
      switch coal.op
      case OP_LD:
        reads[w] := reads[w] + 1;
      case OP_ST:
        if COUNT_AT_EMIT = 1 then writes[w] := writes[w] + 1; end;
      case OP_AT:
        reads[w] := reads[w] + 1;
        if COUNT_AT_EMIT = 1 then writes[w] := writes[w] + 1; end;
      case OP_REL:
        fence[w] := F_REL;
      case OP_ACQ:
        fence[w] := F_ACQ;
      else
        error "unexpected coalescer entry";
      end;
      if is_req(coal.op) then
        n.op := coal.op;
        n.warp := w;
      end;
      undefine coal;
      coal.op := OP_NONE;

    case IN_EVICT:
      n.op := OP_EVICT;
      evicts_left := evicts_left - 1;

    case IN_ACQUIRE:
      n.op := OP_INV;
      for x: warp_t do
        if fence[x] = F_ACQ & reads[x] = 0 then
          fence[x] := F_ACQ_INV;
        end;
      end;

    else
      n.op := OP_INST;
      n.mshr := src - IN_INSTALL;
    end;

    -- T reads tags in the same cycle that H updates them
    if n.op != OP_NONE then
      n.snap := valid;
      if is_req(n.op) then
        n.tag_snap := tag;
      end;
      for x: warp_t do
        n.rd[x] := 0;
      end;
    end;

    do_h();

    -- C compares the tag with the writes of H up to this cycle forwarded
    if is_req(c_stage.op) then
      if FORWARD_C = 1 then
        c_stage.match := tag;
      else
        c_stage.match := c_stage.tag_snap;
      end;
    end;
    if c_stage.op != OP_NONE then
      undefine c_stage.tag_snap;
    end;

    -- R hands values back to the warps
    if r_stage.op != OP_NONE then
      for x: warp_t do
        if reads[x] < r_stage.rd[x] then
          error "read counter underflow";
        end;
        reads[x] := reads[x] - r_stage.rd[x];
      end;
    end;

    -- only returned values travel on through D and R
    r_stage := d_stage;
    clear_stage(d_stage);
    if h_stage.op = OP_LD | h_stage.op = OP_INST then
      if exists x: warp_t do h_stage.rd[x] > 0 end then
        d_stage.op := h_stage.op;
        d_stage.rd := h_stage.rd;
      end;
    end;
    h_stage := c_stage;
    c_stage := t_stage;
    t_stage := n;
  end;
end;

-- scope engine

ruleset w: warp_t do
  rule "release complete"
    fence[w] = F_REL & writes[w] = 0
  ==>
  begin
    if writes_inside(w) then
      error "release completed while a write of the warp is still inside the L1";
    end;
    fence[w] := F_NONE;
  end;
end;

-- request network with credits toward the slice

rule "network send"
  outq_n > 0 & net_n < NETCAP
==>
begin
  if COUNT_AT_EMIT = 0 & outq[0].kind != N_RD then
    writes[outq[0].warp] := writes[outq[0].warp] + 1;
  end;
  net[net_n] := outq[0];
  net_n := net_n + 1;
  for i: 0..OUTCAP-1 do
    if i + 1 < outq_n then
      outq[i] := outq[i + 1];
    end;
  end;
  undefine outq[outq_n - 1];
  outq_n := outq_n - 1;
end;

rule "slice serve"
  net_n > 0
==>
var r: rsp_t;
begin
  undefine r;
  switch net[0].kind
  case N_RD:
    r.kind := R_FILL;
    r.mshr := net[0].mshr;
    r.value := l2v;
  case N_WR:
    r.kind := R_ACK;
    r.warp := net[0].warp;
    if net[0].value < l2v then
      error "L2 write order broken";
    end;
    l2v := net[0].value;
  case N_AT:
    r.kind := R_ATOM;
    r.warp := net[0].warp;
    r.value := l2v;
    l2v := net[0].value;
  end;
  push_rsp(r);
  for i: 0..NETCAP-1 do
    if i + 1 < net_n then
      net[i] := net[i + 1];
    end;
  end;
  undefine net[net_n - 1];
  net_n := net_n - 1;
end;

-- another SM stores to the line at the L2, never racing a local write there
rule "remote store"
  writes_left > 0 & !write_on_way()
==>
begin
  writes_left := writes_left - 1;
  l2v := next;
  next := next + 1;
end;

-- responses arrive in any order and are always sunk

ruleset j: 0..NRESP-1 do
  rule "response"
    j < rsp_n
  ==>
  var r: rsp_t;
  begin
    r := rsp[j];
    for i: 0..NRESP-1 do
      if i >= j & i + 1 < rsp_n then
        rsp[i] := rsp[i + 1];
      end;
    end;
    undefine rsp[rsp_n - 1];
    rsp_n := rsp_n - 1;
    switch r.kind
    case R_FILL:
      if !mshr[r.mshr].busy | mshr[r.mshr].arrived then
        error "fill for an MSHR that does not expect one";
      end;
      mshr[r.mshr].arrived := true;
      mshr[r.mshr].fill := r.value;
    case R_ACK, R_ATOM:
      if writes[r.warp] = 0 then
        error "acknowledgment with no write outstanding";
      end;
      writes[r.warp] := writes[r.warp] - 1;
      if r.kind = R_ATOM then
        if reads[r.warp] = 0 then
          error "atomic return with no read outstanding";
        end;
        reads[r.warp] := reads[r.warp] - 1;
      end;
    end;
  end;
end;

rule "idle"
  coal.op = OP_NONE & t_stage.op = OP_NONE & c_stage.op = OP_NONE & h_stage.op = OP_NONE
  & d_stage.op = OP_NONE & r_stage.op = OP_NONE
  & outq_n = 0 & net_n = 0 & rsp_n = 0
  & forall k: mshr_t do !mshr[k].busy end
  & forall w: warp_t do fence[w] = F_NONE & reads[w] = 0 & writes[w] = 0 end
==>
begin
end;

invariant "valid line holds no value older than the L1 order"
  valid & tag -> data >= floor;

function fill_waits(closed_by_write: boolean): boolean;
begin
  for k: mshr_t do
    if mshr[k].busy then
      if mshr[k].arrived then
        if closed_by_write & mshr[k].noinst then return true; end;
        if !closed_by_write & mshr[k].epoch != epoch then return true; end;
      end;
    end;
  end;
  return false;
end;

function forwarded(): boolean;
begin
  if h_stage.op = OP_LD | h_stage.op = OP_ST | h_stage.op = OP_AT then
    return h_stage.snap != valid;
  end;
  return false;
end;

cover "fill arrives for an MSHR a write has closed"
  fill_waits(true);

cover "fill arrives for an MSHR of an older epoch"
  fill_waits(false);

cover "H uses a valid bit forwarded past the T snapshot"
  forwarded();

cover "a sealed MSHR and a newer one wait for one line"
  exists k: mshr_t do mshr[k].busy & mshr[k].sealed & is_open(k) end
  & exists k: mshr_t do is_open(k) & !mshr[k].sealed end;

cover "C compares with a tag written after its T read"
  c_stage.op = OP_LD & c_stage.tag_snap != tag;
