-- Row-state protocol model

const
  NKEY: 2;
  NVAL: 2;
  NMSHR: 2;
  NROW: 2;
  NWB: 2;
  NTRK: 2;
  NPOISON: 1;
  NINJECT: 1;

  -- Each fix can be set false to reproduce the fault it removes.
  FIX_HOLD_AR: true;
  FIX_SUPERSEDE_OLDER: true;
  FIX_CANCEL_HELD: true;
  FIX_COPY_POISON: true;
  FIX_CLEAR_DROPS_CLEAN: true;
  FIX_KEEP_LIVE: true;

type
  key_t: 0..NKEY-1;
  val_t: 0..NVAL-1;
  mshr_t: scalarset(NMSHR);
  wb_t: scalarset(NWB);
  trk_t: scalarset(NTRK);
  op_t: enum { LOOKUP, UPDATE };
  axi_t: enum { OKAY, SLVERR };
  status_t: enum { ST_OKAY, ST_POISON };

  waiter_t: record
    op: op_t;
    expect: val_t;
  end;

  mstate_t: enum { M_FREE, M_AR, M_AR_SENT, M_COPY, M_FILLED, M_FAILED };
  mshr_rec: record
    state: mstate_t;
    key: key_t;
    has_way: boolean;
    source: wb_t;
    data: val_t;
    bad: boolean;
    changed: boolean;
    count: 0..NROW;
    waiter: array [0..NROW-1] of waiter_t;
  end;

  -- E_SENT: W beats sent, entry kept until its forward copy is done
  estate_t: enum { E_FREE, E_COPYIN, E_FULL, E_SENT };
  wb_rec: record
    state: estate_t;
    key: key_t;
    data: val_t;
    bad: boolean;
    superseded: boolean;
    forward: boolean;
    age: 0..NWB-1;
  end;

  trk_rec: record
    busy: boolean;
    key: key_t;
  end;

  way_rec: record
    valid: boolean;
    key: key_t;
    data: val_t;
    dirty: boolean;
    bad: boolean;
    reserved: boolean;
  end;

  ar_msg: record valid: boolean; key: key_t; end;
  aw_msg: record valid: boolean; key: key_t; data: val_t; end;

var
  way: way_rec;
  mshr: array [mshr_t] of mshr_rec;
  wb: array [wb_t] of wb_rec;
  trk: array [trk_t] of trk_rec;
  ar_net: array [mshr_t] of ar_msg;
  aw_net: array [trk_t] of aw_msg;
  mem: array [key_t] of val_t;
  poisoned: array [key_t] of boolean;
  table_poisoned: boolean;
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

function mshr_open(k: key_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].key = k endexists;
end;

function mshr_free(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FREE endexists;
end;

function wb_free(): boolean;
begin
  return exists e: wb_t do wb[e].state = E_FREE endexists;
end;

function wb_used(): 0..NWB;
var n: 0..NWB;
begin
  n := 0;
  for e: wb_t do if wb[e].state != E_FREE then n := n + 1; endif; endfor;
  return n;
end;

-- An entry matches its key until its last W beat is sent or a newer entry of
-- the key is placed.
function wb_live(e: wb_t; k: key_t): boolean;
begin
  return (wb[e].state = E_COPYIN | wb[e].state = E_FULL) & wb[e].key = k & !wb[e].superseded;
end;

function wb_unsent(k: key_t): boolean;
begin
  return exists e: wb_t do (wb[e].state = E_COPYIN | wb[e].state = E_FULL) & wb[e].key = k endexists;
end;

function wb_match(k: key_t): boolean;
begin
  return exists e: wb_t do wb_live(e, k) endexists;
end;

-- A write is pending from copy-in until its B, superseded entries included.
function write_pending(k: key_t): boolean;
begin
  return (exists e: wb_t do (wb[e].state = E_COPYIN | wb[e].state = E_FULL) & wb[e].key = k endexists)
       | (exists t: trk_t do trk[t].busy & trk[t].key = k endexists);
end;

function older_write(e: wb_t): boolean;
begin
  return (exists f: wb_t do f != e & (wb[f].state = E_COPYIN | wb[f].state = E_FULL)
                            & wb[f].key = wb[e].key & wb[f].age < wb[e].age endexists)
       | (exists t: trk_t do trk[t].busy & trk[t].key = wb[e].key endexists);
end;

function key_poisoned(k: key_t): boolean;
begin
  return poisoned[k] | table_poisoned;
end;

function waiters(): 0..NROW*NMSHR;
var n: 0..NROW*NMSHR;
begin
  n := 0;
  for m: mshr_t do if mshr[m].state != M_FREE & !isundefined(mshr[m].count) then n := n + mshr[m].count; endif; endfor;
  return n;
end;

-- Responses

procedure respond(op: op_t; status: status_t; value: val_t; bad: boolean; expect: val_t);
begin
  if op = LOOKUP & status = ST_OKAY then
    assert !bad "uncorrectable data returned as OKAY";
    assert value = expect "lookup data differs from acceptance order";
  endif;
end;

procedure release_rows(n: 0..NROW);
begin
  assert rows_used >= n "response row count";
  rows_used := rows_used - n;
end;

-- Write-back entries

procedure free_wb(e: wb_t);
begin
  for f: wb_t do
    if wb[f].state != E_FREE & wb[f].age > wb[e].age then wb[f].age := wb[f].age - 1; endif;
  endfor;
  undefine wb[e];
  wb[e].state := E_FREE;
end;

procedure place_wb(k: key_t; v: val_t; bad: boolean);
var done: boolean;
begin
  -- supersede older entries of the key
  if FIX_SUPERSEDE_OLDER then
    for f: wb_t do
      if wb[f].state != E_FREE & wb[f].key = k then wb[f].superseded := true; endif;
    endfor;
  endif;

  done := false;
  for e: wb_t do
    if !done & wb[e].state = E_FREE then
      wb[e].state := E_COPYIN;
      wb[e].key := k;
      wb[e].data := v;
      wb[e].bad := bad;
      wb[e].superseded := false;
      wb[e].forward := false;
      wb[e].age := wb_used() - 1;
      done := true;
    endif;
  endfor;
  assert done "no free write-back entry";
end;

-- MSHRs

procedure free_mshr(m: mshr_t);
begin
  if mshr[m].has_way then way.reserved := false; endif;
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure append_waiter(m: mshr_t; op: op_t; expect: val_t);
begin
  mshr[m].waiter[mshr[m].count].op := op;
  if op = LOOKUP then mshr[m].waiter[mshr[m].count].expect := expect; endif;
  mshr[m].count := mshr[m].count + 1;
end;

-- Replay waiters from the fill buffer.
procedure replay(m: mshr_t);
begin
  for i: 0..NROW-1 do
    if i < mshr[m].count then
      if mshr[m].waiter[i].op = LOOKUP then
        respond(LOOKUP, ST_OKAY, mshr[m].data, mshr[m].bad, mshr[m].waiter[i].expect);
      else
        mshr[m].data := next(mshr[m].data);
        mshr[m].changed := true;
      endif;
    endif;
  endfor;
  release_rows(mshr[m].count);
  mshr[m].count := 0;
  undefine mshr[m].waiter;
end;

procedure fill(m: mshr_t; v: val_t; bad: boolean);
begin
  mshr[m].state := M_FILLED;
  mshr[m].data := v;
  mshr[m].bad := bad;
  mshr[m].changed := false;
  replay(m);
end;

-- Fill error: every waiter gets POISON and dropped updates leave the truth.
procedure fail(m: mshr_t);
var k: key_t;
begin
  k := mshr[m].key;
  for i: 0..NROW-1 do
    if i < mshr[m].count then
      if mshr[m].waiter[i].op = UPDATE then truth[k] := prev(truth[k]); endif;
    endif;
  endfor;
  release_rows(mshr[m].count);
  mshr[m].count := 0;
  undefine mshr[m].waiter;
  mshr[m].state := M_FAILED;
  undefine mshr[m].data;
  undefine mshr[m].bad;
  undefine mshr[m].changed;
end;

procedure poison_key(k: key_t);
var n: 0..NKEY;
begin
  n := 0;
  for j: key_t do if poisoned[j] then n := n + 1; endif; endfor;
  if poisoned[k] then
    -- already held
  elsif n < NPOISON then
    poisoned[k] := true;
  else
    table_poisoned := true;
  endif;

  -- cancel fills held behind the failed write
  if FIX_CANCEL_HELD then
    for m: mshr_t do
      if mshr[m].state = M_AR & mshr[m].key = k then fail(m); endif;
    endfor;
  endif;
end;

procedure alloc_mshr(k: key_t; op: op_t; var slot: mshr_t);
var done: boolean;
begin
  done := false;
  for m: mshr_t do
    if !done & mshr[m].state = M_FREE then
      mshr[m].state := M_AR;
      mshr[m].key := k;
      mshr[m].has_way := !way.reserved;
      way.reserved := true;
      mshr[m].count := 0;
      append_waiter(m, op, truth[k]);
      slot := m;
      done := true;
    endif;
  endfor;
  assert done "no free MSHR at decision";
end;

procedure accept(k: key_t; op: op_t);
begin
  rows_used := rows_used + 1;
  if op = UPDATE then truth[k] := next(truth[k]); endif;
end;

-- A retirement that needs a write-back entry waits for one.
function retire_waits(m: mshr_t; admit: boolean): boolean;
var install: boolean;
begin
  install := admit & mshr[m].has_way;
  if install & way.valid & way.dirty & !wb_free() then
    return mshr[m].changed;
  endif;
  if !install & mshr[m].changed & !wb_free() then
    return true;
  endif;
  return false;
end;

-- Requests, one decision per slot, in table order

ruleset k: key_t; op: op_t do

  rule "request merges into MSHR"
    !draining & rows_used < NROW & mshr_free() & mshr_open(k)
  ==>
  var expect: val_t;
  begin
    expect := truth[k];
    for m: mshr_t do
      if mshr[m].state != M_FREE & mshr[m].key = k then
        if mshr[m].state = M_FAILED then
          -- fill already failed, answer POISON
        else
          accept(k, op);
          append_waiter(m, op, expect);
          if mshr[m].state = M_FILLED then replay(m); endif;
        endif;
      endif;
    endfor;
  end;

  rule "request to poisoned key"
    !draining & rows_used < NROW & mshr_free() & !mshr_open(k) & key_poisoned(k)
  ==>
  begin
    -- POISON response, update dropped
  end;

  rule "request hits"
    !draining & rows_used < NROW & mshr_free() & !mshr_open(k) & !key_poisoned(k)
    & way.valid & way.key = k
  ==>
  begin
    if way.bad then
      -- uncorrectable word, POISON and update dropped
    elsif op = LOOKUP then
      respond(LOOKUP, ST_OKAY, way.data, way.bad, truth[k]);
    else
      truth[k] := next(truth[k]);
      way.data := next(way.data);
      way.dirty := true;
    endif;
  end;

  ruleset e: wb_t do
    rule "request matches write-back entry"
      !draining & rows_used < NROW & mshr_free() & !mshr_open(k) & !key_poisoned(k)
      & !(way.valid & way.key = k) & wb_live(e, k)
    ==>
    var m: mshr_t;
    begin
      assert !wb[e].forward "entry matched while its forward copy runs";
      accept(k, op);
      alloc_mshr(k, op, m);
      mshr[m].state := M_COPY;
      mshr[m].source := e;
      -- hold the entry for the copy only, so that it keeps answering the key
      if !FIX_KEEP_LIVE then wb[e].superseded := true; endif;
      wb[e].forward := true;
    end;
  end;

  rule "request misses"
    !draining & rows_used < NROW & mshr_free() & !mshr_open(k) & !key_poisoned(k)
    & !(way.valid & way.key = k) & !wb_match(k)
  ==>
  var m: mshr_t;
  begin
    accept(k, op);
    alloc_mshr(k, op, m);
  end;

end;

-- MSHR fill and retirement

ruleset m: mshr_t do

  rule "AR issues"
    mshr[m].state = M_AR & (!FIX_HOLD_AR | !write_pending(mshr[m].key))
  ==>
  begin
    mshr[m].state := M_AR_SENT;
    ar_net[m].valid := true;
    ar_net[m].key := mshr[m].key;
  end;

  rule "fill copies from write-back entry"
    mshr[m].state = M_COPY
    & (wb[mshr[m].source].state = E_FULL | wb[mshr[m].source].state = E_SENT)
  ==>
  var e: wb_t;
  begin
    e := mshr[m].source;
    assert wb[e].forward & wb[e].key = mshr[m].key "forward copy from wrong entry";
    if wb[e].bad & FIX_COPY_POISON then
      fail(m);
    else
      fill(m, wb[e].data, wb[e].bad);
    endif;
    wb[e].forward := false;
    if wb[e].state = E_SENT then free_wb(e); endif;
  end;

  rule "failed MSHR retires"
    mshr[m].state = M_FAILED
  ==>
  begin
    free_mshr(m);
  end;

  ruleset admit: boolean do
    rule "filled MSHR retires"
      mshr[m].state = M_FILLED
      & (admit | !(mshr[m].has_way & !way.valid))
      & !retire_waits(m, admit)
    ==>
    var k: key_t; install: boolean;
    begin
      k := mshr[m].key;
      install := admit & mshr[m].has_way;

      -- evict a dirty victim, or give up the way when no entry is free
      if install & way.valid & way.dirty then
        if wb_free() then
          place_wb(way.key, way.data, way.bad);
        else
          install := false;
        endif;
      endif;

      if install then
        way.valid := true;
        way.key := k;
        way.data := mshr[m].data;
        way.dirty := mshr[m].changed;
        way.bad := mshr[m].bad;
      elsif mshr[m].changed then
        place_wb(k, mshr[m].data, mshr[m].bad);
      endif;
      free_mshr(m);
    end;
  end;

end;

-- Write-back entries

ruleset e: wb_t do

  rule "victim read completes"
    wb[e].state = E_COPYIN
  ==>
  begin
    wb[e].state := E_FULL;
  end;

  ruleset t: trk_t do
    rule "AW and W issue"
      wb[e].state = E_FULL & !wb[e].bad & !older_write(e) & !trk[t].busy
    ==>
    begin
      trk[t].busy := true;
      trk[t].key := wb[e].key;
      aw_net[t].valid := true;
      aw_net[t].key := wb[e].key;
      aw_net[t].data := wb[e].data;
      if wb[e].forward then
        wb[e].state := E_SENT;
      else
        free_wb(e);
      endif;
    end;
  end;

  rule "write suppressed for uncorrectable word"
    wb[e].state = E_FULL & wb[e].bad & !older_write(e) & !wb[e].forward
  ==>
  var k: key_t;
  begin
    k := wb[e].key;
    free_wb(e);
    poison_key(k);
  end;

end;

-- HBM serves reads and writes in any order

ruleset m: mshr_t; resp: axi_t do
  rule "HBM serves AR, R arrives"
    ar_net[m].valid
  ==>
  var k: key_t;
  begin
    assert mshr[m].state = M_AR_SENT "R for an MSHR not awaiting it";
    k := ar_net[m].key;
    undefine ar_net[m];
    ar_net[m].valid := false;
    if resp = OKAY then
      fill(m, mem[k], false);
    else
      fail(m);
    endif;
  end;
end;

ruleset t: trk_t; resp: axi_t do
  rule "HBM serves AW and W, B arrives"
    aw_net[t].valid
  ==>
  var k: key_t;
  begin
    assert trk[t].busy "B for a tracker entry not awaiting it";
    k := trk[t].key;
    if resp = OKAY then mem[k] := aw_net[t].data; endif;
    undefine aw_net[t];
    aw_net[t].valid := false;
    undefine trk[t];
    trk[t].busy := false;
    if resp = SLVERR then poison_key(k); endif;
  end;
end;

-- Maintenance and faults

rule "flush copies the dirty row"
  way.valid & way.dirty & wb_free()
==>
begin
  place_wb(way.key, way.data, way.bad);
  way.dirty := false;
end;

rule "uncorrectable word appears in the resident row"
  !draining & way.valid & !way.bad & injected < NINJECT
==>
begin
  way.bad := true;
  injected := injected + 1;
end;

-- Clearing a record drops a clean resident copy, so the row reads as HBM's copy
-- unless a dirty copy is resident.
procedure clear_key(k: key_t);
begin
  poisoned[k] := false;
  if FIX_CLEAR_DROPS_CLEAN & way.valid & way.key = k & !way.dirty then
    undefine way.key;
    undefine way.data;
    undefine way.dirty;
    undefine way.bad;
    way.valid := false;
  endif;
  if way.valid & way.key = k & !way.bad then truth[k] := way.data; else truth[k] := mem[k]; endif;
end;

ruleset k: key_t do
  rule "software clears a poisoned key"
    !draining & poisoned[k] & !table_poisoned & !mshr_open(k) & !write_pending(k)
  ==>
  begin
    clear_key(k);
  end;
end;

rule "software clears a poisoned table"
  !draining & table_poisoned & (forall k: key_t do !mshr_open(k) & !write_pending(k) endforall)
==>
begin
  table_poisoned := false;
  for k: key_t do clear_key(k); endfor;
end;

-- Initial state

startstate
begin
  undefine way;
  way.valid := false;
  way.reserved := false;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    undefine ar_net[m];
    ar_net[m].valid := false;
  endfor;
  for e: wb_t do
    undefine wb[e];
    wb[e].state := E_FREE;
  endfor;
  for t: trk_t do
    undefine trk[t];
    trk[t].busy := false;
    undefine aw_net[t];
    aw_net[t].valid := false;
  endfor;
  for k: key_t do
    mem[k] := 0;
    truth[k] := 0;
    poisoned[k] := false;
  endfor;
  table_poisoned := false;
  rows_used := 0;
  injected := 0;
  draining := false;
end;

-- Ownership and order

-- A live entry may sit beside the resident row (flushed, or placed from the
-- entry) and beside the MSHR that copies from it.
invariant "key in one live place besides its entry"
  forall k: key_t do
    (way.valid & way.key = k -> !mshr_open(k))
    & (forall e: wb_t do forall m: mshr_t do
         (wb_live(e, k) & mshr[m].state != M_FREE & mshr[m].key = k)
         -> ((mshr[m].state = M_COPY | mshr[m].state = M_FILLED | mshr[m].state = M_FAILED)
             & !isundefined(mshr[m].source) & mshr[m].source = e)
       endforall endforall)
    & (forall e: wb_t do forall f: wb_t do
         (e != f & wb_live(e, k) & wb_live(f, k)) -> false endforall endforall)
  endforall;

invariant "unsent entry answers its key"
  forall k: key_t do
    (wb_unsent(k) & !(way.valid & way.key = k) & !mshr_open(k)) -> wb_match(k)
  endforall;

invariant "no miss waits behind an unsent entry"
  forall m: mshr_t do
    mshr[m].state = M_AR -> !wb_unsent(mshr[m].key)
  endforall;

invariant "victim reserved by exactly one MSHR"
  way.reserved = (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].has_way endexists)
  & (forall m: mshr_t do forall n: mshr_t do
       (m != n & mshr[m].state != M_FREE & mshr[n].state != M_FREE) -> !(mshr[m].has_way & mshr[n].has_way)
     endforall endforall);

invariant "tracker holds one write per key"
  forall t: trk_t do forall u: trk_t do
    (t != u & trk[t].busy & trk[u].busy) -> trk[t].key != trk[u].key
  endforall endforall;

invariant "HBM never holds a read and a write of one key"
  forall m: mshr_t do forall t: trk_t do
    (ar_net[m].valid & aw_net[t].valid) -> ar_net[m].key != aw_net[t].key
  endforall endforall;

invariant "response rows match waiters"
  rows_used = waiters();

-- Progress

-- While the host is stopped every rule moves an entry or a message forward, so
-- a state that cannot reach idle is reported as a deadlock.
function idle(): boolean;
begin
  return rows_used = 0
       & (forall m: mshr_t do mshr[m].state = M_FREE endforall)
       & (forall e: wb_t do wb[e].state = E_FREE endforall)
       & (forall t: trk_t do !trk[t].busy endforall);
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
