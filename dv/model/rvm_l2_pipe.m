const
  -- slice rules, 1 as specified, 0 for the faulty variant
  WBUF_CMD_FORWARD: 1;
  LOCK_IN_ORDER: 1;
  MERGE_IN_ORDER: 1;
  DED_WRITES_NOTHING: 1;
  KEEP_CORRECTION_LOCK: 1;
  CLEAN_WRITES_NOTHING: 1;
  VOID_KEEPS_HEAD: 1;
  WBUF_AWAITS_LINE: 1;
  AMO_ERROR_WRITES_NOTHING: 1;
  FILL_FAIL_ANSWERS_AMO: 1;

  NLINE: 2;
  NWAY: 2;
  NSEC: 2;
  NLOCK: 2;
  KEPT: 1;
  RQCAP: 2;
  NREQ: 3;
  NFLIP: 2;
  MAXV: 3;
  BAD: 4;
  SCRUB_WAY: 1;
  SCRUB_SEC: 0;

type
  line_t: 0..NLINE-1;
  way_t: 0..NWAY-1;
  way_opt_t: 0..NWAY;
  sec_t: 0..NSEC-1;
  lock_t: 0..NLOCK-1;
  lock_opt_t: 0..NLOCK;
  val_t: 0..BAD;
  err_t: 0..2;

  req_t: 0..NREQ-1;
  kind_t: enum { K_NONE, K_RD, K_WR, K_PW, K_AT, K_EV, K_CORR, K_LOCK, K_FILL, K_SCRUB };
  act_t: enum { A_NONE, A_WRITE, A_DED };
  scrub_t: enum { SC_READY, SC_BUSY, SC_WAIT, SC_DONE };

  pass_t: record
    kind: kind_t;
    line: line_t;
    sec: sec_t;
    way: way_t;
    val: val_t;
    expect: val_t;
    lock: lock_t;
    id: req_t;
    syn: boolean;
    voided: boolean;
    replay: boolean;
    ded: boolean;
    scrub: boolean;
    clean: boolean;
    failed: boolean;
  end;

  way_state_t: record
    line: line_t;
    valid: array[sec_t] of boolean;
    dirty: array[sec_t] of boolean;
    poison: array[sec_t] of boolean;
    terr: err_t;
    data: array[sec_t] of val_t;
    derr: array[sec_t] of err_t;
  end;

  mshr_state_t: record
    busy: boolean;
    line: line_t;
    way: way_t;
    need: array[sec_t] of boolean;
    wmask: array[sec_t] of boolean;
    wval: array[sec_t] of val_t;
    wpois: array[sec_t] of boolean;
    arrived: boolean;
    fill: array[sec_t] of val_t;
    fpois: array[sec_t] of boolean;
    issued: boolean;
  end;

  wbuf_t: record
    busy: boolean;
    line: line_t;
    mask: array[sec_t] of boolean;
    val: array[sec_t] of val_t;
    poison: array[sec_t] of boolean;
    awaiting: boolean;
    late: array[sec_t] of boolean;
  end;

  lock_state_t: record
    busy: boolean;
    corr: boolean;
    line: line_t;
    way: way_t;
    sec: sec_t;
    val: val_t;
    read: boolean;
    picked: boolean;
    poison: boolean;
    act: act_t;
    ded: boolean;
    clean: boolean;
  end;

  flags_t: array[line_t] of array[sec_t] of array[val_t] of boolean;

var
  ways: array[way_t] of way_state_t;
  mem: array[line_t] of array[sec_t] of val_t;
  mem_poison: array[line_t] of array[sec_t] of boolean;
  plru: way_t;
  plru_cmd_valid: boolean;
  plru_cmd: way_t;
  plru_new_valid: boolean;
  plru_new: way_t;

  mshr: mshr_state_t;
  wbuf: wbuf_t;
  wbuf_cmd: wbuf_t;
  locks: array[lock_t] of lock_state_t;
  rq_n: 0..RQCAP;
  rq: array[0..RQCAP-1] of pass_t;
  rq_issued: boolean;
  corr: pass_t;
  repair: boolean;

  inq: pass_t;
  t_stage: pass_t;
  u_stage: pass_t;
  d_stage: pass_t;

  scrub: scrub_t;
  scrub_way: way_t;
  scrub_sec: sec_t;
  scrub_open: boolean;

  -- newest write by arrival, newest acknowledged write, data that met an
  -- uncorrectable error, data dropped with an uncontained tag error
  last: array[line_t] of array[sec_t] of val_t;
  acked: array[line_t] of array[sec_t] of val_t;
  tainted: flags_t;
  uncontained: flags_t;
  next: val_t;
  decided: array[req_t] of boolean;
  reqs_left: 0..NREQ;
  flips_left: 0..NFLIP;

procedure clear_pass(var p: pass_t);
begin
  undefine p;
  p.kind := K_NONE;
end;

function live(w: way_t): boolean;
begin
  return exists s: sec_t do ways[w].valid[s] end;
end;

function find_way(l: line_t): way_opt_t;
begin
  for w: way_t do
    if live(w) then
      if ways[w].line = l then return w; end;
    end;
  end;
  return NWAY;
end;

function hit(l: line_t; s: sec_t): boolean;
var w: way_opt_t;
begin
  w := find_way(l);
  if w = NWAY then return false; end;
  return ways[w].valid[s];
end;

procedure clear_sector(w: way_t; s: sec_t);
begin
  ways[w].valid[s] := false;
  ways[w].dirty[s] := false;
  ways[w].poison[s] := false;
  undefine ways[w].data[s];
  undefine ways[w].derr[s];
  if scrub_open & scrub_way = w & scrub_sec = s then
    scrub_open := false;
  end;
end;

procedure tidy_way(w: way_t);
begin
  if !live(w) then
    undefine ways[w].line;
    ways[w].terr := 0;
  end;
end;

procedure write_sector(w: way_t; s: sec_t; v: val_t);
begin
  ways[w].valid[s] := true;
  ways[w].data[s] := v;
  ways[w].derr[s] := 0;
  if scrub_open & scrub_way = w & scrub_sec = s then
    scrub_open := false;
  end;
end;

-- line order

-- the head's replay is older than every other entry of the queue
function rq_has(l: line_t; p: pass_t): boolean;
begin
  if p.replay then return false; end;
  for i: 0..RQCAP-1 do
    if i < rq_n then
      if rq[i].line = l then return true; end;
    end;
  end;
  return false;
end;

function mshr_has(l: line_t): boolean;
begin
  return mshr.busy & mshr.line = l;
end;

function lock_on(l: line_t; s: sec_t): lock_opt_t;
begin
  for k: lock_t do
    if locks[k].busy & locks[k].line = l & locks[k].sec = s then return k; end;
  end;
  return NLOCK;
end;

function line_locked(l: line_t): boolean;
begin
  return exists k: lock_t do locks[k].busy & locks[k].line = l end;
end;

function way_locked(w: way_t): boolean;
begin
  return exists k: lock_t do locks[k].busy & locks[k].way = w end;
end;

function older_waits(p: pass_t): boolean;
begin
  if rq_has(p.line, p) | mshr_has(p.line) then return true; end;
  return LOCK_IN_ORDER = 1 & line_locked(p.line);
end;

function free_lock(for_corr: boolean): lock_opt_t;
begin
  if for_corr & !locks[KEPT].busy then return KEPT; end;
  for k: lock_t do
    if !locks[k].busy then
      if for_corr | KEEP_CORRECTION_LOCK = 0 | k != KEPT then return k; end;
    end;
  end;
  return NLOCK;
end;

-- write-back buffer as the update stage sees it

function wbuf_cmd_seen(): boolean;
begin
  return WBUF_CMD_FORWARD = 1 & wbuf_cmd.busy;
end;

function wbuf_free(): boolean;
begin
  return !wbuf.busy & !wbuf_cmd_seen();
end;

function in_eviction(l: line_t): boolean;
begin
  return wbuf_cmd_seen() & wbuf_cmd.line = l;
end;

function plru_seen(): way_t;
begin
  if plru_cmd_valid then return plru_cmd; end;
  return plru;
end;

function is_request(k: kind_t): boolean;
begin
  return k = K_RD | k = K_WR | k = K_PW | k = K_AT | k = K_EV;
end;

function can_replay(k: kind_t): boolean;
begin
  return is_request(k) | k = K_CORR;
end;

function pushes_ahead(): 0..2;
var n: 0..2;
begin
  n := 0;
  if can_replay(t_stage.kind) & !t_stage.replay then n := n + 1; end;
  if can_replay(u_stage.kind) & !u_stage.replay then n := n + 1; end;
  return n;
end;

function pipe_busy(): boolean;
begin
  return t_stage.kind != K_NONE | u_stage.kind != K_NONE | d_stage.kind != K_NONE;
end;

-- the newest copy of a sector in the order a later access looks for it
function lookup(l: line_t; s: sec_t): val_t;
var k: lock_opt_t;
    w: way_opt_t;
begin
  k := lock_on(l, s);
  if k != NLOCK then
    if !locks[k].corr then return locks[k].val; end;
  end;
  w := find_way(l);
  if w != NWAY then
    if ways[w].valid[s] then return ways[w].data[s]; end;
  end;
  if mshr.busy & mshr.line = l then
    if mshr.wmask[s] then return mshr.wval[s]; end;
  end;
  if wbuf_cmd.busy & wbuf_cmd.line = l then
    if wbuf_cmd.mask[s] then return wbuf_cmd.val[s]; end;
  end;
  if wbuf.busy & wbuf.line = l then
    if wbuf.mask[s] then return wbuf.val[s]; end;
  end;
  return mem[l][s];
end;

-- the poison of that copy, counting poison that is on its way to a buffer entry
function found_poisoned(l: line_t; s: sec_t): boolean;
var k: lock_opt_t;
    w: way_opt_t;
begin
  k := lock_on(l, s);
  if k != NLOCK then
    if !locks[k].corr then return locks[k].poison; end;
  end;
  w := find_way(l);
  if w != NWAY then
    if ways[w].valid[s] then return ways[w].poison[s] | ways[w].derr[s] = 2; end;
  end;
  if mshr.busy & mshr.line = l then
    if mshr.wmask[s] then return mshr.wpois[s]; end;
  end;
  if wbuf_cmd.busy & wbuf_cmd.line = l then
    if wbuf_cmd.mask[s] then return wbuf_cmd.poison[s] | wbuf_cmd.late[s]; end;
  end;
  if wbuf.busy & wbuf.line = l then
    if wbuf.mask[s] then
      if wbuf.poison[s] then return true; end;
      return wbuf.awaiting & wbuf.late[s];
    end;
  end;
  return mem_poison[l][s];
end;

procedure pop_replay();
begin
  for i: 0..RQCAP-2 do
    if i + 1 < rq_n then rq[i] := rq[i + 1]; end;
  end;
  clear_pass(rq[rq_n - 1]);
  rq_n := rq_n - 1;
  rq_issued := false;
end;

procedure replay(var p: pass_t);
begin
  if p.replay then
    rq_issued := false;
  else
    if rq_n = RQCAP then
      error "replay queue overflow";
    end;
    rq[rq_n] := p;
    rq[rq_n].syn := false;
    rq[rq_n].replay := true;
    rq[rq_n].failed := false;
    undefine rq[rq_n].way;
    undefine rq[rq_n].lock;
    rq_n := rq_n + 1;
  end;
  clear_pass(p);
end;

-- a request waiting for its line, older than request p
function older(q: pass_t; p: pass_t): boolean;
begin
  if !is_request(q.kind) then return false; end;
  return q.id < p.id & q.line = p.line;
end;

function older_pending(p: pass_t): boolean;
begin
  if older(inq, p) | older(t_stage, p) | older(u_stage, p) then return true; end;
  for i: 0..RQCAP-1 do
    if i < rq_n then
      if older(rq[i], p) then return true; end;
    end;
  end;
  return false;
end;

-- the pass leaves the update stage decided, and a replay leaves the queue
procedure commit(var p: pass_t);
begin
  if is_request(p.kind) then
    if decided[p.id] then
      error "a request was decided twice";
    end;
    if older_pending(p) then
      error "a request passed an older request to its line";
    end;
    decided[p.id] := true;
    if p.voided then
      cover "a pass is decided again on corrected tag bits" true;
    end;
  end;
  if p.replay then pop_replay(); end;
end;

-- a voided pass comes back through its source
procedure void_pass(var p: pass_t);
begin
  switch p.kind
  case K_LOCK:
    cover "a voided lock pass is offered again" true;
    locks[p.lock].picked := false;
    clear_pass(p);
  case K_FILL:
    cover "a voided install is retried" true;
    mshr.issued := false;
    clear_pass(p);
  case K_SCRUB:
    cover "a voided scrub read is issued again" true;
    scrub := SC_READY;
    clear_pass(p);
  else
    if p.replay then
      if VOID_KEEPS_HEAD = 1 then
        cover "a voided replay stays at the head of the queue" true;
        rq[0].voided := true;
      else
        p.replay := false;
      end;
    else
      cover "a voided request enters the replay queue" true;
    end;
    p.voided := true;
    replay(p);
  end;
end;

procedure scrub_retry();
begin
  if KEEP_CORRECTION_LOCK = 1 then
    scrub := SC_READY;
  else
    scrub := SC_DONE;
  end;
end;

procedure mark_clean(var q: pass_t; l: line_t; s: sec_t);
begin
  if q.kind = K_CORR & q.line = l & q.sec = s then
    cover "a correction on its way takes the clean mark of an atomic" true;
    q.clean := true;
  end;
end;

procedure start_correction(l: line_t; s: sec_t; ded: boolean; from_scrub: boolean;
                           clean: boolean);
begin
  -- a correction of the sector that is already under way takes the mark of
  -- an atomic that left the sector unwritten. No lock of the sector can be
  -- held here, because the atomic waited for every lock of its line.
  if clean then
    for i: 0..RQCAP-1 do
      if i < rq_n then mark_clean(rq[i], l, s); end;
    end;
    mark_clean(t_stage, l, s);
    mark_clean(u_stage, l, s);
    mark_clean(corr, l, s);
  end;
  if corr.kind = K_NONE then
    corr.kind := K_CORR;
    corr.line := l;
    corr.sec := s;
    corr.ded := ded;
    corr.scrub := from_scrub;
    corr.clean := clean;
    corr.syn := false;
    corr.voided := false;
    corr.replay := false;
    if from_scrub then scrub := SC_WAIT; end;
  else
    -- its record is logged and the next read finds the error again
    if from_scrub then scrub_retry(); end;
  end;
end;

-- miss handling

function alloc_way(l: line_t): way_opt_t;
var w: way_opt_t;
begin
  w := find_way(l);
  if w != NWAY then return w; end;
  if !live(plru_seen()) & !way_locked(plru_seen()) then return plru_seen(); end;
  for x: way_t do
    if !live(x) & !way_locked(x) then return x; end;
  end;
  return NWAY;
end;

-- true when the miss is placed in the MSHR
function miss(p: pass_t): boolean;
var w: way_opt_t;
begin
  if mshr.busy then return false; end;
  if in_eviction(p.line) then
    cover "a miss sees the eviction registered by the pass ahead" true;
    return false;
  end;
  if WBUF_AWAITS_LINE = 1 & wbuf.busy & wbuf.awaiting & wbuf.line = p.line then
    cover "a miss waits for the line of an applied eviction" true;
    return false;
  end;
  w := alloc_way(p.line);
  if w = NWAY then return false; end;
  mshr.busy := true;
  mshr.line := p.line;
  mshr.way := w;
  mshr.arrived := false;
  mshr.issued := false;
  for s: sec_t do
    mshr.need[s] := false;
    mshr.wmask[s] := false;
    mshr.wpois[s] := false;
  end;
  if wbuf.busy & wbuf.line = p.line then
    for s: sec_t do
      if wbuf.mask[s] then
        mshr.wmask[s] := true;
        mshr.wval[s] := wbuf.val[s];
        mshr.wpois[s] := wbuf.poison[s];
      end;
    end;
  end;
  if p.kind = K_WR then
    mshr.wmask[p.sec] := true;
    mshr.wval[p.sec] := p.val;
    mshr.wpois[p.sec] := false;
  else
    mshr.need[p.sec] := !mshr.wmask[p.sec];
    if p.kind = K_PW then
      if mshr.wpois[p.sec] then
        tainted[p.line][p.sec][p.val] := true;
      end;
      mshr.wmask[p.sec] := true;
      mshr.wval[p.sec] := p.val;
    end;
  end;
  return true;
end;

procedure plru_touch(w: way_t);
begin
  plru_new_valid := true;
  plru_new := 1 - w;
end;

-- registered commands land at the end of the cycle after their decision
procedure apply_commands(var cmd: wbuf_t);
begin
  -- the result stage writes the evicted line, with the poison of its read,
  -- one cycle after the command was applied
  if wbuf.busy & wbuf.awaiting then
    for s: sec_t do
      if wbuf.mask[s] then
        wbuf.poison[s] := wbuf.poison[s] | wbuf.late[s];
      end;
    end;
    wbuf.awaiting := false;
    undefine wbuf.late;
  end;
  if wbuf_cmd.busy then
    wbuf := wbuf_cmd;
  end;
  wbuf_cmd := cmd;
  if plru_cmd_valid then
    plru := plru_cmd;
  end;
  plru_cmd_valid := plru_new_valid;
  if plru_new_valid then
    plru_cmd := plru_new;
  else
    undefine plru_cmd;
  end;
  plru_new_valid := false;
  undefine plru_new;
end;

-- answers

procedure check_read(l: line_t; s: sec_t; e: val_t; v: val_t; failed: boolean);
begin
  if uncontained[l][s][e] then return; end;
  if failed then
    if !tainted[l][s][e] then
      error "error response for data that met no uncorrectable error";
    end;
  elsif v != e then
    error "read returned a value other than the latest write ordered before it";
  end;
end;

-- an atomic answered with an error leaves its sector as it was, so the
-- requests behind it expect the value from before it
procedure not_performed(p: pass_t);
begin
  if last[p.line][p.sec] = p.val then
    last[p.line][p.sec] := p.expect;
  end;
  if (t_stage.kind = K_RD | t_stage.kind = K_AT) & t_stage.line = p.line & t_stage.sec = p.sec then
    if t_stage.expect = p.val then t_stage.expect := p.expect; end;
  end;
  if (u_stage.kind = K_RD | u_stage.kind = K_AT) & u_stage.line = p.line & u_stage.sec = p.sec then
    if u_stage.expect = p.val then u_stage.expect := p.expect; end;
  end;
  for i: 0..RQCAP-1 do
    if i < rq_n then
      if (rq[i].kind = K_RD | rq[i].kind = K_AT) & rq[i].line = p.line & rq[i].sec = p.sec then
        if rq[i].expect = p.val then rq[i].expect := p.expect; end;
      end;
    end;
  end;
end;

-- update stage

-- the tag write of a voided pass carries the corrected set
procedure correct_set();
begin
  for w: way_t do
    if live(w) then
      if ways[w].terr = 2 then
        for s: sec_t do
          if ways[w].valid[s] then
            if ways[w].dirty[s] then
              uncontained[ways[w].line][s][ways[w].data[s]] := true;
            end;
            clear_sector(w, s);
          end;
        end;
        tidy_way(w);
      elsif ways[w].terr = 1 then
        ways[w].terr := 0;
      end;
    end;
  end;
end;

procedure do_u(var p: pass_t; var cmd: wbuf_t);
var w: way_opt_t;
    k: lock_opt_t;
    m: boolean;
begin
  if p.kind = K_NONE then return; end;
  if p.syn then
    correct_set();
    repair := true;
    if t_stage.kind != K_NONE then
      cover "the pass behind a voided pass takes the corrected set" true;
    end;
    void_pass(p);
    return;
  end;
  switch p.kind

  case K_RD, K_AT:
    if older_waits(p) | (p.kind = K_RD & line_locked(p.line)) then
      replay(p);
      return;
    end;
    if p.kind = K_AT & p.replay & rq[0].failed & !hit(p.line, p.sec) then
      cover "an atomic finds the fill of its sector failed" true;
    end;
    if hit(p.line, p.sec) then
      p.way := find_way(p.line);
      plru_touch(p.way);
      commit(p);
    elsif p.replay & rq[0].failed & (p.kind = K_RD | FILL_FAIL_ANSWERS_AMO = 1) then
      -- a read stands for a waiter of the failed miss, and an atomic is
      -- answered by a response job without being performed
      if p.kind = K_AT then
        not_performed(p);
      end;
      check_read(p.line, p.sec, p.expect, p.expect, true);
      commit(p);
      clear_pass(p);
    else
      m := miss(p);
      replay(p);
    end;

  case K_WR:
    if older_waits(p) | lock_on(p.line, p.sec) != NLOCK then
      replay(p);
      return;
    end;
    w := find_way(p.line);
    if w != NWAY then
      p.way := w;
      plru_touch(w);
      commit(p);
    elsif miss(p) then
      acked[p.line][p.sec] := p.val;
      commit(p);
      clear_pass(p);
    else
      replay(p);
    end;

  case K_PW:
    k := lock_on(p.line, p.sec);
    if k != NLOCK then
      if !locks[k].corr & !locks[k].picked & !mshr_has(p.line)
         & (MERGE_IN_ORDER = 0 | !rq_has(p.line, p)) then
        cover "a partial write merges into a lock" true;
        locks[k].val := p.val;
        if locks[k].poison then
          tainted[p.line][p.sec][p.val] := true;
        end;
        acked[p.line][p.sec] := p.val;
        commit(p);
        clear_pass(p);
      else
        replay(p);
      end;
      return;
    end;
    if rq_has(p.line, p) | mshr_has(p.line) then
      replay(p);
      return;
    end;
    if hit(p.line, p.sec) then
      k := free_lock(false);
      if k = NLOCK then
        replay(p);
        return;
      end;
      w := find_way(p.line);
      locks[k].busy := true;
      locks[k].corr := false;
      locks[k].line := p.line;
      locks[k].way := w;
      locks[k].sec := p.sec;
      locks[k].val := p.val;
      locks[k].read := false;
      locks[k].picked := false;
      locks[k].poison := false;
      acked[p.line][p.sec] := p.val;
      p.way := w;
      p.lock := k;
      plru_touch(w);
      commit(p);
    elsif line_locked(p.line) then
      replay(p);
    elsif miss(p) then
      acked[p.line][p.sec] := p.val;
      commit(p);
      clear_pass(p);
    else
      replay(p);
    end;

  case K_EV:
    w := find_way(p.line);
    if older_waits(p) | (w != NWAY & way_locked(w)) then
      replay(p);
      return;
    end;
    if w != NWAY then
      if exists s: sec_t do ways[w].valid[s] & ways[w].dirty[s] end then
        if !wbuf_free() then
          if !wbuf.busy then
            cover "an eviction counts the entry registered by the pass ahead" true;
          end;
          replay(p);
          return;
        end;
        cmd.busy := true;
        cmd.line := p.line;
        cmd.awaiting := true;
        for s: sec_t do
          cmd.mask[s] := ways[w].valid[s] & ways[w].dirty[s];
          if cmd.mask[s] then
            -- a double-bit word is read as garbage, and its poison comes
            -- with the line write
            cmd.poison[s] := ways[w].poison[s];
            cmd.late[s] := ways[w].derr[s] = 2;
            if cmd.late[s] then
              cmd.val[s] := BAD;
            else
              cmd.val[s] := ways[w].data[s];
            end;
          end;
        end;
      end;
      for s: sec_t do
        if ways[w].valid[s] then clear_sector(w, s); end;
      end;
      tidy_way(w);
    end;
    commit(p);
    clear_pass(p);

  case K_CORR:
    k := lock_on(p.line, p.sec);
    if k != NLOCK then
      -- an empty mask adds nothing to a lock that will rewrite the sector
      if !locks[k].picked & (!locks[k].corr | !locks[k].read)
         & !mshr_has(p.line) & !rq_has(p.line, p) then
        if p.clean & locks[k].corr then locks[k].clean := true; end;
        if p.scrub then scrub := SC_DONE; end;
        commit(p);
        clear_pass(p);
      else
        replay(p);
      end;
      return;
    end;
    if rq_has(p.line, p) | mshr_has(p.line) then
      replay(p);
      return;
    end;
    if !hit(p.line, p.sec) then
      if p.scrub then scrub := SC_DONE; end;
      commit(p);
      clear_pass(p);
      return;
    end;
    k := free_lock(true);
    if k = NLOCK then
      cover "a correction is dropped for lack of a lock" true;
      if p.scrub then scrub_retry(); end;
      commit(p);
      clear_pass(p);
      return;
    end;
    w := find_way(p.line);
    locks[k].busy := true;
    locks[k].corr := true;
    locks[k].line := p.line;
    locks[k].way := w;
    locks[k].sec := p.sec;
    locks[k].read := false;
    locks[k].picked := false;
    locks[k].poison := false;
    locks[k].ded := p.ded;
    locks[k].clean := p.clean;
    p.way := w;
    p.lock := k;
    if p.scrub then scrub := SC_DONE; end;
    commit(p);

  case K_SCRUB:
    if way_locked(p.way) then
      scrub := SC_READY;
      clear_pass(p);
    end;

  case K_LOCK:

  case K_FILL:
    w := mshr.way;
    if live(w) & ways[w].line != mshr.line then
      error "install into a way that holds another line";
    end;
    if !live(w) then
      ways[w].line := mshr.line;
    end;
    for s: sec_t do
      if !ways[w].valid[s] then
        if mshr.wmask[s] then
          write_sector(w, s, mshr.wval[s]);
          ways[w].dirty[s] := true;
          ways[w].poison[s] := mshr.wpois[s];
          if mshr.need[s] then
            if mshr.fpois[s] then
              ways[w].poison[s] := true;
              tainted[mshr.line][s][mshr.wval[s]] := true;
            end;
          end;
        elsif mshr.need[s] & !mshr.fpois[s] then
          write_sector(w, s, mshr.fill[s]);
          ways[w].dirty[s] := false;
          ways[w].poison[s] := false;
        end;
      end;
    end;
    if !live(w) then
      cover "an install whose every fill failed leaves the way empty" true;
      tidy_way(w);
    end;
    plru_touch(w);
    undefine mshr;
    mshr.busy := false;
    clear_pass(p);

  else
    error "unexpected pass in the update stage";
  end;
end;

-- data stage

procedure do_d(var p: pass_t);
var w: way_t;
    s: sec_t;
    k: lock_t;
    failed: boolean;
    clean: boolean;
    fresh: boolean;
begin
  if p.kind = K_NONE then return; end;
  if p.kind != K_LOCK then
    w := p.way;
    s := p.sec;
  end;
  switch p.kind

  case K_RD:
    failed := ways[w].poison[s] | ways[w].derr[s] = 2;
    check_read(p.line, s, p.expect, ways[w].data[s], failed);
    if ways[w].derr[s] = 1 then
      start_correction(p.line, s, false, false, false);
    elsif ways[w].derr[s] = 2 & !ways[w].poison[s] then
      start_correction(p.line, s, true, false, false);
    end;

  case K_WR:
    write_sector(w, s, p.val);
    ways[w].dirty[s] := true;
    ways[w].poison[s] := false;
    acked[p.line][s] := p.val;

  case K_AT:
    failed := ways[w].poison[s] | ways[w].derr[s] = 2;
    check_read(p.line, s, p.expect, ways[w].data[s], failed);
    if !failed then
      write_sector(w, s, p.val);
      ways[w].dirty[s] := true;
      acked[p.line][s] := p.val;
    else
      -- the update stage has marked the sector dirty already, so its
      -- correction carries the dirty bit from before
      clean := !ways[w].dirty[s];
      fresh := ways[w].derr[s] = 2 & !ways[w].poison[s];
      ways[w].dirty[s] := true;
      not_performed(p);
      if AMO_ERROR_WRITES_NOTHING = 1 then
        cover "an atomic that met an uncorrectable error leaves its sector unwritten" true;
      else
        write_sector(w, s, BAD);
      end;
      if fresh then
        start_correction(p.line, s, true, false, clean);
      end;
    end;

  case K_PW:
    k := p.lock;
    if ways[w].poison[s] | ways[w].derr[s] = 2 then
      locks[k].poison := true;
      tainted[p.line][s][locks[k].val] := true;
    end;
    locks[k].read := true;

  case K_CORR:
    k := p.lock;
    if !(live(w) & ways[w].line = p.line & ways[w].valid[s]) then
      locks[k].act := A_NONE;
    elsif ways[w].derr[s] = 1 then
      locks[k].act := A_WRITE;
      locks[k].val := ways[w].data[s];
    elsif ways[w].derr[s] = 2 then
      if DED_WRITES_NOTHING = 1 then
        locks[k].act := A_DED;
      else
        locks[k].act := A_WRITE;
        locks[k].val := BAD;
      end;
    elsif CLEAN_WRITES_NOTHING = 1 then
      cover "a correction finds no error left" true;
      locks[k].act := A_NONE;
    elsif locks[k].ded then
      locks[k].act := A_DED;
    else
      locks[k].act := A_WRITE;
      locks[k].val := ways[w].data[s];
    end;
    locks[k].read := true;

  case K_SCRUB:
    if !ways[w].valid[s] then
      scrub := SC_DONE;
    elsif ways[w].derr[s] = 1 | (ways[w].derr[s] = 2 & !ways[w].poison[s]) then
      if ways[w].derr[s] = 1 then scrub_open := true; end;
      start_correction(ways[w].line, s, ways[w].derr[s] = 2, true, false);
    else
      scrub := SC_DONE;
    end;

  case K_LOCK:
    k := p.lock;
    w := locks[k].way;
    s := locks[k].sec;
    if !locks[k].corr then
      -- an entry dropped by a tag error is rebuilt around the locked sector
      if live(w) & ways[w].line != locks[k].line then
        error "lock pass found its way holding another line";
      end;
      if !live(w) then
        ways[w].line := locks[k].line;
        ways[w].terr := 0;
      end;
      write_sector(w, s, locks[k].val);
      ways[w].dirty[s] := true;
      ways[w].poison[s] := ways[w].poison[s] | locks[k].poison;
    elsif live(w) & ways[w].line = locks[k].line & ways[w].valid[s] then
      switch locks[k].act
      case A_WRITE:
        if locks[k].val < ways[w].data[s] then
          error "correction wrote a value older than the sector holds";
        end;
        write_sector(w, s, locks[k].val);
      case A_DED:
        if ways[w].dirty[s] & !locks[k].clean then
          ways[w].poison[s] := true;
        else
          clear_sector(w, s);
          tidy_way(w);
        end;
      case A_NONE:
      end;
    end;
    undefine locks[k];
    locks[k].busy := false;

  else
    error "unexpected pass in the data stage";
  end;
  clear_pass(p);
end;

-- reset: both lines resident

startstate "reset"
begin
  for w: way_t do
    ways[w].line := w;
    ways[w].terr := 0;
    for s: sec_t do
      ways[w].valid[s] := true;
      ways[w].dirty[s] := false;
      ways[w].poison[s] := false;
      ways[w].data[s] := 0;
      ways[w].derr[s] := 0;
    end;
  end;
  for l: line_t do
    for s: sec_t do
      mem[l][s] := 0;
      mem_poison[l][s] := false;
      last[l][s] := 0;
      acked[l][s] := 0;
      for v: val_t do
        tainted[l][s][v] := v = BAD;
        uncontained[l][s][v] := false;
      end;
    end;
  end;
  -- line 1 holds a write that memory has not seen
  ways[1].dirty[1] := true;
  mem[1][1] := MAXV;

  plru := 0;
  plru_cmd_valid := false;
  undefine plru_cmd;
  plru_new_valid := false;
  undefine plru_new;
  undefine mshr;
  mshr.busy := false;
  undefine wbuf;
  wbuf.busy := false;
  undefine wbuf_cmd;
  wbuf_cmd.busy := false;
  for k: lock_t do
    undefine locks[k];
    locks[k].busy := false;
  end;
  rq_n := 0;
  for i: 0..RQCAP-1 do clear_pass(rq[i]); end;
  rq_issued := false;
  clear_pass(corr);
  repair := false;
  clear_pass(inq);
  clear_pass(t_stage);
  clear_pass(u_stage);
  clear_pass(d_stage);
  scrub := SC_READY;
  scrub_way := SCRUB_WAY;
  scrub_sec := SCRUB_SEC;
  scrub_open := false;
  next := 1;
  for i: req_t do decided[i] := false; end;
  reqs_left := NREQ;
  flips_left := NFLIP;
end;

-- requests from the crossbar

-- line 1 is only evicted, and sector 1 only read and partially written
ruleset k: kind_t; l: line_t; s: sec_t do
  rule "request"
    ((l = 0 & (k = K_RD | k = K_PW | (s = 0 & (k = K_WR | k = K_AT))))
     | (k = K_EV & s = 0))
    & inq.kind = K_NONE & reqs_left > 0
    & ((k != K_WR & k != K_PW & k != K_AT) | next <= MAXV)
  ==>
  begin
    inq.kind := k;
    inq.line := l;
    inq.sec := s;
    inq.id := NREQ - reqs_left;
    inq.replay := false;
    inq.syn := false;
    inq.voided := false;
    reqs_left := reqs_left - 1;
    if k = K_WR | k = K_PW | k = K_AT then
      inq.val := next;
      next := next + 1;
    end;
  end;
end;

-- upsets

ruleset w: way_t; s: sec_t do
  rule "data upset"
    (w = 0 | (w = SCRUB_WAY & s = SCRUB_SEC))
    & flips_left > 0 & ways[w].valid[s] & ways[w].derr[s] < 2
  ==>
  begin
    flips_left := flips_left - 1;
    ways[w].derr[s] := ways[w].derr[s] + 1;
    if ways[w].derr[s] = 2 then
      tainted[ways[w].line][s][ways[w].data[s]] := true;
    end;
  end;
end;

ruleset w: way_t do
  rule "tag upset"
    w = 0 & flips_left > 0 & live(w) & ways[w].terr < 2
  ==>
  begin
    flips_left := flips_left - 1;
    ways[w].terr := ways[w].terr + 1;
  end;
end;


-- memory

rule "fill"
  mshr.busy & !mshr.arrived & exists s: sec_t do mshr.need[s] end
==>
begin
  mshr.arrived := true;
  for s: sec_t do
    if mshr.need[s] then
      mshr.fill[s] := mem[mshr.line][s];
      mshr.fpois[s] := mem_poison[mshr.line][s];
    end;
  end;

  -- the read error record of a failed beat marks the reads and atomics of
  -- its sector that wait in the replay queue
  for i: 0..RQCAP-1 do
    if i < rq_n then
      if (rq[i].kind = K_RD | rq[i].kind = K_AT) & rq[i].line = mshr.line then
        if mshr.need[rq[i].sec] then
          if mshr.fpois[rq[i].sec] then
            rq[i].failed := true;
          end;
        end;
      end;
    end;
  end;
end;

rule "write response"
  wbuf.busy & !wbuf.awaiting & !wbuf_cmd.busy
==>
begin
  for s: sec_t do
    if wbuf.mask[s] then
      mem[wbuf.line][s] := wbuf.val[s];
      mem_poison[wbuf.line][s] := wbuf.poison[s];
    end;
  end;
  undefine wbuf;
  wbuf.busy := false;
end;

-- one clock of the tag pipeline with the chosen input

-- the passes in the two stages ahead forward their entries without error
-- flags, so only a pass that follows a gap reads the syndromes of the set
procedure tag_read(var p: pass_t);
var fault: boolean;
begin
  fault := exists w: way_t do live(w) & ways[w].terr != 0 end;
  if !fault then repair := false; end;
  p.syn := false;
  if fault & t_stage.kind = K_NONE & u_stage.kind = K_NONE then
    if repair then
      cover "a read takes the repair copy over a tag error" true;
    else
      p.syn := true;
    end;
  end;
end;

function mshr_ready(): boolean;
begin
  if !mshr.busy | mshr.issued then return false; end;
  return mshr.arrived | !exists s: sec_t do mshr.need[s] end;
end;

ruleset src: 0..6; k: lock_t do
  rule "clock"
    (src = 3 | k = 0)
    & (src != 0 | pipe_busy() | wbuf_cmd.busy | (wbuf.busy & wbuf.awaiting) | plru_cmd_valid)
    & (src != 1 | (inq.kind != K_NONE & rq_n + pushes_ahead() < RQCAP))
    & (src != 2 | (rq_n > 0 & !rq_issued))
    & (src != 3 | (locks[k].busy & locks[k].read & !locks[k].picked))
    & (src != 4 | mshr_ready())
    & (src != 5 | (corr.kind != K_NONE & rq_n + pushes_ahead() < RQCAP))
    & (src != 6 | scrub = SC_READY)
  ==>
  var n: pass_t;
      cmd: wbuf_t;
  begin
    clear_pass(n);
    switch src
    case 0:

    case 1:
      n := inq;
      clear_pass(inq);
    case 2:
      n := rq[0];
      undefine n.failed;
      rq_issued := true;
    case 3:
      n.kind := K_LOCK;
      n.lock := k;
      n.line := locks[k].line;
      n.sec := locks[k].sec;
      n.replay := false;
      locks[k].picked := true;
    case 4:
      n.kind := K_FILL;
      n.line := mshr.line;
      n.replay := false;
      mshr.issued := true;
    case 5:
      n := corr;
      clear_pass(corr);
    case 6:
      n.kind := K_SCRUB;
      n.way := scrub_way;
      n.sec := scrub_sec;
      n.replay := false;
      scrub := SC_BUSY;
    end;

    if n.kind != K_NONE then
      tag_read(n);
    end;

    do_d(d_stage);

    undefine cmd;
    cmd.busy := false;
    do_u(u_stage, cmd);

    apply_commands(cmd);

    -- arrival order, taken after an atomic ahead has been answered unperformed
    if src = 2 & (n.kind = K_RD | n.kind = K_AT) then
      n.expect := rq[0].expect;
    end;
    if src = 1 then
      switch n.kind
      case K_RD:
        n.expect := last[n.line][n.sec];
      case K_AT:
        n.expect := last[n.line][n.sec];
        last[n.line][n.sec] := n.val;
      case K_WR, K_PW:
        last[n.line][n.sec] := n.val;
      else
      end;
    end;

    d_stage := u_stage;
    if d_stage.kind != K_NONE then
      undefine d_stage.id;
      undefine d_stage.syn;
      undefine d_stage.voided;
      undefine d_stage.replay;
      undefine d_stage.ded;
      undefine d_stage.scrub;
      undefine d_stage.clean;
      undefine d_stage.failed;
    end;
    u_stage := t_stage;
    t_stage := n;
  end;
end;

-- another set written back after a tag error takes the copy, which matters
-- only while this set has a fault
rule "repair copy moves"
  repair & exists w: way_t do live(w) & ways[w].terr != 0 end
==>
begin
  repair := false;
end;

rule "idle"
  inq.kind = K_NONE & !pipe_busy() & rq_n = 0 & corr.kind = K_NONE
  & !mshr.busy & !wbuf.busy & !wbuf_cmd.busy
  & forall k: lock_t do !locks[k].busy end
  & scrub != SC_READY & scrub != SC_BUSY & scrub != SC_WAIT
==>
begin
end;

-- checks

invariant "bytes read with an uncorrectable error are held poisoned"
  (forall w: way_t do forall s: sec_t do
     (ways[w].valid[s] & ways[w].data[s] = BAD) -> (ways[w].poison[s] | ways[w].derr[s] = 2)
   end end)
  & (mshr.busy -> forall s: sec_t do
       (mshr.wmask[s] -> (mshr.wval[s] = BAD -> mshr.wpois[s]))
       & ((mshr.arrived & mshr.need[s]) -> (mshr.fill[s] = BAD -> mshr.fpois[s]))
     end)
  & (wbuf_cmd.busy -> forall s: sec_t do
       wbuf_cmd.mask[s] -> (wbuf_cmd.val[s] = BAD -> (wbuf_cmd.poison[s] | wbuf_cmd.late[s]))
     end)
  & (wbuf.busy -> forall s: sec_t do
       wbuf.mask[s] -> (wbuf.val[s] = BAD -> (wbuf.poison[s] | (wbuf.awaiting & wbuf.late[s])))
     end)
  & (forall l: line_t do forall s: sec_t do
       mem[l][s] = BAD -> mem_poison[l][s]
     end end);

invariant "every acknowledged write is where the next access looks"
  forall l: line_t do forall s: sec_t do
    uncontained[l][s][acked[l][s]] | lookup(l, s) = acked[l][s]
    | (tainted[l][s][acked[l][s]] & lookup(l, s) = BAD & found_poisoned(l, s))
  end end;

invariant "a poisoned sector holds data that met an uncorrectable error"
  forall w: way_t do forall s: sec_t do
    (ways[w].valid[s] & ways[w].poison[s])
    -> (tainted[ways[w].line][s][ways[w].data[s]] | uncontained[ways[w].line][s][ways[w].data[s]])
  end end;

invariant "a single-bit error found by the scrubber is corrected"
  (scrub = SC_DONE & scrub_open & inq.kind = K_NONE & !pipe_busy() & rq_n = 0
   & corr.kind = K_NONE & forall k: lock_t do !locks[k].busy end)
  -> !(ways[scrub_way].valid[scrub_sec] & ways[scrub_way].derr[scrub_sec] = 1);

invariant "at most one lock per sector"
  forall a: lock_t do forall b: lock_t do
    (a != b & locks[a].busy & locks[b].busy)
    -> !(locks[a].line = locks[b].line & locks[a].sec = locks[b].sec)
  end end;

function holds(p: pass_t; i: req_t; queued: boolean): boolean;
begin
  if !is_request(p.kind) then return false; end;
  if p.replay != queued then return false; end;
  return p.id = i;
end;

function copies(i: req_t): 0..3 + RQCAP;
var n: 0..3 + RQCAP;
begin
  n := 0;
  if holds(inq, i, false) then n := n + 1; end;
  if holds(t_stage, i, false) then n := n + 1; end;
  if holds(u_stage, i, false) then n := n + 1; end;
  for j: 0..RQCAP-1 do
    if j < rq_n then
      if holds(rq[j], i, true) then n := n + 1; end;
    end;
  end;
  return n;
end;

function replay_of_head(p: pass_t): boolean;
begin
  if !can_replay(p.kind) then return false; end;
  if !p.replay then return false; end;
  if !rq_issued | rq_n = 0 then return false; end;
  if rq[0].kind != p.kind | rq[0].line != p.line | rq[0].sec != p.sec then return false; end;
  if is_request(p.kind) then return rq[0].id = p.id; end;
  return true;
end;

function replays_in_flight(): 0..2;
var n: 0..2;
begin
  n := 0;
  if can_replay(t_stage.kind) then
    if t_stage.replay then n := n + 1; end;
  end;
  if can_replay(u_stage.kind) then
    if u_stage.replay then n := n + 1; end;
  end;
  return n;
end;

invariant "every request that has arrived is decided or waits in one place"
  forall i: req_t do
    i < NREQ - reqs_left
    -> ((decided[i] & copies(i) = 0) | (!decided[i] & copies(i) = 1))
  end;

invariant "a replay in the pipeline is the issued head of the queue"
  replays_in_flight() = (rq_issued ? 1 : 0)
  & (can_replay(t_stage.kind) -> (!t_stage.replay | replay_of_head(t_stage)))
  & (can_replay(u_stage.kind) -> (!u_stage.replay | replay_of_head(u_stage)));

function atomic_waits(p: pass_t): boolean;
begin
  return p.kind = K_AT;
end;

liveness "every atomic is answered"
  !(atomic_waits(inq) | atomic_waits(t_stage) | atomic_waits(u_stage)
    | exists i: 0..RQCAP-1 do i < rq_n & atomic_waits(rq[i]) end);
