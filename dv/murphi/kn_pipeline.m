-- Dispatch, retire and fill pipeline

const
  NFLOW : 2;
  NPKT : 3;
  NTHR : 2;
  NLOCK : 3;
  NWAY : 1;
  NFQ : 1;
  NWB : 3;
  NRD : 2;
  MAXVER : 5;
  ERROR_BUDGET : 1;
  BUCKET_SLOTS : 2;
  NPEND : 2;
  -- Partner commands and decision slots run in copies of this model (see run_models.sh)
  PARTNER : false;
  DECISION_SLOTS : 0;

  FIX_DR1 : true;
  FIX_DR2 : true;
  FIX_DR3 : true;
  FIX_DR4 : true;
  FIX_DR9 : true;
  FIX_DR12 : true;
  FIX_KEY_COMPARE : true;
  FIX_PARTNER_EARLY : true;
  FIX_BUCKET_HOLD : true;

type
  Flow : 0..NFLOW-1;
  Pkt : 0..NPKT-1;
  Count : 0..NPKT;
  Thr : 0..NTHR-1;
  LockId : 0..NLOCK-1;
  LockSel : 0..NLOCK;
  Way : 0..NWAY-1;
  WaySel : 0..NWAY;
  FqId : 0..NFQ-1;
  FqSel : 0..NFQ;
  WbId : 0..NWB-1;
  WbCount : 0..NWB;
  RdId : 0..NRD-1;
  RdSel : 0..NRD;
  Ver : 0..MAXVER;
  PendId : 0..NPEND-1;
  PendCount : 0..NPEND;

  -- A line with valid false is a deleted entry
  Line : record
    key : Flow;
    valid : boolean;
    ver : Ver;
  end;

  Status : enum { FOUND, NOT_FOUND };
  Disp : enum { D_WRITE, D_DISCARD, D_INSERT, D_DELETE, D_KILL };
  Handoff : enum { H_LINE, H_NO_ENTRY, H_RELOOKUP };
  PktState : enum { P_IDLE, P_INPUT, P_LOCK, P_WAIT, P_STATE, P_MISS, P_READY,
                    P_RUN, P_RETIRE, P_DECIDE, P_PARTNER, P_COMMAND, P_DONE };
  Event : enum { E_NONE, E_ARRIVE, E_DONE, E_KILL, E_FAIL, E_READ, E_WRITE, E_DECIDE };

  PktFifo : record
    n : Count;
    q : array [Pkt] of Pkt;
  end;

  Context : record
    st : PktState;
    flow : Flow;
    owner : boolean;
    lock : LockId;
    status : Status;
    line : Line;
    thr : Thr;
    -- A pair command runs in the context of the packet that made it
    command : boolean;
    recorded : boolean;
    after : array [Pkt] of boolean;
  end;

  LockEntry : record
    valid : boolean;
    hash : Flow;
    owner : Pkt;
    n : Count;
    w : array [Pkt] of Pkt;
  end;

  LockTable : array [LockId] of LockEntry;

  -- An operation in the lock pipeline, with what its first stage read
  LockOp : record
    valid : boolean;
    release : boolean;
    pkt : Pkt;
    -- The releasing flow, because a pair command takes over the context on the partner key
    flow : Flow;
    hand : Handoff;
    line : Line;
    hit : boolean;
    entry : LockId;
    read : LockEntry;
  end;

  CacheLine : record
    valid : boolean;
    dirty : boolean;
    pin : boolean;
    line : Line;
  end;

  WbEntry : record
    line : Line;
    done : boolean;
  end;

  ReadSlot : record
    busy : boolean;
    pkt : Pkt;
    data : Line;
    patch : array [WbId] of boolean;
  end;

  RetireBus : record
    valid : boolean;
    pkt : Pkt;
    disp : Disp;
    bank : Line;
    pair : boolean;
    -- An insert at the head that waits for its decision there
    sent : boolean;
  end;

  -- An insert sent to the cache and waiting for its decision, in retire order
  Pending : record
    pkt : Pkt;
    line : Line;
    pair : boolean;
    decided : boolean;
    ok : boolean;
  end;

var
  lock_alias : boolean;
  -- Flows in one bucket or in two, and a slot of bucket 0 held by a flow that sends nothing
  split : boolean;
  third : boolean;
  arrived : Count;
  errors : 0..ERROR_BUDGET;
  drained : boolean;
  ctx : array [Pkt] of Context;
  thr_busy : array [Thr] of boolean;
  thr_dead : array [Thr] of boolean;
  thr_pkt : array [Thr] of Pkt;
  input_q : PktFifo;
  state_q : PktFifo;
  ready_q : PktFifo;
  partner_q : PktFifo;
  command_q : PktFifo;
  lck : LockTable;
  lk2 : LockOp;
  rb : RetireBus;
  way : array [Way] of CacheLine;
  fq : array [FqId] of CacheLine;
  wb : array [WbId] of WbEntry;
  wb_n : WbCount;
  rd : array [RdId] of ReadSlot;
  dram : array [Flow] of Line;
  ref_exists : array [Flow] of boolean;
  ref_ver : array [Flow] of Ver;
  slot_held : array [Flow] of boolean;
  pend : array [PendId] of Pending;
  pend_n : PendCount;

-- Helpers

function lock_hash(f : Flow) : Flow;
begin
  if lock_alias then
    return 0;
  end;
  return f;
end;

function bucket_of(f : Flow) : Flow;
begin
  if split then
    return f;
  end;
  return 0;
end;

function bucket_room(b : Flow) : boolean;
var n : 0..NFLOW + 1;
begin
  n := 0;
  if third & b = 0 then
    n := 1;
  end;
  for f : Flow do
    if slot_held[f] & bucket_of(f) = b then
      n := n + 1;
    end;
  end;
  return n < BUCKET_SLOTS;
end;

function undecided_in(b : Flow) : boolean;
begin
  return exists i : PendId do
    i < pend_n & !pend[i].decided & bucket_of(pend[i].line.key) = b
  end;
end;

procedure pend_remove(i : PendId);
begin
  for j : PendId do
    if j >= i & j + 1 < pend_n then
      pend[j] := pend[j + 1];
    end;
  end;
  pend_n := pend_n - 1;
  undefine pend[pend_n];
end;

procedure push(var f : PktFifo; p : Pkt);
begin
  f.q[f.n] := p;
  f.n := f.n + 1;
end;

procedure push_front(var f : PktFifo; p : Pkt);
begin
  for i := NPKT - 1 to 1 by -1 do
    if i <= f.n then
      f.q[i] := f.q[i - 1];
    end;
  end;
  f.q[0] := p;
  f.n := f.n + 1;
end;

procedure pop(var f : PktFifo);
begin
  for i : Pkt do
    if i + 1 < f.n then
      f.q[i] := f.q[i + 1];
    end;
  end;
  f.n := f.n - 1;
  undefine f.q[f.n];
end;

function way_of(f : Flow) : WaySel;
begin
  for v : Way do
    if way[v].valid & way[v].line.key = f then
      return v;
    end;
  end;
  return NWAY;
end;

function fq_of(f : Flow) : FqSel;
begin
  for i : FqId do
    if fq[i].valid & fq[i].line.key = f then
      return i;
    end;
  end;
  return NFQ;
end;

function fq_free() : FqSel;
begin
  for i : FqId do
    if !fq[i].valid then
      return i;
    end;
  end;
  return NFQ;
end;

function victim() : WaySel;
begin
  for v : Way do
    if !way[v].valid then
      return v;
    end;
  end;
  for v : Way do
    if !way[v].pin then
      return v;
    end;
  end;
  return NWAY;
end;

function wb_newest(f : Flow) : WbCount;
var n : WbCount;
begin
  n := NWB;
  for i : WbId do
    if i < wb_n then
      if wb[i].line.key = f then
        n := i;
      end;
    end;
  end;
  return n;
end;

function rd_free() : RdSel;
begin
  for r : RdId do
    if !rd[r].busy then
      return r;
    end;
  end;
  return NRD;
end;

function read_pending(i : WbId) : boolean;
begin
  return exists r : RdId do rd[r].busy & rd[r].patch[i] end;
end;

procedure wb_push(l : Line);
begin
  assert wb_n < NWB "write buffer overflow";
  wb[wb_n].line := l;
  wb[wb_n].done := false;
  for r : RdId do
    if rd[r].busy then
      rd[r].patch[wb_n] := ctx[rd[r].pkt].flow = l.key;
    end;
  end;
  wb_n := wb_n + 1;
end;

procedure wb_remove(i : WbId);
begin
  for j : WbId do
    if j >= i & j + 1 < wb_n then
      wb[j] := wb[j + 1];
      for r : RdId do
        if rd[r].busy then
          rd[r].patch[j] := rd[r].patch[j + 1];
        end;
      end;
    end;
  end;
  wb_n := wb_n - 1;
  undefine wb[wb_n];
  for r : RdId do
    if rd[r].busy then
      rd[r].patch[wb_n] := false;
    end;
  end;
end;

procedure wb_release();
begin
  for i := NWB - 1 to 0 by -1 do
    if i < wb_n then
      if wb[i].done & !read_pending(i) then
        wb_remove(i);
      end;
    end;
  end;
end;

-- Checks

procedure make_ready(p : Pkt; s : Status; l : Line);
var f : Flow;
begin
  f := ctx[p].flow;
  ctx[p].st := P_READY;
  ctx[p].status := s;
  undefine ctx[p].line;
  if s = FOUND then
    ctx[p].line := l;
    assert l.key = f "packet received another flow's state";
    assert l.valid & ref_exists[f] "packet received state of a deleted flow";
    assert l.ver = ref_ver[f] "packet received stale state";
  else
    assert !ref_exists[f] "existing flow dispatched as NOT_FOUND";
  end;

  -- A packet that arrived after a pair's packet had left must see the pair
  if PARTNER & !ctx[p].command then
    for q : Pkt do
      if ctx[p].after[q] then
        assert ctx[q].st = P_DONE "packet that arrived after its partner had left missed the partner command";
      end;
      ctx[p].after[q] := false;
    end;
  end;
  if ctx[p].command then
    ctx[p].st := P_COMMAND;
    push(command_q, p);
  else
    push(ready_q, p);
  end;
end;

procedure check_order(p : Pkt);
begin
  for q : Pkt do
    if q < p & ctx[q].st != P_IDLE & !ctx[q].command then
      if ctx[q].flow = ctx[p].flow then
        assert ctx[q].st = P_DONE "packet retired ahead of an earlier packet of its flow";
      end;
    end;
  end;
end;

procedure unpin(f : Flow);
var v : WaySel;
    i : FqSel;
begin
  v := way_of(f);
  i := fq_of(f);
  if v != NWAY then
    way[v].pin := false;
  end;
  if i != NFQ then
    fq[i].pin := false;
  end;
end;

-- Write a whole line at retire. Returns false when the retire must stall.
function retire_write(l : Line) : boolean;
var v : WaySel;
    i : FqSel;
begin
  i := fq_of(l.key);
  v := way_of(l.key);
  if i != NFQ then
    fq[i].line := l;
    fq[i].dirty := true;
    return true;
  end;
  if v != NWAY then
    way[v].line := l;
    way[v].dirty := true;
    return true;
  end;
  v := victim();
  if v != NWAY then
    if way[v].valid & way[v].dirty then
      if wb_n = NWB then
        return false;
      end;
      wb_push(way[v].line);
    end;
    way[v].valid := true;
    way[v].dirty := true;
    way[v].pin := true;
    way[v].line := l;
    return true;
  end;

  -- Write through the write buffer when every way is pinned
  if !FIX_DR12 | wb_n = NWB then
    return false;
  end;
  wb_push(l);
  return true;
end;

-- Free the thread of a retiring packet
procedure leave_thread(p : Pkt; kill : boolean);
begin
  if ctx[p].command then
    undefine ctx[p].status;
    undefine ctx[p].line;
    return;
  end;
  check_order(p);
  if !kill then
    thr_busy[ctx[p].thr] := false;
    undefine thr_pkt[ctx[p].thr];
  end;
  undefine ctx[p].thr;
  undefine ctx[p].status;
  undefine ctx[p].line;
end;

-- End a retire once its release is in the lock pipeline
procedure retire_end(p : Pkt; pair : boolean);
begin
  ctx[p].st := P_DONE;
  if ctx[p].command then
    ctx[p].command := false;
    ctx[p].recorded := false;
    return;
  end;

  -- The context becomes the pair command's. It takes the partner key when it enters the lock
  -- stage, after its packet's release.
  if pair then
    ctx[p].command := true;
    ctx[p].st := P_PARTNER;
    push(partner_q, p);
    if !FIX_PARTNER_EARLY then
      ctx[p].recorded := true;
    end;
  end;
end;

-- Send the insert at the head to the cache
procedure send_insert(p : Pkt);
begin
  pend[pend_n].pkt := p;
  pend[pend_n].line := rb.bank;
  pend[pend_n].pair := rb.pair;
  pend[pend_n].decided := false;
  pend_n := pend_n + 1;
  leave_thread(p, false);
  ctx[p].st := P_DECIDE;
end;

-- Release the lock of a decided insert. Returns false when its line write stalls.
function release_insert(var op : LockOp; i : PendId) : boolean;
var p : Pkt;
begin
  p := pend[i].pkt;
  undefine op;
  op.valid := true;
  op.release := true;
  op.pkt := p;
  op.flow := ctx[p].flow;
  if pend[i].ok then
    -- Without the fix an insert with a waiter goes to the waiter alone
    if FIX_DR2 | lck[ctx[p].lock].n = 0 then
      if !retire_write(pend[i].line) then
        return false;
      end;
    end;
    op.hand := H_LINE;
    op.line := pend[i].line;
  else
    op.hand := H_NO_ENTRY;
  end;
  retire_end(p, pend[i].pair);
  pend_remove(i);
  return true;
end;

-- Retire stage for a retire other than an insert. Returns false when it stalls.
function retire_stage(var op : LockOp) : boolean;
var p : Pkt;
    f : Flow;
    s : Status;
    l : Line;
    e : LockId;
    v : WaySel;
    i : FqSel;
begin
  p := rb.pkt;
  f := ctx[p].flow;
  s := ctx[p].status;
  l := ctx[p].line;
  e := ctx[p].lock;
  undefine op;
  op.valid := true;
  op.release := true;
  op.pkt := p;
  op.flow := f;

  switch rb.disp
  case D_WRITE:
    -- Without the fix a write with a waiter goes to the waiter alone
    if FIX_DR2 | lck[e].n = 0 then
      if !retire_write(rb.bank) then
        return false;
      end;
    end;
    ref_exists[f] := true;
    ref_ver[f] := rb.bank.ver;
    op.hand := H_LINE;
    op.line := rb.bank;

  case D_DISCARD:
    if s = FOUND then
      op.hand := H_LINE;
      if FIX_DR2 then
        op.line := l;
      else
        op.line := rb.bank;
      end;
    else
      op.hand := H_NO_ENTRY;
    end;

  case D_DELETE:
    if wb_n = NWB then
      return false;
    end;
    v := way_of(f);
    i := fq_of(f);
    if v != NWAY then
      undefine way[v];
      way[v].valid := false;
    end;
    if i != NFQ then
      undefine fq[i];
      fq[i].valid := false;
    end;
    l.valid := false;
    wb_push(l);
    ref_exists[f] := false;
    slot_held[f] := false;
    if FIX_DR3 then
      op.hand := H_NO_ENTRY;
    else
      op.hand := H_LINE;
      op.line := ctx[p].line;
    end;

  case D_KILL:
    op.hand := H_RELOOKUP;

  case D_INSERT:
    error "insert in the retire stage";
  end;

  leave_thread(p, rb.disp = D_KILL);
  retire_end(p, rb.pair);
  return true;
end;

-- Retire queue head and decision slots. A decided slot takes the lock pipeline ahead of the
-- head. Returns true when the head has left.
function retire_cycle(var op : LockOp; pick : PendId) : boolean;
var i : PendCount;
begin
  undefine op;
  op.valid := false;

  -- Decided slot, the chosen one or else the oldest
  if DECISION_SLOTS > 0 then
    i := NPEND;
    for j : PendId do
      if i = NPEND & j < pend_n then
        if pend[j].decided then
          i := j;
        end;
      end;
    end;
    if pick < pend_n then
      if pend[pick].decided then
        i := pick;
      end;
    end;
    if i != NPEND then
      if !release_insert(op, i) then
        undefine op;
        op.valid := false;
      end;
      return false;
    end;
  end;
  if !rb.valid then
    return false;
  end;

  -- Insert at the head: wait there for the decision, or move to a free slot unless an earlier
  -- insert of its bucket is undecided
  if rb.disp = D_INSERT then
    if DECISION_SLOTS = 0 then
      if !rb.sent then
        send_insert(rb.pkt);
        rb.sent := true;
        return false;
      end;
      if pend[0].decided then
        if release_insert(op, 0) then
          return true;
        end;
        undefine op;
        op.valid := false;
      end;
      return false;
    end;
    if pend_n < DECISION_SLOTS
       & (!FIX_BUCKET_HOLD | !undecided_in(bucket_of(ctx[rb.pkt].flow))) then
      send_insert(rb.pkt);
      return true;
    end;
    return false;
  end;

  if retire_stage(op) then
    return true;
  end;
  undefine op;
  op.valid := false;
  return false;
end;

-- Lock pipeline, second stage: write back what the first stage read
procedure lock_write(op : LockOp);
var p : Pkt;
    w : Pkt;
    e : LockId;
    x : LockEntry;
    k : Handoff;
begin
  p := op.pkt;
  x := op.read;
  e := op.entry;
  if !op.release then
    if op.hit then
      x.w[x.n] := p;
      x.n := x.n + 1;
      lck[e] := x;
      ctx[p].st := P_WAIT;
    else
      undefine lck[e];
      lck[e].valid := true;
      lck[e].hash := lock_hash(ctx[p].flow);
      lck[e].owner := p;
      lck[e].n := 0;
      ctx[p].owner := true;
      ctx[p].lock := e;
      ctx[p].st := P_STATE;
      push(state_q, p);
    end;
  else
    ctx[p].owner := false;
    undefine ctx[p].lock;
    if x.n = 0 then
      unpin(op.flow);
      undefine lck[e];
      lck[e].valid := false;
    else
      w := x.w[0];
      for i : Pkt do
        if i + 1 < x.n then
          x.w[i] := x.w[i + 1];
        end;
      end;
      x.n := x.n - 1;
      undefine x.w[x.n];
      x.owner := w;
      lck[e] := x;
      ctx[w].owner := true;
      ctx[w].lock := e;
      k := op.hand;
      if ctx[w].flow != op.flow then
        unpin(op.flow);
        if FIX_KEY_COMPARE then
          k := H_RELOOKUP;
        end;
      end;
      switch k
      case H_LINE:
        make_ready(w, FOUND, op.line);
      case H_NO_ENTRY:
        make_ready(w, NOT_FOUND, op.line);
      case H_RELOOKUP:
        ctx[w].st := P_STATE;
        push(state_q, w);
      end;
    end;
  end;
end;

-- Lock pipeline, first stage: CAM search by hash, or read of the releasing entry
procedure lock_read(var op : LockOp; t : LockTable);
var found : boolean;
begin
  if op.release then
    op.entry := ctx[op.pkt].lock;
    op.read := t[op.entry];
  else
    found := false;
    for e : LockId do
      if !found & t[e].valid & t[e].hash = lock_hash(ctx[op.pkt].flow) then
        found := true;
        op.hit := true;
        op.entry := e;
        op.read := t[e];
      end;
    end;
    if !found then
      op.hit := false;
      for e : LockId do
        if !found & !t[e].valid then
          found := true;
          op.entry := e;
        end;
      end;
      assert found "lock table full";
    end;
  end;
end;

-- State lookup for the head of the state queue. Returns false when it stalls.
function state_stage() : boolean;
var p : Pkt;
    f : Flow;
    v : WaySel;
    i : FqSel;
    w : WbCount;
    r : RdSel;
    use_wb : boolean;
begin
  p := state_q.q[0];
  f := ctx[p].flow;
  assert ctx[p].owner "state read without the lock";
  v := way_of(f);
  i := fq_of(f);
  w := wb_newest(f);

  -- Search the retire bus, fetch queue, cache, newest write-buffer entry, then DRAM
  if rb.valid then
    if ctx[rb.pkt].flow = f & (rb.disp = D_WRITE | rb.disp = D_INSERT) then
      error "state lookup met a retire of its own flow";
    end;
  end;
  if i != NFQ then
    fq[i].pin := true;
    make_ready(p, FOUND, fq[i].line);
    return true;
  end;
  use_wb := w != NWB & (v = NWAY | !FIX_DR4);
  if !use_wb & v != NWAY then
    way[v].pin := true;
    make_ready(p, FOUND, way[v].line);
    return true;
  end;
  if use_wb then
    if !wb[w].line.valid then
      make_ready(p, NOT_FOUND, wb[w].line);
      return true;
    end;
    i := fq_free();
    if i = NFQ then
      return false;
    end;
    fq[i].valid := true;
    fq[i].dirty := false;
    fq[i].pin := true;
    fq[i].line := wb[w].line;
    make_ready(p, FOUND, wb[w].line);
    return true;
  end;
  r := rd_free();
  if r = NRD then
    return false;
  end;
  rd[r].busy := true;
  rd[r].pkt := p;
  rd[r].data := dram[f];
  for j : WbId do
    rd[r].patch[j] := false;
  end;
  ctx[p].st := P_MISS;
  return true;
end;

-- Install the fetch queue head. Returns false when it waits.
function install_stage() : boolean;
var v : WaySel;
begin
  v := victim();
  if v != NWAY then
    if way[v].valid & way[v].dirty then
      if wb_n = NWB then
        return false;
      end;
      wb_push(way[v].line);
    end;
    way[v] := fq[0];
  else
    -- A fill that finds the set fully pinned is dropped, and dirty data goes to the write buffer
    if !FIX_DR12 | wb_n = NWB then
      return false;
    end;
    if fq[0].dirty then
      wb_push(fq[0].line);
    end;
  end;
  undefine fq[0];
  fq[0].valid := false;
  return true;
end;

-- One clock cycle

ruleset ev : Event; idx : 0..1; d : Disp; pair : boolean; partner_first : boolean;
        pick : PendId do
  rule "cycle"
    (pick = 0 | (DECISION_SLOTS > 0 & pick < pend_n & pend[pick].decided))
    & (!pair | (PARTNER & ev = E_DONE & (d = D_WRITE | d = D_INSERT | d = D_DISCARD)))
    & (!partner_first | (PARTNER & partner_q.n > 0 & input_q.n > 0))
    & ((ev = E_NONE & idx = 0 & d = D_WRITE)
    | (ev = E_ARRIVE & arrived < NPKT & d = D_WRITE)
    | ((ev = E_DONE | ev = E_KILL | ev = E_FAIL) & idx < NTHR & thr_busy[idx]
       & (ev = E_DONE | (errors < ERROR_BUDGET & d = D_WRITE)) & (ev != E_FAIL | !rb.valid))
    | (ev = E_READ & idx < NRD & rd[idx].busy & d = D_WRITE)
    | (ev = E_WRITE & idx = 0 & d = D_WRITE & exists i : WbId do i < wb_n & !wb[i].done end)
    | (ev = E_DECIDE & idx < pend_n & d = D_WRITE & !pend[idx].decided))
  ==>
  var p : Pkt;
      t : Thr;
      s : Status;
      rel : LockOp;
      done_ok : boolean;
      thread_event : boolean;
      old : LockTable;
      l : Line;
      i : FqSel;
      first : WbCount;
      f : Flow;
  begin
    -- Insert decision, in any order between the inserts in flight. It is taken before the
    -- retire stage so that a decided slot can enter the lock pipeline in the same cycle.
    if ev = E_DECIDE then
      f := pend[idx].line.key;
      for j : PendId do
        if j < idx & !pend[j].decided then
          assert bucket_of(pend[j].line.key) != bucket_of(f)
            "inserts of one bucket decided out of retire order";
        end;
      end;
      assert !slot_held[f] "insert of a flow that holds a slot";
      pend[idx].decided := true;
      pend[idx].ok := bucket_room(bucket_of(f));
      if pend[idx].ok then
        slot_held[f] := true;
        ref_exists[f] := true;
        ref_ver[f] := pend[idx].line.ver;
      else
        undefine pend[idx].line;
      end;
    end;

    -- Retire stage
    if retire_cycle(rel, pick) then
      undefine rb;
      rb.valid := false;
    end;

    -- Thread events, unless the retire stage has just freed the thread
    t := idx;
    thread_event := (ev = E_DONE | ev = E_KILL | ev = E_FAIL) & thr_busy[t];
    if thread_event then
      p := thr_pkt[t];
      s := ctx[p].status;
    end;
    if ev = E_DONE & thread_event then
      done_ok := ctx[p].st = P_RUN & !rb.valid
                 & ((s = FOUND & (d = D_WRITE | d = D_DELETE | d = D_DISCARD))
                    | (s = NOT_FOUND & (d = D_INSERT | d = D_DISCARD)));
      if done_ok then
        undefine rb;
        rb.valid := true;
        rb.pkt := p;
        rb.disp := d;
        rb.pair := pair & ctx[p].flow = 0;
        rb.sent := false;
        ctx[p].st := P_RETIRE;
        if d = D_WRITE then
          assert ctx[p].line.ver < MAXVER "version counter overflow";
          rb.bank := ctx[p].line;
          rb.bank.ver := ctx[p].line.ver + 1;
        elsif d = D_INSERT then
          assert ref_ver[ctx[p].flow] < MAXVER "version counter overflow";
          rb.bank.key := ctx[p].flow;
          rb.bank.valid := true;
          rb.bank.ver := ref_ver[ctx[p].flow] + 1;

        -- Model a discard that used the state words as scratch with a bumped version
        elsif !FIX_DR2 & d = D_DISCARD & s = FOUND then
          rb.bank := ctx[p].line;
          rb.bank.ver := ctx[p].line.ver + 1;
        end;
      end;
    end;
    if ev = E_KILL & thread_event & ctx[p].st = P_RUN & !rb.valid then
      errors := errors + 1;
      thr_busy[t] := false;
      undefine thr_pkt[t];
      undefine rb;
      rb.valid := true;
      rb.pkt := p;
      rb.disp := D_KILL;
      rb.pair := false;
      rb.sent := false;
      ctx[p].st := P_RETIRE;
    end;
    if ev = E_FAIL & thread_event & ctx[p].st = P_RUN & !rel.valid then
      errors := errors + 1;
      thr_busy[t] := false;
      thr_dead[t] := true;
      undefine thr_pkt[t];
      undefine ctx[p].thr;
      undefine ctx[p].status;
      undefine ctx[p].line;
      ctx[p].st := P_INPUT;
      push_front(input_q, p);

      -- Without the fix the lock passes on as after a kill
      if !FIX_DR9 then
        undefine rel;
        rel.valid := true;
        rel.release := true;
        rel.pkt := p;
        rel.flow := ctx[p].flow;
        rel.hand := H_RELOOKUP;
      end;
    end;

    -- Arrival
    if ev = E_ARRIVE then
      p := arrived;
      arrived := arrived + 1;
      ctx[p].st := P_INPUT;
      ctx[p].flow := idx;
      if PARTNER then
        for q : Pkt do
          if ctx[q].command & ctx[q].recorded then
            ctx[p].after[q] := (ctx[q].flow = idx) = (ctx[q].st != P_PARTNER);
          end;
        end;
      end;
      push(input_q, p);
    end;

    -- DRAM read return, patched with the writes it overlapped
    if ev = E_READ then
      p := rd[idx].pkt;
      l := rd[idx].data;
      for j : WbId do
        if j < wb_n & rd[idx].patch[j] then
          l := wb[j].line;
        end;
      end;
      i := fq_free();
      if !l.valid then
        undefine rd[idx];
        rd[idx].busy := false;
        make_ready(p, NOT_FOUND, l);
        wb_release();
      elsif i != NFQ then
        undefine rd[idx];
        rd[idx].busy := false;
        fq[i].valid := true;
        fq[i].dirty := false;
        fq[i].pin := true;
        fq[i].line := l;
        make_ready(p, FOUND, l);
        wb_release();
      end;
    end;

    -- DRAM write completes in issue order
    if ev = E_WRITE then
      first := NWB;
      for j : WbId do
        if first = NWB & j < wb_n then
          if !wb[j].done then
            first := j;
          end;
        end;
      end;
      dram[wb[first].line.key] := wb[first].line;
      wb[first].done := true;
      wb_release();
    end;

    -- State lookup
    if state_q.n > 0 then
      p := state_q.q[0];
      if state_stage() then
        pop(state_q);
      end;
    end;

    -- Fetch queue install
    if fq[0].valid then
      done_ok := install_stage();
    end;

    -- Lock pipeline. The first stage sees the second stage's write only through the bypass.
    old := lck;
    if lk2.valid then
      lock_write(lk2);
    end;
    undefine lk2;
    lk2.valid := false;
    -- A pair command enters after releases. Either it or a new packet may go first, and its
    -- packet's reorder record is written once it is in.
    if rel.valid then
      lk2 := rel;
    elsif partner_q.n > 0 & (input_q.n = 0 | partner_first) then
      p := partner_q.q[0];
      pop(partner_q);
      undefine lk2;
      lk2.valid := true;
      lk2.release := false;
      lk2.pkt := p;
      ctx[p].flow := NFLOW - 1 - ctx[p].flow;
      ctx[p].st := P_LOCK;
      ctx[p].recorded := true;
    elsif input_q.n > 0 then
      p := input_q.q[0];
      pop(input_q);
      if ctx[p].owner then
        ctx[p].st := P_STATE;
        push(state_q, p);
      else
        undefine lk2;
        lk2.valid := true;
        lk2.release := false;
        lk2.pkt := p;
        ctx[p].st := P_LOCK;
      end;
    end;
    if lk2.valid then
      if FIX_DR1 then
        lock_read(lk2, lck);
      else
        lock_read(lk2, old);
      end;
    end;

    -- A pair command retires through the retire bus when it is free: a write of the pair line
    -- over a found entry, or an insert of it
    if command_q.n > 0 & !rb.valid then
      p := command_q.q[0];
      pop(command_q);
      undefine rb;
      rb.valid := true;
      rb.pkt := p;
      rb.pair := false;
      rb.sent := false;
      ctx[p].st := P_RETIRE;
      rb.bank.key := ctx[p].flow;
      rb.bank.valid := true;
      if ctx[p].status = FOUND then
        rb.disp := D_WRITE;
        assert ctx[p].line.ver < MAXVER "version counter overflow";
        rb.bank.ver := ctx[p].line.ver + 1;
      else
        rb.disp := D_INSERT;
        assert ref_ver[ctx[p].flow] < MAXVER "version counter overflow";
        rb.bank.ver := ref_ver[ctx[p].flow] + 1;
      end;
    end;

    -- Dispatch to the lowest free thread
    if ready_q.n > 0 then
      done_ok := false;
      for j : Thr do
        if !done_ok & !thr_busy[j] & !thr_dead[j] then
          done_ok := true;
          p := ready_q.q[0];
          pop(ready_q);
          thr_busy[j] := true;
          thr_pkt[j] := p;
          ctx[p].thr := j;
          ctx[p].st := P_RUN;
          assert ctx[p].owner "packet dispatched without its lock";
        end;
      end;
    end;
  end;
end;

-- Quiescence. The drained bit toggles so that rumur does not read the end as a stuttering state.

function quiescent() : boolean;
begin
  return arrived = NPKT & wb_n = 0 & !rb.valid & !lk2.valid
         & input_q.n = 0 & state_q.n = 0 & ready_q.n = 0
         & partner_q.n = 0 & command_q.n = 0 & pend_n = 0
         & (forall p : Pkt do ctx[p].st = P_DONE end)
         & (forall r : RdId do !rd[r].busy end)
         & (forall i : FqId do !fq[i].valid end);
end;

rule "drained"
  quiescent()
==>
begin
  drained := !drained;
end;

-- Properties

invariant "one owner per lock"
  forall p : Pkt do forall q : Pkt do
    (p != q & ctx[p].owner & ctx[q].owner)
    -> lock_hash(ctx[p].flow) != lock_hash(ctx[q].flow)
  end end;

invariant "state is read only under the lock"
  forall p : Pkt do
    (ctx[p].st = P_STATE | ctx[p].st = P_MISS | ctx[p].st = P_READY
     | ctx[p].st = P_RUN | ctx[p].st = P_RETIRE | ctx[p].st = P_DECIDE
     | ctx[p].st = P_COMMAND)
    -> ctx[p].owner
  end;

invariant "table matches the reference at quiescence"
  quiescent()
  -> forall f : Flow do
       (way_of(f) != NWAY
        -> (way[way_of(f)].line.valid = ref_exists[f]
            & (!ref_exists[f] | way[way_of(f)].line.ver = ref_ver[f])))
       & (way_of(f) = NWAY
          -> (dram[f].valid = ref_exists[f]
              & (!ref_exists[f] | dram[f].ver = ref_ver[f])))
     end;

invariant "cached copy is never older than a pending write"
  forall v : Way do forall i : WbId do
    (way[v].valid & i < wb_n)
    -> (wb[i].line.key != way[v].line.key | wb[i].line.ver <= way[v].line.ver)
  end end;

invariant "nothing leaks at quiescence"
  quiescent()
  -> ((forall e : LockId do !lck[e].valid end)
      & (forall v : Way do !way[v].valid | !way[v].pin end)
      & (forall t : Thr do !thr_busy[t] end));

-- Initial tables: each flow is absent, in DRAM, or cached dirty over an older DRAM copy

-- The third flow's slot leaves one free slot in a shared bucket, so only one flow may start
-- with an entry there.
ruleset aliased : boolean; shared : boolean; held : boolean; init_a : 0..2; init_b : 0..2 do
  startstate "init"
  var b : 0..2;
  begin
    lock_alias := aliased;
    split := !shared;
    third := held;
    arrived := 0;
    errors := 0;
    drained := false;
    b := init_b;
    if init_a = 2 & b = 2 then
      b := 1;
    end;
    if shared & held & init_a > 0 then
      b := 0;
    end;
    for p : Pkt do
      undefine ctx[p];
      ctx[p].st := P_IDLE;
      ctx[p].owner := false;
      ctx[p].command := false;
      ctx[p].recorded := false;
      for q : Pkt do
        ctx[p].after[q] := false;
      end;
    end;
    for t : Thr do
      thr_busy[t] := false;
      thr_dead[t] := false;
      undefine thr_pkt[t];
    end;
    undefine input_q;
    input_q.n := 0;
    undefine state_q;
    state_q.n := 0;
    undefine ready_q;
    ready_q.n := 0;
    undefine partner_q;
    partner_q.n := 0;
    undefine command_q;
    command_q.n := 0;
    undefine pend;
    pend_n := 0;
    for e : LockId do
      undefine lck[e];
      lck[e].valid := false;
    end;
    undefine lk2;
    lk2.valid := false;
    undefine rb;
    rb.valid := false;
    for v : Way do
      undefine way[v];
      way[v].valid := false;
    end;
    for i : FqId do
      undefine fq[i];
      fq[i].valid := false;
    end;
    undefine wb;
    wb_n := 0;
    for r : RdId do
      undefine rd[r];
      rd[r].busy := false;
    end;
    for f : Flow do
      dram[f].key := f;
      dram[f].valid := (f = 0 & init_a > 0) | (f = 1 & b > 0);
      dram[f].ver := 0;
      ref_exists[f] := dram[f].valid;
      slot_held[f] := dram[f].valid;
      ref_ver[f] := 0;
      if (f = 0 & init_a = 2) | (f = 1 & b = 2) then
        way[0].valid := true;
        way[0].dirty := true;
        way[0].pin := false;
        way[0].line := dram[f];
        way[0].line.ver := 1;
        ref_ver[f] := 1;
      end;
    end;
  end;
end;
