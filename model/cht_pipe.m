const
  NREQ: 3;
  MSHRS: 3;
  TARGETS: 2;
  WBS: 2;
  INQ: 2;
  RQDEPTH: 2;
  DQ: 3;
  ERRORS: 1;
  -- a victim's line is announced in stage 6 of its evicting op, else when its data is written
  ANNOUNCE_STAGE6: true;
  -- no FILL is picked while stages 3 to 5 hold a NEW or REPLAY op to its line
  FILL_WITHHOLD: true;
  -- no last target is served while stages 3 to 5 hold a NEW or REPLAY op to its line
  LAST_WITHHOLD: true;
  -- no op issues three cycles after a FILL
  FILL_BUBBLE: true;
  -- a FILL whose row the op one ahead writes is retried at its decision, else held in place at compare
  FILL_RETRY: true;
  -- a retried FILL issues only into a slot that follows an empty one
  RETRY_SLOT: true;
  -- the arbiter leaves a slot empty for a retried FILL that waits for one
  RETRY_HOLD: true;
  -- cycles a ready FILL request waits without issuing
  FILL_WAIT: 1;

type
  req_t: 1..NREQ;
  req_p: 0..NREQ;
  line_t: 0..1;
  dom_t: 0..1;
  dir_t: 0..1;
  val_t: 0..NREQ;
  cnt_t: 0..NREQ;
  ent_t: 0..MSHRS-1;
  ent_p: 0..MSHRS;
  ent_n: 0..MSHRS;
  wb_t: 0..WBS-1;
  wb_p: 0..WBS;
  tg_t: 0..TARGETS-1;
  tg_n: 0..TARGETS;
  in_t: 0..INQ-1;
  in_n: 0..INQ;
  rq_n: 0..RQDEPTH;
  dq_t: 0..DQ-1;
  dq_n: 0..DQ;
  err_n: 0..ERRORS;
  wait_n: 0..FILL_WAIT+1;

  kind_e: enum { RD, PW, FW };
  rst_e: enum { R_NONE, R_QUEUED, R_ACTIVE, R_DONE };
  est_e: enum { FREE, MISS, READY, FILLQ, FILLING, WAIT, HELD, DRAIN };
  wst_e: enum { W_FREE, W_RES, W_SET, W_KNOWN, W_SENT };
  op_e: enum { O_NONE, O_NEW, O_REPLAY, O_FILL, O_STREAM };
  cmd_e: enum { C_HIT_RD, C_HIT_WR, C_HOLD_RD, C_HOLD_WR, C_FILL, C_BYPASS,
                C_SERVE_RD, C_SERVE_WR, C_PUSH };

  req_r: record
    st: rst_e;
    kind: kind_e;
    line: line_t;
    dom: dom_t;
    seq: cnt_t;
    ticket: cnt_t;
    ticketed: boolean;
    exp: val_t;
  end;

  row_r: record
    valid: boolean;
    tag: line_t;
    dirty: boolean;
  end;

  ent_r: record
    st: est_e;
    line: line_t;
    dom: dom_t;
    tg: array [tg_t] of req_p;
    ntg: tg_n;
    served: tg_n;
    fb: val_t;
    dirty: boolean;
    err: boolean;
    ar: boolean;
    req: req_p;
    pred: ent_p;
    pwait: boolean;
    woken: boolean;
    wb: wb_p;
    hz: array [wb_t] of boolean;
    retried: boolean;
    waited: wait_n;
  end;

  wb_r: record
    st: wst_e;
    line: line_t;
    val: val_t;
    behind: boolean;
  end;

  -- rd is the row read in stage 3 and, from stage 5 on, the row after the compare;
  -- line, accepts and tail are the MSHR view registered at the end of stage 4;
  -- kept marks a row read in stage 3 and kept there while a FILL is held at compare
  op_r: record
    op: op_e;
    r: req_p;
    e: ent_p;
    dirty: boolean;
    kept: boolean;
    rd: row_r;
    line: ent_p;
    accepts: boolean;
    tail: ent_p;
  end;

  act_r: record
    valid: boolean;
    wr_tag: boolean;
    wr_state: boolean;
    row: row_r;
    cmd: boolean;
  end;

  cmd_r: record
    kind: cmd_e;
    r: req_p;
    e: ent_p;
    victim: boolean;
    vline: line_t;
    wb: wb_p;
    last: boolean;
    phase: 0..1;
  end;

var
  req: array [req_t] of req_r;
  nreq: cnt_t;
  seqc: array [dir_t] of cnt_t;
  rspn: array [dir_t] of cnt_t;
  issue: array [dir_t] of cnt_t;
  done: array [dir_t] of cnt_t;
  inq: array [in_t] of req_p;
  inn: in_n;
  ent: array [ent_t] of ent_r;
  ent_free: ent_n;
  wtail: array [line_t] of ent_p;
  wb: array [wb_t] of wb_r;
  -- writeback entry announced in the current cycle, WBS between cycles
  set_now: wb_p;

  -- pipeline registers: hash, read, compare, decide, act, and the act row one cycle later
  p2: op_r;
  p3: op_r;
  p4: op_r;
  p5: op_r;
  p6: act_r;
  p6cmd: cmd_r;
  p7: act_r;

  tag_ram: line_t;
  state_ram: row_r;
  arch: row_r;
  arr: val_t;

  dq: array [dq_t] of cmd_r;
  dqn: dq_n;
  dqres: dq_n;

  rocc: array [dir_t] of rq_n;
  rres: array [dir_t] of rq_n;

  mem: array [line_t] of val_t;
  last_write: array [line_t] of val_t;
  poison: array [line_t] of boolean;
  errs: err_n;

-- helpers

function dir_of(k: kind_e): dir_t;
begin
  if k = RD then return 0; else return 1; endif;
end;

function space(d: dir_t): rq_n;
begin
  return RQDEPTH - rocc[d] - rres[d];
end;

function dq_free(): dq_n;
begin
  return DQ - dqn - dqres;
end;

function due(r: req_t): boolean;
begin
  return done[dir_of(req[r].kind)] = req[r].ticket;
end;

function is_line_state(s: est_e): boolean;
begin
  return s = MISS | s = READY | s = FILLQ | s = FILLING;
end;

function line_entry(l: line_t): ent_p;
begin
  for e: ent_t do
    if is_line_state(ent[e].st) then
      if ent[e].line = l then return e; endif;
    endif;
  endfor;
  return MSHRS;
end;

function accepts(e: ent_t): boolean;
begin
  return (ent[e].st = MISS | ent[e].st = READY | ent[e].st = FILLQ)
         & ent[e].ntg < TARGETS & !ent[e].err;
end;

function free_entry_idx(): ent_p;
begin
  for e: ent_t do
    if ent[e].st = FREE then return e; endif;
  endfor;
  return MSHRS;
end;

function free_wb_idx(): wb_p;
begin
  for w: wb_t do
    if wb[w].st = W_FREE then return w; endif;
  endfor;
  return WBS;
end;

function announced(w: wb_t): boolean;
begin
  return wb[w].st = W_SET | wb[w].st = W_KNOWN | wb[w].st = W_SENT;
end;

function hazard(e: ent_t): boolean;
begin
  for w: wb_t do
    if ent[e].hz[w] then return true; endif;
  endfor;
  return false;
end;

function holds_line(p: op_r; l: line_t): boolean;
begin
  if p.op = O_NEW | p.op = O_REPLAY then
    return req[p.r].line = l;
  endif;
  return false;
end;

-- stages 3 to 5 hold an op that may merge into the entry
function claimed(e: ent_t): boolean;
begin
  return holds_line(p3, ent[e].line) | holds_line(p4, ent[e].line)
         | holds_line(p5, ent[e].line);
end;

-- the model knows a reserved entry's victim line before the hardware does
function wb_in_flight(l: line_t): boolean;
begin
  for w: wb_t do
    if wb[w].st != W_FREE then
      if !isundefined(wb[w].line) then
        if wb[w].line = l then return true; endif;
      endif;
    endif;
  endfor;
  return false;
end;

function ar_open(e: ent_t): boolean;
begin
  if is_line_state(ent[e].st) then return ent[e].ar; endif;
  return false;
end;

function read_in_flight(l: line_t): boolean;
begin
  for e: ent_t do
    if ent[e].st = MISS then
      if ent[e].line = l & ent[e].ar then return true; endif;
    endif;
  endfor;
  return false;
end;

function same_row(a: row_r; b: row_r): boolean;
begin
  if a.valid != b.valid then return false; endif;
  if !a.valid then return true; endif;
  return a.tag = b.tag & a.dirty = b.dirty;
end;

function writes_row(a: act_r): boolean;
begin
  return a.valid & (a.wr_tag | a.wr_state);
end;

-- the stream stands for hits of other requests to another way of the row
function stream_on(): boolean;
begin
  for e: ent_t do
    if ent[e].st = FILLQ & ent[e].retried | ent[e].st = FILLING & ent[e].retried then return true; endif;
  endfor;
  return false;
end;

function fill_ready(e: ent_t): boolean;
begin
  return ent[e].st = FILLQ & !hazard(e) & !(FILL_WITHHOLD & claimed(e))
         & free_wb_idx() != WBS & dq_free() >= 1;
end;

function replay_ready(e: ent_t): boolean;
begin
  if ent[e].st != WAIT then return false; endif;
  if !ent[e].woken then return false; endif;
  return space(dir_of(req[ent[e].req].kind)) >= 1 & dq_free() >= 1;
end;

function new_ready(): boolean;
begin
  if inn = 0 | ent_free = 0 | dq_free() < 1 then return false; endif;
  return space(dir_of(req[inq[0]].kind)) >= 1;
end;

-- MSHR command candidates: a target or a held request that is due
function serve_ready(e: ent_t): boolean;
var r: req_t;
begin
  if ent[e].st = READY then
    if ent[e].served >= ent[e].ntg then return false; endif;
    if LAST_WITHHOLD & ent[e].served + 1 = ent[e].ntg & claimed(e) then return false; endif;
    r := ent[e].tg[ent[e].served];
  elsif ent[e].st = HELD then
    r := ent[e].req;
  else
    return false;
  endif;
  return due(r) & space(dir_of(req[r].kind)) >= 2 & dq_free() >= 2;
end;

procedure clear_entry(e: ent_t);
begin
  undefine ent[e];
  ent[e].st := FREE;
end;

procedure new_entry(e: ent_t; s: est_e; l: line_t; d: dom_t);
begin
  undefine ent[e];
  ent[e].st := s;
  ent[e].line := l;
  ent[e].dom := d;
  ent[e].err := false;
  ent[e].retried := false;
  if s = MISS then
    for w: wb_t do
      ent[e].hz[w] := w != set_now & announced(w) & wb[w].line = l
                      | w = set_now & wb[w].line = l;
    endfor;
  endif;
end;

procedure push(r: req_t);
var d: dir_t;
begin
  d := dir_of(req[r].kind);
  assert req[r].seq = rspn[d] "responses of one bucket leave in request order";
  rspn[d] := rspn[d] + 1;
  assert rres[d] > 0 "response pushed without reserved space";
  rres[d] := rres[d] - 1;
  rocc[d] := rocc[d] + 1;
  undefine req[r];
  req[r].st := R_DONE;
end;

procedure check_read(r: req_t; v: val_t);
begin
  if !poison[req[r].line] then
    assert v = req[r].exp "read returns a value other than the last write ordered before it";
  endif;
end;

procedure check_base(r: req_t; v: val_t);
begin
  if req[r].kind = PW & !poison[req[r].line] then
    assert v + 1 = req[r].exp "partial write merges into a stale line";
  endif;
end;

procedure order(r: req_t);
var l: line_t;
begin
  l := req[r].line;
  if req[r].kind = RD then
    req[r].exp := last_write[l];
  else
    last_write[l] := last_write[l] + 1;
    req[r].exp := last_write[l];
  endif;
end;

procedure wake_line(e: ent_t);
begin
  for x: ent_t do
    if ent[x].st = WAIT then
      if !ent[x].woken then
        if !ent[x].pwait & ent[x].pred = e then
          ent[x].woken := true;
          undefine ent[x].pred;
        endif;
      endif;
    endif;
  endfor;
end;

procedure leave_wait(w: ent_t);
begin
  for x: ent_t do
    if ent[x].st = WAIT & x != w then
      if !ent[x].woken then
        if ent[x].pwait & ent[x].pred = w then
          ent[x].woken := true;
          undefine ent[x].pred;
        endif;
      endif;
    endif;
  endfor;
  if wtail[ent[w].line] = w then
    wtail[ent[w].line] := MSHRS;
  endif;
end;

procedure take_entry(var n: ent_p; w: ent_p);
begin
  if w = MSHRS then
    n := free_entry_idx();
    assert n != MSHRS "op finds the MSHR file full";
  else
    n := w;
  endif;
end;

procedure enqueue(c: cmd_r);
begin
  assert dqn < DQ "data command queue overflow";
  dq[dqn] := c;
  dqn := dqn + 1;
end;

-- decide stage: a NEW or REPLAY op on the row and MSHR view registered by the compare stage
procedure decide(r: req_t; w: ent_p; row: row_r; view: op_r; fill_e: ent_p;
                 var act: act_r; var c: cmd_r);
var l: line_t; d: dir_t; e: ent_p; n: ent_p; k: kind_e;
begin
  l := req[r].line;
  k := req[r].kind;
  d := dir_of(k);
  act.valid := true;
  act.wr_tag := false;
  act.wr_state := false;
  act.cmd := false;
  act.row := row;

  if w = MSHRS then
    req[r].ticket := issue[d];
    issue[d] := issue[d] + 1;
    if view.tail != MSHRS then
      take_entry(n, MSHRS);
      new_entry(n, WAIT, l, req[r].dom);
      ent[n].req := r;
      ent[n].pred := wtail[l];
      ent[n].pwait := true;
      ent[n].woken := false;
      wtail[l] := n;
      rres[d] := rres[d] - 1;
      return;
    endif;
  endif;

  if row.valid & row.tag = l then
    order(r);
    c.r := r;
    c.e := MSHRS;
    act.cmd := true;
    -- every hit writes the row's replacement bits, which the model does not keep
    act.wr_state := true;
    if k != RD then
      act.row.dirty := true;
      arch.dirty := true;
    endif;
    if w != MSHRS then leave_wait(w); endif;
    if due(r) then
      if k = RD then c.kind := C_HIT_RD; else c.kind := C_HIT_WR; endif;
      done[d] := done[d] + 1;
      if w != MSHRS then clear_entry(w); endif;
      ent_free := ent_free + 1;
    else
      if k = RD then c.kind := C_HOLD_RD; else c.kind := C_HOLD_WR; endif;
      take_entry(n, w);
      new_entry(n, HELD, l, req[r].dom);
      ent[n].req := r;
      c.e := n;
      rres[d] := rres[d] - 1;
    endif;
    return;
  endif;

  rres[d] := rres[d] - 1;
  e := view.line;

  if e != MSHRS then
    if view.accepts then
      assert !(k = PW & (ent[e].st = FILLING | e = fill_e))
        "partial write merges into an entry whose FILL has read its dirty bit";
      order(r);
      ent[e].tg[ent[e].ntg] := r;
      ent[e].ntg := ent[e].ntg + 1;
      if ent[e].st = FILLQ then ent[e].st := READY; endif;
      if w != MSHRS then
        leave_wait(w);
        clear_entry(w);
      endif;
      ent_free := ent_free + 1;
      return;
    endif;
  endif;

  if e != MSHRS then
    if w = MSHRS then
      take_entry(n, MSHRS);
      new_entry(n, WAIT, l, req[r].dom);
      ent[n].req := r;
      wtail[l] := n;
    else
      n := w;
    endif;
    ent[n].pred := e;
    ent[n].pwait := false;
    ent[n].woken := false;
    return;
  endif;

  order(r);
  if w != MSHRS then leave_wait(w); endif;
  take_entry(n, w);
  new_entry(n, MISS, l, req[r].dom);
  for t: tg_t do ent[n].tg[t] := 0; endfor;
  ent[n].tg[0] := r;
  ent[n].ntg := 1;
  ent[n].served := 0;
  ent[n].dirty := false;
  ent[n].err := false;
  ent[n].ar := false;
  ent[n].waited := 0;
end;

-- decide stage: a FILL, with the dirty bit it read from its entry when it was picked
procedure decide_fill(e: ent_t; dirty: boolean; row: row_r; var act: act_r; var c: cmd_r);
var w: wb_t;
begin
  act.valid := true;
  act.cmd := true;
  act.wr_tag := false;
  act.wr_state := false;
  act.row := row;
  assert ent[e].st = FILLING "FILL decides for an entry that is not filling";
  assert ent[e].served = ent[e].ntg "FILL decides with a target not served";
  w := ent[e].wb;
  c.e := e;
  c.r := 0;
  c.wb := w;
  c.victim := false;
  if ent[e].dom = 0 then
    if row.valid then
      assert row.tag != ent[e].line "FILL finds its own line installed";
      if row.dirty then
        c.victim := true;
        c.vline := row.tag;
      endif;
    endif;
    c.kind := C_FILL;
    act.wr_tag := true;
    act.wr_state := true;
    act.row.valid := true;
    act.row.tag := ent[e].line;
    act.row.dirty := dirty;
    arch := act.row;
  else
    -- domain 1 has an empty way mask
    c.kind := C_BYPASS;
    if dirty then
      c.victim := true;
      c.vline := ent[e].line;
    endif;
  endif;
  if c.victim then
    wb[w].line := c.vline;
  else
    undefine wb[w];
    wb[w].st := W_FREE;
    c.wb := WBS;
  endif;
  ent[e].st := DRAIN;
  undefine ent[e].wb;
  undefine ent[e].hz;
  wake_line(e);
end;

-- decide stage: a FILL whose rows the op ahead wrote after this FILL's compare allocates nothing
-- and returns its writeback entry, and its entry asks again
procedure retry_fill(e: ent_t);
begin
  assert ent[e].st = FILLING "FILL retried for an entry that is not filling";
  assert !ent[e].retried "a retried FILL is retried again on its second pass";
  undefine wb[ent[e].wb];
  wb[ent[e].wb].st := W_FREE;
  undefine ent[e].wb;
  ent[e].st := FILLQ;
  ent[e].retried := true;
end;

procedure release_fb(e: ent_p);
begin
  if e != MSHRS then
    assert ent[e].st = DRAIN "fill buffer released by an entry that is not draining";
    clear_entry(e);
    ent_free := ent_free + 1;
  endif;
end;

-- wb_set: every live entry of the line records the writeback
procedure announce(w: wb_t);
begin
  wb[w].st := W_SET;
  set_now := w;
  for x: ent_t do
    if is_line_state(ent[x].st) then
      if ent[x].line = wb[w].line then ent[x].hz[w] := true; endif;
    endif;
  endfor;
end;

procedure wb_data(w: wb_t; v: val_t);
begin
  if !ANNOUNCE_STAGE6 then announce(w); endif;
  assert wb[w].st = W_SET "writeback data for an entry whose line is not announced";
  wb[w].st := W_KNOWN;
  wb[w].val := v;
  wb[w].behind := false;
  for x: wb_t do
    if x != w & wb[x].st = W_KNOWN | x != w & wb[x].st = W_SENT then
      if wb[x].line = wb[w].line then wb[w].behind := true; endif;
    endif;
  endfor;
end;

-- data path: the head command, one array access a cycle
procedure data_path();
var c: cmd_r; fin: boolean; r: req_t;
begin
  if dqn = 0 then return; endif;
  c := dq[0];
  fin := true;
  switch c.kind
  case C_HIT_RD:
    check_read(c.r, arr);
    push(c.r);
  case C_HOLD_RD:
    ent[c.e].fb := arr;
  case C_HIT_WR, C_HOLD_WR:
    if c.phase = 0 then
      check_base(c.r, arr);
      dq[0].phase := 1;
      fin := false;
    else
      arr := req[c.r].exp;
      if c.kind = C_HIT_WR then push(c.r); endif;
    endif;
  case C_FILL:
    if c.victim & c.phase = 0 then
      wb_data(c.wb, arr);
      dq[0].phase := 1;
      fin := false;
    else
      arr := ent[c.e].fb;
      release_fb(c.e);
    endif;
  case C_BYPASS:
    if c.victim then wb_data(c.wb, ent[c.e].fb); endif;
    release_fb(c.e);
  case C_SERVE_RD:
    if !ent[c.e].err then check_read(c.r, ent[c.e].fb); endif;
    push(c.r);
    if c.last then release_fb(c.e); endif;
  case C_SERVE_WR:
    if !ent[c.e].err then
      check_base(c.r, ent[c.e].fb);
      ent[c.e].fb := req[c.r].exp;
    endif;
    push(c.r);
    if c.last then release_fb(c.e); endif;
  case C_PUSH:
    release_fb(c.e);
    push(c.r);
  endswitch;
  if fin then
    for i: dq_t do
      if i + 1 < dqn then dq[i] := dq[i + 1]; endif;
    endfor;
    dqn := dqn - 1;
    undefine dq[dqn];
  endif;
end;

function busy(): boolean;
begin
  if p2.op != O_NONE | p3.op != O_NONE | p4.op != O_NONE | p5.op != O_NONE
     | p6.valid | p7.valid | dqn != 0 | inn != 0 then
    return true;
  endif;
  for e: ent_t do
    if ent[e].st != FREE then return true; endif;
  endfor;
  for w: wb_t do
    if wb[w].st = W_RES then return true; endif;
  endfor;
  return false;
end;

-- one clock cycle; s offers a stream op to the row
ruleset s: boolean do
rule "clock"
  busy() & (!s | stream_on())
==>
var
  rd_tag: line_t;
  rd_state: row_r;
  row: row_r;
  look: op_r;
  act: act_r;
  c: cmd_r;
  pick: op_r;
  fill_e: ent_p;
  fill_seen: boolean;
  slot_held: boolean;
  held: boolean;
  ready: array [ent_t] of boolean;
  mcmd: cmd_r;
  mcmd_valid: boolean;
  ms: ent_p;
  r: req_t;
  w: wb_p;
begin
  undefine act;
  undefine c;
  undefine pick;
  undefine look;
  undefine mcmd;
  act.valid := false;
  pick.op := O_NONE;
  pick.kept := false;
  fill_e := MSHRS;
  fill_seen := false;
  slot_held := false;
  mcmd_valid := false;

  -- a FILL at compare behind an op at decide stays there, and so do the ops behind it
  held := !FILL_RETRY & p4.op = O_FILL & p5.op != O_NONE;

  -- stage 6 allocates the victim's writeback entry and announces its line
  if ANNOUNCE_STAGE6 & p6.valid & p6.cmd then
    if p6cmd.kind = C_FILL | p6cmd.kind = C_BYPASS then
      if p6cmd.victim then announce(p6cmd.wb); endif;
    endif;
  endif;

  -- issue: arbiter on the state at the start of the cycle
  for e: ent_t do ready[e] := fill_ready(e); endfor;
  if !(FILL_BUBBLE & p4.op = O_FILL) & !held then
    for e: ent_t do
      if !fill_seen & ready[e] then
        fill_seen := true;
        if RETRY_SLOT & ent[e].retried & p2.op != O_NONE then
          slot_held := RETRY_HOLD;
        else
          pick.op := O_FILL;
          pick.e := e;
          pick.dirty := ent[e].dirty;
          fill_e := e;
        endif;
      endif;
    endfor;
    if !slot_held then
      for e: ent_t do
        if pick.op = O_NONE & replay_ready(e) then
          pick.op := O_REPLAY;
          pick.e := e;
          pick.r := ent[e].req;
        endif;
      endfor;
      if pick.op = O_NONE & new_ready() then
        pick.op := O_NEW;
        pick.r := inq[0];
        pick.e := MSHRS;
      endif;
      if pick.op = O_NONE & s then
        pick.op := O_STREAM;
      endif;
    endif;
  endif;

  -- MSHR command choice, on the state at the start of the cycle
  ms := MSHRS;
  for e: ent_t do
    if ms = MSHRS & serve_ready(e) then ms := e; endif;
  endfor;

  -- read stage
  if p3.op != O_NONE & !p3.kept then
    assert !(p6.valid & p6.wr_tag) "tag bank read in the cycle of a FILL's tag write";
  endif;
  rd_tag := tag_ram;
  rd_state := state_ram;

  -- decide stage on the registered row and view
  if p5.op != O_NONE then
    if p5.op = O_FILL & FILL_RETRY & writes_row(p6) then
      act.cmd := false;
      retry_fill(p5.e);
    else
      assert same_row(p5.rd, arch) "decide stage misses a tag or state write of an earlier op";
      if p5.op = O_STREAM then
        act.valid := true;
        act.wr_tag := false;
        act.wr_state := true;
        act.row := p5.rd;
        act.cmd := false;
      elsif p5.op = O_FILL then
        decide_fill(p5.e, p5.dirty, p5.rd, act, c);
      else
        decide(p5.r, p5.e, p5.rd, p5, fill_e, act, c);
      endif;
    endif;
    if !act.cmd & p5.op != O_STREAM then dqres := dqres - 1; endif;
  endif;

  -- compare stage with the stage-6 and stage-7 bypass and, except for a FILL's allocation, the
  -- decision of this cycle
  if p4.op != O_NONE & !held then
    row := p4.rd;
    if p6.valid & p6.wr_tag then row.tag := p6.row.tag; endif;
    if p6.valid & p6.wr_state then
      row.valid := p6.row.valid;
      row.dirty := p6.row.dirty;
    elsif p7.valid & p7.wr_state then
      row.valid := p7.row.valid;
      row.dirty := p7.row.dirty;
    endif;
    if p4.op != O_FILL then
      if act.valid & act.wr_tag then row.tag := act.row.tag; endif;
      if act.valid & act.wr_state then
        row.valid := act.row.valid;
        row.dirty := act.row.dirty;
      endif;
    endif;
    if p4.op != O_FILL | !writes_row(act) then
      assert same_row(row, arch) "compare stage misses a tag or state write of an earlier op";
    endif;
    look := p4;
    look.rd := row;
    if p4.op = O_NEW | p4.op = O_REPLAY then
      look.line := line_entry(req[p4.r].line);
      look.accepts := look.line != MSHRS & accepts(look.line);
      look.tail := wtail[req[p4.r].line];
    endif;
  endif;

  -- data path executes before this cycle's commands join the queue
  data_path();

  -- act stage: tag and state writes, pipeline command first
  if p6.valid then
    if p6.wr_tag then tag_ram := p6.row.tag; endif;
    if p6.wr_state then
      state_ram.valid := p6.row.valid;
      state_ram.dirty := p6.row.dirty;
    endif;
    if p6.cmd then
      dqres := dqres - 1;
      p6cmd.phase := 0;
      enqueue(p6cmd);
    endif;
  endif;

  -- MSHR command
  if ms != MSHRS then
    undefine mcmd;
    mcmd.e := ms;
    mcmd.phase := 0;
    mcmd.last := false;
    if ent[ms].st = HELD then
      mcmd.last := true;
      r := ent[ms].req;
      mcmd.r := r;
      if req[r].kind = RD then mcmd.kind := C_SERVE_RD; else mcmd.kind := C_PUSH; endif;
      ent[ms].st := DRAIN;
    else
      r := ent[ms].tg[ent[ms].served];
      mcmd.r := r;
      if req[r].kind = RD then
        mcmd.kind := C_SERVE_RD;
      else
        mcmd.kind := C_SERVE_WR;
        if !ent[ms].err then ent[ms].dirty := true; endif;
      endif;
      ent[ms].served := ent[ms].served + 1;
      if ent[ms].served = ent[ms].ntg then
        if ent[ms].err then
          if req[r].kind != RD then poison[req[r].line] := true; endif;
          mcmd.last := true;
          ent[ms].st := DRAIN;
          undefine ent[ms].hz;
          wake_line(ms);
        else
          ent[ms].st := FILLQ;
        endif;
      elsif ent[ms].err & req[r].kind != RD then
        poison[req[r].line] := true;
      endif;
    endif;
    rres[dir_of(req[r].kind)] := rres[dir_of(req[r].kind)] + 1;
    done[dir_of(req[r].kind)] := done[dir_of(req[r].kind)] + 1;
    enqueue(mcmd);
  endif;

  -- MSHR side: memory reads and full-line writes
  for e: ent_t do
    if ent[e].st = MISS then
      if req[ent[e].tg[0]].kind = FW then
        ent[e].st := READY;
      elsif !ent[e].ar & !hazard(e) then
        assert !wb_in_flight(ent[e].line) "memory read issued while a writeback of its line is in flight";
        ent[e].ar := true;
      endif;
    endif;
  endfor;

  -- issue takes its reservations
  if pick.op != O_NONE & pick.op != O_STREAM then
    dqres := dqres + 1;
    if pick.op = O_FILL then
      w := free_wb_idx();
      undefine wb[w];
      wb[w].st := W_RES;
      ent[fill_e].st := FILLING;
      ent[fill_e].wb := w;
    else
      r := pick.r;
      rres[dir_of(req[r].kind)] := rres[dir_of(req[r].kind)] + 1;
      if pick.op = O_REPLAY then
        -- in flight until it decides, still the chain member it was
        ent[pick.e].woken := false;
        ent[pick.e].pred := MSHRS;
      endif;
      if pick.op = O_NEW then
        for i: in_t do
          if i + 1 < inn then inq[i] := inq[i + 1]; endif;
        endfor;
        inn := inn - 1;
        undefine inq[inn];
        ent_free := ent_free - 1;
        req[r].st := R_ACTIVE;
      endif;
    endif;
  endif;

  -- cycles a ready FILL request has waited
  for e: ent_t do
    if ent[e].st = FILLQ then
      if ready[e] then
        if ent[e].waited <= FILL_WAIT then ent[e].waited := ent[e].waited + 1; endif;
      else
        ent[e].waited := 0;
      endif;
    elsif is_line_state(ent[e].st) then
      ent[e].waited := 0;
    endif;
  endfor;

  -- advance
  p7 := p6;
  if p7.valid then
    p7.wr_tag := false;
    p7.cmd := false;
    if !p7.wr_state then
      undefine p7;
      p7.valid := false;
    endif;
  endif;
  if act.valid then
    p6 := act;
    if act.cmd then p6cmd := c; else undefine p6cmd; endif;
  else
    undefine p6;
    p6.valid := false;
    undefine p6cmd;
  endif;
  if held then
    undefine p5;
    p5.op := O_NONE;
    if p3.op != O_NONE & !p3.kept then
      p3.kept := true;
      p3.rd.tag := rd_tag;
      p3.rd.valid := rd_state.valid;
      p3.rd.dirty := rd_state.dirty;
    endif;
  else
    if p4.op != O_NONE then
      p5 := look;
    else
      undefine p5;
      p5.op := O_NONE;
    endif;
    p4 := p3;
    if p4.op != O_NONE then
      if !p4.kept then
        p4.rd.tag := rd_tag;
        p4.rd.valid := rd_state.valid;
        p4.rd.dirty := rd_state.dirty;
      endif;
      p4.kept := false;
    endif;
    p3 := p2;
    p2 := pick;
    if p2.op = O_NONE then undefine p2; p2.op := O_NONE; endif;
  endif;
  set_now := WBS;
end;
endruleset;

-- upstream

ruleset k: kind_e; l: line_t; d: dom_t do
  rule "accept request"
    nreq < NREQ & inn < INQ
  ==>
  var r: req_t; dr: dir_t;
  begin
    nreq := nreq + 1;
    r := nreq;
    dr := dir_of(k);
    req[r].st := R_QUEUED;
    req[r].kind := k;
    req[r].line := l;
    req[r].dom := d;
    req[r].seq := seqc[dr];
    seqc[dr] := seqc[dr] + 1;
    inq[inn] := r;
    inn := inn + 1;
  end;
endruleset;

ruleset d: dir_t do
  rule "response queue pops"
    rocc[d] > 0
  ==>
  begin
    rocc[d] := rocc[d] - 1;
  end;
endruleset;

-- memory

ruleset e: ent_t do
  rule "R response"
    ar_open(e)
  ==>
  begin
    assert ent[e].st = MISS "memory data for an entry that is not waiting for it";
    ent[e].ar := false;
    ent[e].fb := mem[ent[e].line];
    ent[e].st := READY;
  end;

  rule "R error response"
    ar_open(e) & errs < ERRORS
  ==>
  begin
    assert ent[e].st = MISS "memory error for an entry that is not waiting for it";
    errs := errs + 1;
    ent[e].ar := false;
    ent[e].err := true;
    ent[e].st := READY;
  end;
endruleset;

ruleset w: wb_t do
  rule "AW issues"
    wb[w].st = W_KNOWN & !wb[w].behind
  ==>
  begin
    assert !read_in_flight(wb[w].line) "writeback issued while a memory read of its line is in flight";
    wb[w].st := W_SENT;
  end;

  rule "B response"
    wb[w].st = W_SENT
  ==>
  begin
    mem[wb[w].line] := wb[w].val;
    for x: wb_t do
      if x != w & wb[x].st = W_KNOWN then
        if wb[x].line = wb[w].line then wb[x].behind := false; endif;
      endif;
    endfor;
    for e: ent_t do
      if is_line_state(ent[e].st) then ent[e].hz[w] := false; endif;
    endfor;
    undefine wb[w];
    wb[w].st := W_FREE;
  end;
endruleset;

function all_done(): boolean;
begin
  for r: req_t do
    if req[r].st = R_QUEUED | req[r].st = R_ACTIVE then return false; endif;
  endfor;
  return true;
end;

function quiet(): boolean;
begin
  if busy() | nreq != NREQ | rocc[0] != 0 | rocc[1] != 0 then return false; endif;
  for w: wb_t do
    if wb[w].st != W_FREE then return false; endif;
  endfor;
  return true;
end;

rule "all requests answered"
  quiet()
==>
begin
end;

startstate
begin
  undefine req;
  for r: req_t do req[r].st := R_NONE; endfor;
  nreq := 0;
  for d: dir_t do
    seqc[d] := 0;
    rspn[d] := 0;
    issue[d] := 0;
    done[d] := 0;
    rocc[d] := 0;
    rres[d] := 0;
  endfor;
  undefine inq;
  inn := 0;
  undefine ent;
  for e: ent_t do ent[e].st := FREE; endfor;
  ent_free := MSHRS;
  for l: line_t do
    wtail[l] := MSHRS;
    mem[l] := 0;
    last_write[l] := 0;
    poison[l] := false;
  endfor;
  undefine wb;
  for w: wb_t do wb[w].st := W_FREE; endfor;
  set_now := WBS;
  undefine p2; p2.op := O_NONE;
  undefine p3; p3.op := O_NONE;
  undefine p4; p4.op := O_NONE;
  undefine p5; p5.op := O_NONE;
  undefine p6; p6.valid := false;
  undefine p6cmd;
  undefine p7; p7.valid := false;
  -- the init sweep clears the state row, the tag row holds any value
  tag_ram := 0;
  state_ram.valid := false;
  state_ram.dirty := false;
  state_ram.tag := 0;
  arch := state_ram;
  arr := 0;
  undefine dq;
  dqn := 0;
  dqres := 0;
  errs := 0;
end;

-- ownership

invariant "a line has at most one owner in the array and the MSHR file"
  forall l: line_t do
    (arch.valid & arch.tag = l ? 1 : 0)
    + (exists e: ent_t do
         (ent[e].st = READY | ent[e].st = FILLQ | ent[e].st = FILLING)
         & ent[e].line = l & !ent[e].err
       endexists ? 1 : 0) <= 1
  endforall;

invariant "one line entry per line"
  forall e: ent_t do forall f: ent_t do
    e = f | !is_line_state(ent[e].st) | !is_line_state(ent[f].st) | ent[e].line != ent[f].line
  endforall endforall;

invariant "a memory miss has no cached copy"
  forall e: ent_t do
    ent[e].st != MISS | !(arch.valid & arch.tag = ent[e].line)
  endforall;

-- data at rest

invariant "the last write survives once everything is idle"
  !quiet() |
  forall l: line_t do
    poison[l] | (arch.valid & arch.tag = l ? arr = last_write[l] : mem[l] = last_write[l])
  endforall;

invariant "tickets never run ahead"
  done[0] <= issue[0] & done[1] <= issue[1];

-- progress

liveness "every request eventually responds"
  all_done();

-- retried FILL

invariant "a ready FILL issues within FILL_WAIT cycles"
  forall e: ent_t do
    ent[e].st != FILLQ | ent[e].waited <= FILL_WAIT
  endforall;

cover "a FILL follows a NEW op directly"
  p4.op = O_FILL & p5.op = O_NEW;

cover "a stream op issues while a retried FILL waits"
  p2.op = O_STREAM & exists e: ent_t do ent[e].st = FILLQ & ent[e].retried endexists;

cover "a FILL is retried"
  exists e: ent_t do ent[e].st = FILLQ & ent[e].retried endexists;

cover "a retried FILL waits for a slot"
  exists e: ent_t do ent[e].st = FILLQ & ent[e].retried & ent[e].waited > 0 endexists;

cover "a retried FILL decides"
  exists e: ent_t do ent[e].st = DRAIN & ent[e].retried endexists;
