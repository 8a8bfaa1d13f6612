-- Slot pipeline model

const
  NKEY: 2;
  NVAL: 2;
  NMSHR: 2;
  NWAIT: 2;
  NROW: 2;
  NQ: 6;
  NRMW: 2;
  NINJECT: 1;

  -- Each fix can be set false to reproduce the fault it removes.
  FIX_PLACEHOLDER: true;
  FIX_FORWARD_FLAG: true;
  FIX_HOLD_FILL: true;
  FIX_CLOSE_MERGE: true;
  FIX_CLAIM_AT_READ: true;
  FIX_POISON_AT_AR: true;
  FIX_KEEP_LIVE: true;
  FIX_HOLD_COPY: true;

type
  key_t: 0..NKEY-1;
  val_t: 0..NVAL-1;
  mshr_t: 0..NMSHR-1;
  rmw_t: 0..NRMW-1;
  op_t: enum { LOOKUP, UPDATE };

  -- the request presented to the slot this cycle
  req_t: enum { REQ_NONE, REQ_LOOKUP0, REQ_LOOKUP1, REQ_UPDATE0, REQ_UPDATE1 };
  retire_t: enum { RET_NONE, RET_ADMIT, RET_REJECT };

  -- data as seen by SECDED, plus a ghost taint for lost data
  word_t: record
    value: val_t;
    bad: boolean;
    taint: boolean;
  end;

  qkind_t: enum { Q_READ, Q_RMW_READ, Q_WRITE, Q_VICTIM, Q_FILL };
  qent_t: record
    kind: qkind_t;
    expect: val_t;
    rmw: rmw_t;
    mshr: mshr_t;
  end;

  rstate_t: enum { R_FREE, R_WAIT_READ, R_WAIT_FORWARD, R_STAGE1, R_STAGE2, R_STAGE3, R_DONE };
  rmw_rec: record
    state: rstate_t;
    key: key_t;
    source: rmw_t;
    data: word_t;
    queued: boolean;
  end;

  mstate_t: enum { M_FREE, M_WAIT_R, M_WAIT_COPY, M_FILLED, M_FAILED };
  mshr_rec: record
    state: mstate_t;
    key: key_t;
    has_way: boolean;
    closed: boolean;
    behind: boolean;
    install: boolean;
    to_wb: boolean;
    data: word_t;
    count: 0..NWAIT;
    updated: boolean;
    op: array [0..NWAIT-1] of op_t;
    expect: array [0..NWAIT-1] of val_t;
  end;

  estate_t: enum { E_FREE, E_COPYIN, E_FULL };
  wb_rec: record
    state: estate_t;
    key: key_t;
    data: word_t;
    superseded: boolean;
    forward: boolean;
  end;

  decision_t: enum { D_NONE, D_MERGE, D_POISON, D_HIT, D_WB, D_MISS };
  slot_rec: record
    active: boolean;
    phase: 0..3;
    decision: decision_t;
    op: op_t;
    key: key_t;
    mshr: mshr_t;
    expect: val_t;
  end;

var
  way_valid: boolean;
  way_key: key_t;
  way_dirty: boolean;
  way_reserved: boolean;
  row: word_t;
  queue: array [0..NQ-1] of qent_t;
  qlen: 0..NQ;
  rmw: array [rmw_t] of rmw_rec;
  mshr: array [mshr_t] of mshr_rec;
  wb: wb_rec;
  slot: slot_rec;
  mem: array [key_t] of val_t;
  poisoned: array [key_t] of boolean;
  truth: array [key_t] of val_t;
  rows_used: 0..NROW;
  injected: 0..NINJECT;
  draining: boolean;

-- Helpers

function next(v: val_t): val_t;
begin
  return (v + 1) % NVAL;
end;

function prev(v: val_t): val_t;
begin
  return (v + NVAL - 1) % NVAL;
end;

function mshr_match(k: key_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].key = k
                             & (!FIX_CLOSE_MERGE | !mshr[m].closed) endexists;
end;

function mshr_free_count(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do if mshr[m].state = M_FREE then n := n + 1; endif; endfor;
  return n;
end;

function wb_live(k: key_t): boolean;
begin
  return wb.state != E_FREE & wb.key = k & !wb.superseded;
end;

function write_pending(k: key_t): boolean;
begin
  return wb.state != E_FREE & wb.key = k;
end;

function final(m: mshr_t): boolean;
begin
  return mshr[m].closed & mshr[m].count = 0;
end;

procedure respond_lookup(w: word_t; expect: val_t);
begin
  if !w.bad then
    assert !w.taint "lost data returned as OKAY";
    assert w.value = expect "lookup data differs from acceptance order";
  endif;
end;

procedure release_row();
begin
  assert rows_used > 0 "response row count";
  rows_used := rows_used - 1;
end;

procedure enqueue(kind: qkind_t; expect: val_t; r: rmw_t; m: mshr_t);
begin
  assert qlen < NQ "bank queue overflow";
  queue[qlen].kind := kind;
  if kind = Q_READ then queue[qlen].expect := expect; endif;
  if kind = Q_RMW_READ | kind = Q_WRITE then queue[qlen].rmw := r; endif;
  if kind = Q_VICTIM | kind = Q_FILL then queue[qlen].mshr := m; endif;
  qlen := qlen + 1;
end;

procedure dequeue();
begin
  for i: 0..NQ-2 do
    if i + 1 < qlen then queue[i] := queue[i + 1]; endif;
  endfor;
  qlen := qlen - 1;
  undefine queue[qlen];
end;

procedure free_rmw(r: rmw_t);
begin
  undefine rmw[r];
  rmw[r].state := R_FREE;
end;

procedure free_mshr(m: mshr_t);
begin
  if mshr[m].has_way then way_reserved := false; endif;

  -- release the newer MSHR of the key held behind this one
  for n: mshr_t do
    if n != m & mshr[n].state != M_FREE & mshr[n].key = mshr[m].key then mshr[n].behind := false; endif;
  endfor;
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

-- Every older waiter of a row is answered before a newer MSHR of the row answers.
procedure check_order(m: mshr_t);
begin
  assert !(mshr[m].behind
           & exists n: mshr_t do n != m & mshr[n].state != M_FREE & mshr[n].key = mshr[m].key
                                 & mshr[n].count > 0 endexists)
    "a newer MSHR of a row answers before an older one";
end;

-- A closed MSHR is freed once its row has been copied out.
procedure try_free(m: mshr_t);
begin
  if mshr[m].state = M_FAILED & mshr[m].closed then
    free_mshr(m);
  elsif final(m) & !mshr[m].install & !mshr[m].to_wb then
    free_mshr(m);
  endif;
end;

-- Fill error: every waiter is answered POISON and dropped updates leave the truth.
procedure fail(m: mshr_t);
begin
  if mshr[m].count > 0 then check_order(m); endif;
  for i: 0..NWAIT-1 do
    if i < mshr[m].count then
      if mshr[m].op[i] = UPDATE then truth[mshr[m].key] := prev(truth[mshr[m].key]); endif;
      release_row();
    endif;
  endfor;
  mshr[m].state := M_FAILED;
  undefine mshr[m].data;
  mshr[m].count := 0;
  undefine mshr[m].op;
  undefine mshr[m].expect;
end;

-- Serve the head waiter from the fill buffer and pop it
procedure serve_head(m: mshr_t);
begin
  check_order(m);
  if mshr[m].op[0] = LOOKUP then
    respond_lookup(mshr[m].data, mshr[m].expect[0]);
  else
    mshr[m].data.value := next(mshr[m].data.value);
  endif;
  release_row();

  for i: 0..NWAIT-2 do
    if i + 1 < mshr[m].count then
      mshr[m].op[i] := mshr[m].op[i + 1];
      if mshr[m].op[i + 1] = LOOKUP then
        mshr[m].expect[i] := mshr[m].expect[i + 1];
      else
        undefine mshr[m].expect[i];
      endif;
    endif;
  endfor;
  mshr[m].count := mshr[m].count - 1;
  undefine mshr[m].op[mshr[m].count];
  undefine mshr[m].expect[mshr[m].count];
end;

-- Retirement, applied before the slot's lookup

function retire_ready(m: mshr_t): boolean;
begin
  return mshr[m].state = M_FAILED & !mshr[m].closed
       | mshr[m].state = M_FILLED & !mshr[m].closed;
end;

function has_update(m: mshr_t): boolean;
begin
  return mshr[m].updated;
end;

-- A retirement that needs the write-back entry waits for it.
function retire_waits(m: mshr_t; admit: boolean): boolean;
var install: boolean;
begin
  if mshr[m].state = M_FAILED then return false; endif;
  install := admit & mshr[m].has_way;
  if install & way_valid & way_dirty & wb.state != E_FREE then return has_update(m); endif;
  if !install & has_update(m) & wb.state != E_FREE then return true; endif;
  return qlen + 2 > NQ;
end;

procedure retire(m: mshr_t; admit: boolean);
var install: boolean;
begin
  mshr[m].closed := true;
  if mshr[m].state = M_FAILED then
    try_free(m);
    return;
  endif;

  install := (admit | !way_valid) & mshr[m].has_way;
  if install & way_valid & way_dirty then
    if wb.state = E_FREE then
      -- queue the victim read ahead of the fill write
      wb.state := E_COPYIN;
      wb.key := way_key;
      wb.superseded := false;
      wb.forward := false;
      enqueue(Q_VICTIM, 0, 0, m);
    else
      install := false;
    endif;
  endif;

  if install then
    way_valid := true;
    way_key := mshr[m].key;
    way_dirty := has_update(m);
    mshr[m].install := true;
    enqueue(Q_FILL, 0, 0, m);
  elsif has_update(m) then
    -- place the key now, copy the row when the buffer is final
    assert wb.state = E_FREE "retirement without a write-back entry";
    wb.state := E_COPYIN;
    wb.key := mshr[m].key;
    wb.superseded := false;
    wb.forward := false;
    mshr[m].to_wb := true;
  endif;
  try_free(m);
end;

-- A result is forwarded as soon as it leaves gradacc, so it is taken before its own write.
procedure take_forward(r: rmw_t);
begin
  if rmw[rmw[r].source].state = R_DONE then
    rmw[r].data := rmw[rmw[r].source].data;
    if !FIX_FORWARD_FLAG & rmw[r].data.bad then
      rmw[r].data.bad := false;
      rmw[r].data.taint := true;
    endif;
    rmw[r].state := R_STAGE1;
    undefine rmw[r].source;
  endif;
end;

-- Slot read stage, in decision-table order

procedure decide(op: op_t; k: key_t);
var r: rmw_t; found: boolean; src: rmw_t; forward: boolean;
begin
  slot.op := op;
  slot.key := k;
  rows_used := rows_used + 1;
  if op = UPDATE then truth[k] := next(truth[k]); endif;
  slot.expect := truth[k];

  if mshr_match(k) then
    slot.decision := D_MERGE;
    for m: mshr_t do
      if mshr[m].state != M_FREE & mshr[m].key = k & (!FIX_CLOSE_MERGE | !mshr[m].closed) then
        slot.mshr := m;
      endif;
    endfor;
  elsif poisoned[k] then
    slot.decision := D_POISON;
    if op = UPDATE then truth[k] := prev(truth[k]); endif;
    release_row();
  elsif way_valid & way_key = k then
    slot.decision := D_HIT;
    if op = LOOKUP then
      enqueue(Q_READ, truth[k], 0, 0);
    else
      -- claim an accumulator record, forwarding from a pending update of the row
      forward := false;
      for s: rmw_t do
        if rmw[s].state != R_FREE & rmw[s].key = k then forward := true; src := s; endif;
      endfor;
      found := false;
      for t: rmw_t do
        if !found & rmw[t].state = R_FREE then found := true; r := t; endif;
      endfor;
      assert found "no accumulator record";
      rmw[r].key := k;
      rmw[r].queued := FIX_PLACEHOLDER;
      if forward then
        rmw[r].state := R_WAIT_FORWARD;
        rmw[r].source := src;
        take_forward(r);
      else
        rmw[r].state := R_WAIT_READ;
        enqueue(Q_RMW_READ, 0, r, 0);
      endif;
      if FIX_PLACEHOLDER then enqueue(Q_WRITE, 0, r, 0); endif;
    endif;
  elsif wb_live(k) then
    slot.decision := D_WB;
    assert !wb.forward "entry matched while its forward copy runs";
    if FIX_CLAIM_AT_READ then
      -- claim the entry now so that it cannot drain before the write stage
      if !FIX_KEEP_LIVE then wb.superseded := true; endif;
      wb.forward := true;
    endif;
  else
    slot.decision := D_MISS;
  endif;
end;

-- Slot write stage, three cycles after the read stage

procedure write_back_decision();
var m: mshr_t; found: boolean;
begin
  switch slot.decision
  case D_MERGE:
    m := slot.mshr;
    if mshr[m].state = M_FAILED then
      if slot.op = UPDATE then truth[slot.key] := prev(truth[slot.key]); endif;
      release_row();
    else
      assert mshr[m].count < NWAIT "merge list overflow";
      mshr[m].op[mshr[m].count] := slot.op;
      if slot.op = LOOKUP then mshr[m].expect[mshr[m].count] := slot.expect; endif;
      mshr[m].count := mshr[m].count + 1;
      if slot.op = UPDATE then mshr[m].updated := true; endif;
    endif;
  case D_HIT:
    if slot.op = UPDATE then way_dirty := true; endif;
  case D_WB, D_MISS:
    found := false;
    for n: mshr_t do
      if !found & mshr[n].state = M_FREE then found := true; m := n; endif;
    endfor;
    assert found "no MSHR for a reserved miss";
    mshr[m].key := slot.key;
    mshr[m].has_way := !way_reserved;
    way_reserved := true;
    mshr[m].closed := false;
    mshr[m].behind := exists n: mshr_t do n != m & mshr[n].state != M_FREE & mshr[n].key = slot.key endexists;
    mshr[m].install := false;
    mshr[m].to_wb := false;
    mshr[m].count := 1;
    mshr[m].updated := slot.op = UPDATE;
    mshr[m].op[0] := slot.op;
    if slot.op = LOOKUP then mshr[m].expect[0] := slot.expect; endif;
    if slot.decision = D_WB then
      assert wb.state != E_FREE & wb.key = slot.key "matched entry drained before the write stage";
      mshr[m].state := M_WAIT_COPY;
      if !FIX_KEEP_LIVE then wb.superseded := true; endif;
      wb.forward := true;
    else
      mshr[m].state := M_WAIT_R;
    endif;
  else
  endswitch;
end;

-- One clock cycle

procedure gradacc_step();
begin
  for r: rmw_t do
    switch rmw[r].state
    case R_STAGE1: rmw[r].state := R_STAGE2;
    case R_STAGE2: rmw[r].state := R_STAGE3;
    case R_STAGE3:
      rmw[r].state := R_DONE;
      rmw[r].data.value := next(rmw[r].data.value);
      if !rmw[r].queued then
        enqueue(Q_WRITE, 0, r, 0);
        rmw[r].queued := true;
      endif;
    else
    endswitch;
  endfor;

  -- take the forwarded result of the update ahead
  for r: rmw_t do
    if rmw[r].state = R_WAIT_FORWARD then take_forward(r); endif;
  endfor;
end;

procedure slot_step(req: req_t; ret: retire_t);
var op: op_t; k: key_t; m: mshr_t; found: boolean;
begin
  -- finish the current slot
  if slot.active then
    if slot.phase = 3 then
      write_back_decision();
      undefine slot;
      slot.active := false;
    else
      slot.phase := slot.phase + 1;
    endif;
    return;
  endif;

  -- start a slot with the retirement first
  found := false;
  if ret != RET_NONE then
    for n: mshr_t do
      if !found & retire_ready(n) & !retire_waits(n, ret = RET_ADMIT) then found := true; m := n; endif;
    endfor;
  endif;
  if !found & req = REQ_NONE then return; endif;
  if found then retire(m, ret = RET_ADMIT); endif;

  slot.active := true;
  slot.phase := 0;
  slot.decision := D_NONE;
  if req != REQ_NONE then
    if req = REQ_LOOKUP0 | req = REQ_LOOKUP1 then op := LOOKUP; else op := UPDATE; endif;
    if req = REQ_LOOKUP0 | req = REQ_UPDATE0 then k := 0; else k := 1; endif;
    decide(op, k);
  endif;
end;

function may_issue(req: req_t): boolean;
begin
  return req = REQ_NONE
       | !draining & rows_used < NROW & mshr_free_count() > 0 & qlen + 4 <= NQ
         & (exists r: rmw_t do rmw[r].state = R_FREE endexists);
end;

ruleset req: req_t; ret: retire_t do
  rule "clock"
    may_issue(req) & (req = REQ_NONE | !slot.active)
  ==>
  begin
    gradacc_step();
    slot_step(req, ret);
  end;
end;

-- Data bank, in order with the read-modify-write placeholder

rule "bank serves its queue head"
  qlen > 0
  & (queue[0].kind != Q_WRITE | rmw[queue[0].rmw].state = R_DONE)
  & (queue[0].kind != Q_FILL | (!FIX_HOLD_FILL | final(queue[0].mshr)))
==>
var e: qent_t; r: rmw_t; m: mshr_t;
begin
  e := queue[0];
  dequeue();
  switch e.kind
  case Q_READ:
    respond_lookup(row, e.expect);
    release_row();
  case Q_RMW_READ:
    r := e.rmw;
    assert rmw[r].state = R_WAIT_READ "read for an update not awaiting it";
    rmw[r].data := row;
    rmw[r].state := R_STAGE1;
  case Q_WRITE:
    r := e.rmw;
    if rmw[r].data.bad then
      -- uncorrectable input, drop the update
      truth[rmw[r].key] := prev(truth[rmw[r].key]);
    else
      row := rmw[r].data;
    endif;
    release_row();
    free_rmw(r);
  case Q_VICTIM:
    assert wb.state = E_COPYIN "victim read without an entry";
    wb.data := row;
    wb.state := E_FULL;
  case Q_FILL:
    m := e.mshr;
    row := mshr[m].data;
    mshr[m].install := false;
    try_free(m);
  endswitch;
end;

-- MSHR fills and replay

ruleset m: mshr_t do
  -- An AR is checked against the poison store when it leaves its hold.
  -- A new MSHR holds its AR and the POISON answers of a cancelled AR while a
  -- closed MSHR of its key is still valid.
  rule "AR cancelled for a poisoned key"
    FIX_POISON_AT_AR & mshr[m].state = M_WAIT_R & poisoned[mshr[m].key] & !mshr[m].behind
  ==>
  begin
    fail(m);
  end;

  -- The allocating request may be served from the R beats on their way into
  -- the buffer, before any later waiter can read it, or left for the replay
  -- when the replay queue has no room.
  ruleset on_the_way: boolean do
  rule "R arrives"
    mshr[m].state = M_WAIT_R & !write_pending(mshr[m].key) & !mshr[m].behind
    & (!FIX_POISON_AT_AR | !poisoned[mshr[m].key])
    & (!on_the_way | mshr[m].count > 0)
  ==>
  begin
    mshr[m].state := M_FILLED;
    mshr[m].data.value := mem[mshr[m].key];
    mshr[m].data.bad := false;
    mshr[m].data.taint := false;
    if on_the_way then
      serve_head(m);
      try_free(m);
    endif;
  end;
  endruleset;

  rule "fill copies from the write-back entry"
    mshr[m].state = M_WAIT_COPY & wb.state = E_FULL & (!FIX_HOLD_COPY | !mshr[m].behind)
  ==>
  begin
    assert wb.forward & wb.key = mshr[m].key "copy from the wrong entry";
    wb.forward := false;
    if wb.data.bad then
      fail(m);
    else
      mshr[m].state := M_FILLED;
      mshr[m].data := wb.data;
    endif;
  end;

  rule "replay one waiter"
    mshr[m].state = M_FILLED & mshr[m].count > 0
  ==>
  begin
    serve_head(m);
    try_free(m);
  end;

  rule "row copied into the write-back entry"
    mshr[m].state != M_FREE & mshr[m].to_wb & final(m)
  ==>
  begin
    assert wb.state = E_COPYIN & wb.key = mshr[m].key "copy-out without its entry";
    wb.data := mshr[m].data;
    wb.state := E_FULL;
    mshr[m].to_wb := false;
    try_free(m);
  end;
end;

-- Write-back entry drains to HBM

rule "write-back entry written"
  wb.state = E_FULL & !wb.forward
==>
begin
  if wb.data.bad then
    poisoned[wb.key] := true;
  else
    mem[wb.key] := wb.data.value;
  endif;
  undefine wb;
  wb.state := E_FREE;
end;

rule "uncorrectable word appears in the row"
  !draining & way_valid & !isundefined(row.bad) & injected < NINJECT
==>
begin
  row.bad := true;
  injected := injected + 1;
end;

-- Initial state

startstate
begin
  way_valid := false;
  undefine way_key;
  undefine way_dirty;
  way_reserved := false;
  undefine row;
  undefine queue;
  qlen := 0;
  for r: rmw_t do undefine rmw[r]; rmw[r].state := R_FREE; endfor;
  for m: mshr_t do undefine mshr[m]; mshr[m].state := M_FREE; endfor;
  undefine wb;
  wb.state := E_FREE;
  undefine slot;
  slot.active := false;
  for k: key_t do
    mem[k] := 0;
    truth[k] := 0;
    poisoned[k] := false;
  endfor;
  rows_used := 0;
  injected := 0;
  draining := false;
end;

-- Ownership

-- A live entry may sit beside the MSHR that copies from it, which never waits
-- for R.
invariant "key in one live place besides its entry"
  forall k: key_t do
    (way_valid & way_key = k -> !mshr_match(k))
    & (forall m: mshr_t do
         (wb_live(k) & mshr[m].state != M_FREE & mshr[m].key = k) -> mshr[m].state != M_WAIT_R
       endforall)
    & (forall m: mshr_t do forall n: mshr_t do
         (m != n & mshr[m].state != M_FREE & mshr[n].state != M_FREE
          & mshr[m].key = k & mshr[n].key = k) -> (mshr[m].closed | mshr[n].closed)
       endforall endforall)
  endforall;

-- A slot that matched the entry holds it from its read stage to its write stage.
invariant "unsent entry answers its key"
  forall k: key_t do
    (write_pending(k) & !(way_valid & way_key = k) & !mshr_match(k)
     & !(slot.active & slot.decision = D_WB & slot.key = k)) -> wb_live(k)
  endforall;

invariant "no miss waits behind an unsent entry"
  forall m: mshr_t do
    mshr[m].state = M_WAIT_R -> !write_pending(mshr[m].key)
  endforall;

invariant "one forwarding source per update"
  forall r: rmw_t do rmw[r].state = R_WAIT_FORWARD -> rmw[rmw[r].source].state != R_FREE endforall;

-- Progress

function idle(): boolean;
begin
  return rows_used = 0 & qlen = 0 & !slot.active & wb.state = E_FREE
       & (forall m: mshr_t do mshr[m].state = M_FREE endforall)
       & (forall r: rmw_t do rmw[r].state = R_FREE endforall);
end;

rule "host stops issuing"
  !draining
==>
begin
  draining := true;
end;

rule "block is idle, host resumes"
  draining & idle()
==>
begin
  draining := false;
end;
