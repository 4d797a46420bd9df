const
  NREQ: 3;
  MSHRS: 3;
  TARGETS: 2;
  WBS: 2;
  QDEPTH: 1;
  RQDEPTH: 1;
  -- free response lines the MSHR file needs before it serves
  MSHR_SPACE: 1;
  ERRORS: 1;
  -- the evicting decision announces its victim's line, else a later step does
  ANNOUNCE_AT_DECISION: true;

type
  req_t: 1..NREQ;
  req_p: 0..NREQ;
  line_t: 0..1;
  dom_t: 0..1;
  dir_t: 0..1;
  epoch_t: 0..1;
  val_t: 0..NREQ;
  cnt_t: 0..NREQ;
  ent_t: 0..MSHRS-1;
  ent_p: 0..MSHRS;
  ent_n: 0..MSHRS;
  wb_t: 0..WBS-1;
  wb_n: 0..WBS;
  tg_t: 0..TARGETS-1;
  tg_n: 0..TARGETS;
  q_t: 0..QDEPTH-1;
  q_n: 0..QDEPTH;
  rq_n: 0..RQDEPTH;
  err_n: 0..ERRORS;

  kind_e: enum { RD, PW, FW };
  rst_e: enum { R_NONE, R_QUEUED, R_ACTIVE, R_DONE };
  est_e: enum { FREE, PROBE, MISS, READY, FILLQ, FILLING, WAIT, HELD, DRAIN };
  wst_e: enum { W_FREE, W_PEND, W_KNOWN, W_SENT };

  req_r: record
    st: rst_e;
    kind: kind_e;
    line: line_t;
    dom: dom_t;
    seq: cnt_t;
    ticket: cnt_t;
    exp: val_t;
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
  end;

  wb_r: record
    st: wst_e;
    line: line_t;
    val: val_t;
    behind: boolean;
  end;

  way_r: record
    valid: boolean;
    tag: line_t;
    epoch: epoch_t;
    dirty: boolean;
    data: val_t;
  end;

var
  req: array [req_t] of req_r;
  nreq: cnt_t;
  seqc: array [dir_t] of cnt_t;
  rspn: array [dir_t] of cnt_t;
  issue: array [dir_t] of cnt_t;
  done: array [dir_t] of cnt_t;
  q: array [dom_t] of array [q_t] of req_p;
  qn: array [dom_t] of q_n;
  ent: array [ent_t] of ent_r;
  ent_free: ent_n;
  wtail: array [line_t] of ent_p;
  wb: array [wb_t] of wb_r;
  wbres: wb_n;
  way: way_r;
  mem: array [line_t] of val_t;
  last_write: array [line_t] of val_t;
  poison: array [line_t] of boolean;
  cur: epoch_t;
  walking: boolean;
  flips: 0..1;
  rq: rq_n;
  bq: rq_n;
  errs: err_n;

-- helpers

function dir_of(k: kind_e): dir_t;
begin
  if k = RD then return 0; else return 1; endif;
end;

function space(d: dir_t): rq_n;
begin
  if d = 0 then return RQDEPTH - rq; else return RQDEPTH - bq; endif;
end;

function due(r: req_t): boolean;
begin
  return done[dir_of(req[r].kind)] = req[r].ticket;
end;

function is_hit(l: line_t): boolean;
begin
  if way.valid then
    return way.tag = l & way.epoch = cur;
  endif;
  return false;
end;

function holds_old(l: line_t): boolean;
begin
  if way.valid then
    return way.tag = l & way.epoch != cur;
  endif;
  return false;
end;

function is_line_state(s: est_e): boolean;
begin
  return s = PROBE | s = MISS | s = READY | s = FILLQ | s = FILLING;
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
  return (ent[e].st = PROBE | ent[e].st = MISS | ent[e].st = READY | ent[e].st = FILLQ)
         & ent[e].ntg < TARGETS & !ent[e].err;
end;

function free_entry_idx(): ent_p;
begin
  for e: ent_t do
    if ent[e].st = FREE then return e; endif;
  endfor;
  return MSHRS;
end;

function wb_free_n(): wb_n;
var n: wb_n;
begin
  n := 0;
  for w: wb_t do
    if wb[w].st = W_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function free_wb_idx(): wb_t;
begin
  for w: wb_t do
    if wb[w].st = W_FREE then return w; endif;
  endfor;
  error "no free writeback entry";
  return 0;
end;

-- hazard as the MSHR file sees it, known writeback lines only
function hazard(e: ent_t): boolean;
begin
  for w: wb_t do
    if wb[w].st = W_KNOWN | wb[w].st = W_SENT then
      if wb[w].line = ent[e].line then return true; endif;
    endif;
  endfor;
  return false;
end;

function wb_in_flight(l: line_t): boolean;
begin
  for w: wb_t do
    if wb[w].st != W_FREE then
      if wb[w].line = l then return true; endif;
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

-- entries and requests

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
end;

procedure push(r: req_t; d: dir_t);
begin
  assert req[r].seq = rspn[d] "responses of one bucket leave in request order";
  assert done[d] = req[r].ticket "response pushed out of ticket order";
  rspn[d] := rspn[d] + 1;
  done[d] := done[d] + 1;
  if d = 0 then
    assert rq < RQDEPTH "R queue overflow";
    rq := rq + 1;
  else
    assert bq < RQDEPTH "B queue overflow";
    bq := bq + 1;
  endif;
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

-- a request decides: the order point of reads and writes to its line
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

procedure decide(r: req_t; w: ent_p);
var l: line_t; d: dir_t; e: ent_p; n: ent_p; v: val_t; k: kind_e;
begin
  l := req[r].line;
  k := req[r].kind;
  d := dir_of(k);

  -- first decision takes the ticket
  if w = MSHRS then
    req[r].ticket := issue[d];
    issue[d] := issue[d] + 1;
    if wtail[l] != MSHRS then
      take_entry(n, MSHRS);
      new_entry(n, WAIT, l, req[r].dom);
      ent[n].req := r;
      ent[n].pred := wtail[l];
      ent[n].pwait := true;
      ent[n].woken := false;
      wtail[l] := n;
      return;
    endif;
  endif;

  -- hit, performed at the decision
  if is_hit(l) then
    order(r);
    if k = RD then
      v := way.data;
    else
      check_base(r, way.data);
      way.data := req[r].exp;
      way.dirty := true;
      v := way.data;
    endif;
    if w != MSHRS then
      leave_wait(w);
    endif;
    if due(r) then
      if k = RD then check_read(r, v); endif;
      push(r, d);
      if w != MSHRS then clear_entry(w); endif;
      ent_free := ent_free + 1;
    else
      take_entry(n, w);
      new_entry(n, HELD, l, req[r].dom);
      ent[n].req := r;
      ent[n].fb := v;
    endif;
    return;
  endif;

  e := line_entry(l);

  -- merge
  if e != MSHRS then
    if accepts(e) then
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

  -- wait on the line entry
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

  -- allocate
  order(r);
  if w != MSHRS then leave_wait(w); endif;
  take_entry(n, w);
  if walking then
    new_entry(n, PROBE, l, req[r].dom);
  else
    new_entry(n, MISS, l, req[r].dom);
  endif;
  for t: tg_t do ent[n].tg[t] := 0; endfor;
  ent[n].tg[0] := r;
  ent[n].ntg := 1;
  ent[n].served := 0;
  ent[n].dirty := false;
  ent[n].err := false;
  ent[n].ar := false;
end;

procedure new_writeback(l: line_t; v: val_t);
var w: wb_t;
begin
  w := free_wb_idx();
  if ANNOUNCE_AT_DECISION then
    wb[w].st := W_KNOWN;
  else
    wb[w].st := W_PEND;
  endif;
  wb[w].line := l;
  wb[w].val := v;
  wb[w].behind := false;
  for x: wb_t do
    if x != w & wb[x].st != W_FREE then
      if wb[x].line = l then wb[w].behind := true; endif;
    endif;
  endfor;
end;

function queued_elsewhere(d: dom_t; dr: dir_t): boolean;
begin
  for i: q_t do
    if i < qn[1-d] then
      if dir_of(req[q[1-d][i]].kind) = dr then return true; endif;
    endif;
  endfor;
  return false;
end;

function new_ready(d: dom_t): boolean;
begin
  if qn[d] = 0 | ent_free = 0 then return false; endif;
  return space(dir_of(req[q[d][0]].kind)) >= 1;
end;

function all_done(): boolean;
begin
  for r: req_t do
    if req[r].st = R_QUEUED | req[r].st = R_ACTIVE then return false; endif;
  endfor;
  return true;
end;

function quiet(): boolean;
begin
  if !all_done() | nreq != NREQ | rq != 0 | bq != 0 | walking then return false; endif;
  for e: ent_t do
    if ent[e].st != FREE then return false; endif;
  endfor;
  for w: wb_t do
    if wb[w].st != W_FREE then return false; endif;
  endfor;
  return true;
end;

-- upstream

ruleset d: dom_t; k: kind_e; l: line_t do
  rule "accept request"
    nreq < NREQ & qn[d] < QDEPTH
    & !queued_elsewhere(d, dir_of(k))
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
    q[d][qn[d]] := r;
    qn[d] := qn[d] + 1;
  end;
endruleset;

ruleset d: dom_t do
  rule "NEW op"
    new_ready(d)
  ==>
  var r: req_t;
  begin
    r := q[d][0];
    for i: q_t do
      if i + 1 < qn[d] then q[d][i] := q[d][i + 1]; endif;
    endfor;
    qn[d] := qn[d] - 1;
    undefine q[d][qn[d]];
    ent_free := ent_free - 1;
    req[r].st := R_ACTIVE;
    decide(r, MSHRS);
  end;
endruleset;

rule "R queue pops" rq > 0 ==> begin rq := rq - 1; end;
rule "B queue pops" bq > 0 ==> begin bq := bq - 1; end;

-- tag pipeline ops

ruleset e: ent_t do
  rule "REPLAY op"
    ent[e].st = WAIT & ent[e].woken & space(dir_of(req[ent[e].req].kind)) >= 1
  ==>
  begin
    decide(ent[e].req, e);
  end;

  rule "PROBE_OLD op"
    ent[e].st = PROBE & walking
  ==>
  begin
    if holds_old(ent[e].line) then
      ent[e].fb := way.data;
      ent[e].dirty := way.dirty;
      undefine way;
      way.valid := false;
      ent[e].st := READY;
    else
      ent[e].st := MISS;
    endif;
  end;

  rule "FILL issue"
    ent[e].st = FILLQ & !hazard(e) & wb_free_n() > wbres
  ==>
  begin
    wbres := wbres + 1;
    ent[e].st := FILLING;
  end;

  rule "FILL decides"
    ent[e].st = FILLING
  ==>
  begin
    assert ent[e].served = ent[e].ntg "FILL decides with a target not served";
    wbres := wbres - 1;
    if ent[e].dom = 0 then
      if way.valid then
        if way.dirty then new_writeback(way.tag, way.data); endif;
      endif;
      way.valid := true;
      way.tag := ent[e].line;
      way.epoch := cur;
      way.dirty := ent[e].dirty;
      way.data := ent[e].fb;
    else
      -- domain 1 has an empty way mask
      if ent[e].dirty then new_writeback(ent[e].line, ent[e].fb); endif;
    endif;
    ent[e].st := DRAIN;
    wake_line(e);
  end;

  -- MSHR side

  rule "AR issues"
    ent[e].st = MISS & !ent[e].ar & req[ent[e].tg[0]].kind != FW
    & !hazard(e)
  ==>
  begin
    assert !wb_in_flight(ent[e].line) "memory read issued while a writeback of its line is in flight";
    ent[e].ar := true;
  end;

  rule "full-line write skips the read"
    ent[e].st = MISS & req[ent[e].tg[0]].kind = FW
  ==>
  begin
    ent[e].st := READY;
  end;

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

  rule "target served"
    ent[e].st = READY & ent[e].served < ent[e].ntg
    & due(ent[e].tg[ent[e].served])
    & space(dir_of(req[ent[e].tg[ent[e].served]].kind)) >= MSHR_SPACE
  ==>
  var r: req_t; wrote: boolean;
  begin
    r := ent[e].tg[ent[e].served];
    if ent[e].err then
      if req[r].kind != RD then poison[req[r].line] := true; endif;
    elsif req[r].kind = RD then
      check_read(r, ent[e].fb);
    else
      if req[r].kind = PW then check_base(r, ent[e].fb); endif;
      ent[e].fb := req[r].exp;
      ent[e].dirty := true;
    endif;
    push(r, dir_of(req[r].kind));
    ent[e].served := ent[e].served + 1;
    if ent[e].served = ent[e].ntg then
      if ent[e].err then
        clear_entry(e);
        ent_free := ent_free + 1;
        wake_line(e);
      else
        ent[e].st := FILLQ;
      endif;
    endif;
  end;

  rule "held response"
    ent[e].st = HELD & due(ent[e].req) & space(dir_of(req[ent[e].req].kind)) >= MSHR_SPACE
  ==>
  var r: req_t;
  begin
    r := ent[e].req;
    if req[r].kind = RD then check_read(r, ent[e].fb); endif;
    push(r, dir_of(req[r].kind));
    clear_entry(e);
    ent_free := ent_free + 1;
  end;

  rule "fill buffer released"
    ent[e].st = DRAIN
  ==>
  begin
    clear_entry(e);
    ent_free := ent_free + 1;
  end;
endruleset;

-- writeback buffer and memory

ruleset w: wb_t do
  rule "line announced"
    wb[w].st = W_PEND
  ==>
  begin
    wb[w].st := W_KNOWN;
  end;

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
      if x != w & wb[x].st != W_FREE then
        if wb[x].line = wb[w].line then wb[x].behind := false; endif;
      endif;
    endfor;
    undefine wb[w];
    wb[w].st := W_FREE;
  end;

endruleset;

-- re-key

rule "epoch flip"
  !walking & flips = 0 & forall e: ent_t do ent[e].st != FILLING endforall
==>
begin
  flips := 1;
  cur := 1 - cur;
  walking := true;
end;

rule "WALK op"
  walking & (holds_old(0) | holds_old(1)) & (!way.dirty | wb_free_n() > wbres)
==>
begin
  if way.dirty then
    new_writeback(way.tag, way.data);
    undefine way;
    way.valid := false;
  else
    undefine way;
    way.valid := false;
  endif;
end;

rule "walk ends"
  walking & !holds_old(0) & !holds_old(1)
  & forall e: ent_t do ent[e].st != FILLING endforall
==>
begin
  walking := false;
  for e: ent_t do
    if ent[e].st = PROBE then ent[e].st := MISS; endif;
  endfor;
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
  endfor;
  undefine q;
  for d: dom_t do qn[d] := 0; endfor;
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
  wbres := 0;
  undefine way;
  way.valid := false;
  cur := 0;
  walking := false;
  flips := 0;
  rq := 0;
  bq := 0;
  errs := 0;
end;

-- ownership

invariant "a line has at most one owner across both epochs and the MSHR file"
  forall l: line_t do
    (is_hit(l) | holds_old(l) ? 1 : 0)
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
    ent[e].st != MISS | !(is_hit(ent[e].line) | holds_old(ent[e].line))
  endforall;

invariant "a PROBE entry exists only during a walk"
  forall e: ent_t do ent[e].st != PROBE | walking endforall;

invariant "old-epoch lines exist only during a walk"
  walking | !(holds_old(0) | holds_old(1));

-- data at rest

invariant "the last write survives once everything is idle"
  !quiet() |
  forall l: line_t do
    poison[l] | (is_hit(l) ? way.data = last_write[l] : mem[l] = last_write[l])
  endforall;

-- tokens

function live_entries(): ent_n;
var n: ent_n;
begin
  n := 0;
  for e: ent_t do
    if ent[e].st != FREE then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "the global entry count matches the file"
  ent_free + live_entries() = MSHRS;

-- progress

liveness "every request eventually responds"
  all_done();
