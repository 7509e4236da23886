-- Lock and bypass protocol, message model

const
  NFLOW : 2;
  NPKT : 3;
  NTHR : 2;
  NLOCK : 2;
  NWAY : 1;
  NSLOT : 2;
  NFQ : 1;
  NWB : 8;
  NRD : 2;
  NCHAN : 6;
  MAXVER : 6;
  ERROR_BUDGET : 1;
  -- Age checks and partner commands run in copies of this model with two packets (see run_models.sh)
  AGE_CHECKS : false;
  PARTNER : false;
  -- Poisoned lines run in a copy of the partner model without kills, reissues or read errors
  POISON : false;
  FAULTS : true;

  FIX_DR1 : true;
  FIX_DR2 : true;
  FIX_DR3 : true;
  FIX_DR4 : true;
  FIX_DR7 : true;
  FIX_DR9 : true;
  FIX_DR12 : true;
  FIX_CLAIM_VISIBLE : true;
  FIX_DELETE_HOLD : true;
  FIX_DELETE_CLAIM : true;
  FIX_RELOOKUP : true;
  FIX_KEY_COMPARE : true;
  FIX_AGE_LOCK : true;
  FIX_AGE_HANDOFF : true;
  FIX_PARTNER_LOCK : true;
  FIX_PARTNER_EARLY : true;
  FIX_PARTNER_CONTEXT : true;
  FIX_ONE_LOCK : true;
  FIX_MARKER_CHECK : true;
  FIX_MARKER_KEEP : true;
  FIX_POISON_PAIR : true;
  FIX_RELEARN_PAIR : true;
  FIX_POISON_KEEP : true;

type
  Flow : 0..NFLOW-1;
  -- Key NFLOW is a third flow that owns a bucket slot but sends no packets
  Key : 0..NFLOW;
  -- Context NPKT belongs to the age check
  Pkt : 0..NPKT;
  Count : 0..NPKT;
  Thr : 0..NTHR-1;
  LockId : 0..NLOCK-1;
  LockSel : 0..NLOCK;
  Way : 0..NWAY-1;
  WaySel : 0..NWAY;
  Slot : 0..NSLOT-1;
  SlotSel : 0..NSLOT;
  -- LineId NSLOT is the bucket, the others are entry lines
  LineId : 0..NSLOT;
  Ver : 0..MAXVER;
  FqId : 0..NFQ-1;
  RdId : 0..NRD-1;
  RdSel : 0..NRD;
  WbId : 0..NWB-1;
  WbCount : 0..NWB;
  ChanId : 0..NCHAN-1;
  ChanCount : 0..NCHAN;

  Line : record
    key : Key;
    ver : Ver;
    slot : Slot;
    reply : boolean;
    poison : boolean;
  end;

  SlotWord : record
    valid : boolean;
    sig : Key;
  end;

  Bucket : array [Slot] of SlotWord;

  EntryLine : record
    valid : boolean;
    key : Key;
    ver : Ver;
    reply : boolean;
    poison : boolean;
  end;

  Status : enum { FOUND, INSERTED, NOT_FOUND, TABLE_FULL, LOOKUP_ERROR, POISONED };
  Disp : enum { D_WRITE, D_DISCARD, D_INSERT, D_DELETE, D_RELEARN, D_KILL };
  Handoff : enum { H_LINE, H_NO_ENTRY, H_RELOOKUP };
  PktState : enum { P_IDLE, P_PARSE, P_LOCK_READ, P_WAIT, P_LOOKUP, P_READY,
                    P_RUN, P_INSERT, P_AGE, P_PARTNER, P_COMMAND, P_DONE };
  Command : enum { C_NO_COMMAND, C_PAIR, C_UNPAIR };
  FlkState : enum { L_IDLE, L_BUCKET_WANT, L_BUCKET, L_ENTRY_WANT, L_ENTRY };
  ClaimState : enum { C_NONE, C_ENTRY, C_SLOT };

  MsgType : enum { M_LOOKUP, M_RETIRE_WRITE, M_DELETE, M_UNPIN, M_INSERT,
                   M_MISS, M_WRITE_BACK, M_FILL, M_INSERT_DONE, M_STATE,
                   M_INSERT_ACK };

  Msg : record
    kind : MsgType;
    pkt : Pkt;
    flow : Flow;
    syn : boolean;
    status : Status;
    ok : boolean;
    line : Line;
  end;

  Chan : record
    n : ChanCount;
    m : array [ChanId] of Msg;
  end;

  PktFifo : record
    n : Count;
    q : array [Pkt] of Pkt;
  end;

  Context : record
    st : PktState;
    flow : Flow;
    syn : boolean;
    owner : boolean;
    lock : LockId;
    status : Status;
    line : Line;
    bank : Line;
    disp : Disp;
    thr : Thr;
    read_hit : boolean;
    read_lock : LockId;
    flk : FlkState;
    flk_insert : boolean;
    flk_slot : Slot;
    -- Partner command: the pending one until the retire ends, then the running one
    pending : Command;
    command : Command;
    own_reply : boolean;
    recorded : boolean;
    reused : boolean;
    held : LockSel;
    held_flow : Flow;
    held_hand : Handoff;
    held_line : Line;
    after : array [Pkt] of boolean;
    clean : boolean;
  end;

  Thread : record
    busy : boolean;
    dead : boolean;
    pkt : Pkt;
  end;

  LockEntry : record
    valid : boolean;
    hash : Flow;
    owner : Pkt;
    n : Count;
    w : array [Pkt] of Pkt;
  end;

  CacheLine : record
    valid : boolean;
    dirty : boolean;
    pin : boolean;
    line : Line;
  end;

  WbEntry : record
    id : LineId;
    line : Line;
    word_slot : Slot;
    word : SlotWord;
    claim : boolean;
    done : boolean;
  end;

  ReadSlot : record
    busy : boolean;
    pkt : Pkt;
    id : LineId;
    bucket : Bucket;
    entry : EntryLine;
    patch : array [WbId] of boolean;
  end;

  Claim : record
    st : ClaimState;
    key : Flow;
    deleted : boolean;
  end;

var
  lock_alias : boolean;
  -- With partner commands one packet of each flow arrives, in either order
  first_flow : Flow;
  arrived : Count;
  errors : 0..ERROR_BUDGET;
  ctx : array [Pkt] of Context;
  thr : array [Thr] of Thread;
  lck : array [LockId] of LockEntry;
  parse_q : PktFifo;
  ready_q : PktFifo;
  dsp_fsc : Chan;
  fsc_flk : Chan;
  way : array [Way] of CacheLine;
  fq : array [FqId] of CacheLine;
  wb : array [WbId] of WbEntry;
  wb_n : WbCount;
  rd : array [RdId] of ReadSlot;
  claim : array [Slot] of Claim;
  dram_bucket : Bucket;
  dram_entry : array [Slot] of EntryLine;
  ref_exists : array [Key] of boolean;
  ref_ver : array [Flow] of Ver;
  ref_reply : array [Key] of boolean;
  ref_poison : array [Key] of boolean;
  -- Set for a key once a packet whose done asked for a pair onto it has left the block
  pair_left : array [Flow] of boolean;

-- Helpers

function lock_hash(f : Flow) : Flow;
begin
  if lock_alias then
    return 0;
  end;
  return f;
end;

-- The reply key of flow A is flow B and the other way round
function partner(f : Flow) : Flow;
begin
  return NFLOW - 1 - f;
end;

procedure send(var c : Chan; m : Msg);
begin
  assert c.n < NCHAN "channel overflow";
  c.m[c.n] := m;
  c.n := c.n + 1;
end;

procedure pop(var c : Chan);
begin
  for i : ChanId do
    if i + 1 < c.n then
      c.m[i] := c.m[i + 1];
    end;
  end;
  c.n := c.n - 1;
  undefine c.m[c.n];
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

procedure pop_pkt(var f : PktFifo);
begin
  for i : Pkt do
    if i + 1 < f.n then
      f.q[i] := f.q[i + 1];
    end;
  end;
  f.n := f.n - 1;
  undefine f.q[f.n];
end;

procedure msg(var m : Msg; k : MsgType; p : Pkt);
begin
  undefine m;
  m.kind := k;
  m.pkt := p;
end;

function lock_find(h : Flow) : LockSel;
begin
  for e : LockId do
    if lck[e].valid & lck[e].hash = h then
      return e;
    end;
  end;
  return NLOCK;
end;

function lock_free() : LockSel;
begin
  for e : LockId do
    if !lck[e].valid then
      return e;
    end;
  end;
  return NLOCK;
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

function fq_free() : boolean;
begin
  for i : FqId do
    if !fq[i].valid then
      return true;
    end;
  end;
  return false;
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

function wb_line(s : Slot) : boolean;
begin
  for i : WbId do
    if i < wb_n & wb[i].id = s then
      return true;
    end;
  end;
  return false;
end;

function wb_newest(s : Slot) : Line;
var l : Line;
begin
  undefine l;
  for i : WbId do
    if i < wb_n & wb[i].id = s then
      l := wb[i].line;
    end;
  end;
  return l;
end;

function wb_key(f : Flow) : WbCount;
var n : WbCount;
begin
  n := NWB;
  for i : WbId do
    if i < wb_n & wb[i].id != NSLOT then
      if wb[i].line.key = f then
        n := i;
      end;
    end;
  end;
  return n;
end;

function word_pending(s : Slot) : boolean;
begin
  return exists i : WbId do
    i < wb_n & wb[i].id = NSLOT & wb[i].word_slot = s & !wb[i].done
  end;
end;

function read_pending(i : WbId) : boolean;
begin
  return exists r : RdId do rd[r].busy & rd[r].patch[i] end;
end;

-- Mark a new write for every read of its line still outstanding
procedure patch_new(id : LineId);
begin
  for r : RdId do
    if rd[r].busy & rd[r].id = id then
      rd[r].patch[wb_n - 1] := true;
    end;
  end;
end;

procedure read_issue(r : RdId; p : Pkt; id : LineId);
begin
  rd[r].busy := true;
  rd[r].pkt := p;
  rd[r].id := id;
  for i : WbId do
    rd[r].patch[i] := i < wb_n & wb[i].id = id & !wb[i].done;
  end;

  -- Sample DRAM at issue. Writes that land later are covered by the patch.
  if id = NSLOT then
    rd[r].bucket := dram_bucket;
  else
    rd[r].entry := dram_entry[id];
  end;
end;

function room_left() : 0..NSLOT;
var n : 0..NFLOW + 1;
begin
  n := 0;
  for k : Key do
    if ref_exists[k] then
      n := n + 1;
    end;
  end;
  return NSLOT - n;
end;

procedure wb_push_entry(l : Line; c : boolean);
begin
  assert wb_n < NWB "write buffer overflow";
  undefine wb[wb_n];
  wb[wb_n].id := l.slot;
  wb[wb_n].line := l;
  wb[wb_n].claim := c;
  wb[wb_n].done := false;
  wb_n := wb_n + 1;
  patch_new(wb[wb_n - 1].id);
end;

procedure wb_push_word(s : Slot; w : SlotWord; c : boolean);
begin
  assert wb_n < NWB "write buffer overflow";
  undefine wb[wb_n];
  wb[wb_n].id := NSLOT;
  wb[wb_n].word_slot := s;
  wb[wb_n].word := w;
  wb[wb_n].claim := c;
  wb[wb_n].done := false;
  wb_n := wb_n + 1;
  patch_new(wb[wb_n - 1].id);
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
  for r : RdId do
    if rd[r].busy then
      rd[r].patch[wb_n - 1] := false;
    end;
  end;
  wb_n := wb_n - 1;
  undefine wb[wb_n];
end;

-- Checks

procedure check_state(p : Pkt);
var f : Flow;
begin
  f := ctx[p].flow;
  switch ctx[p].status
  case FOUND, INSERTED:
    assert ctx[p].line.key = f "packet received another flow's state";
    assert ref_exists[f] "packet received state of a deleted flow";
    assert !ref_poison[f] "packet received the lost line of a poisoned flow as found";
    assert ctx[p].line.ver = ref_ver[f] "packet received stale state";
    assert ctx[p].line.reply = ref_reply[f] "packet received a line whose reply marker was changed";
  case POISONED:
    assert ctx[p].line.key = f "packet received another flow's state";
    assert ref_exists[f] "packet received state of a deleted flow";
    assert ref_poison[f] "flow dispatched as POISONED after it was relearned";
  case NOT_FOUND:
    assert !ref_exists[f] "existing flow dispatched as NOT_FOUND";
    assert !ctx[p].syn "TCP SYN dispatched as NOT_FOUND and not inserted";
  case TABLE_FULL:
    assert ctx[p].syn & !ref_exists[f] "TABLE_FULL without an insert";
  case LOOKUP_ERROR:
  end;
end;

procedure check_order(p : Pkt);
begin
  for q : Pkt do
    if q < p & ctx[q].st != P_IDLE & ctx[q].st != P_DONE & ctx[q].command = C_NO_COMMAND then
      assert ctx[q].flow != ctx[p].flow "packet retired ahead of an earlier packet of its flow";
    end;
  end;
end;

procedure claim_check(f : Flow; reply : boolean);
begin
  assert !ref_exists[f] "flow inserted twice";
  assert room_left() > 0 "insert claimed a slot of a full bucket";
  assert ref_ver[f] < MAXVER "version counter overflow";
  ref_exists[f] := true;
  ref_ver[f] := ref_ver[f] + 1;
  ref_reply[f] := reply;
  ref_poison[f] := false;
end;

-- A partner command that ran must be seen by every packet of its key that arrived after
-- the command's packet had left
procedure check_after(p : Pkt);
begin
  for q : Pkt do
    if ctx[p].after[q] then
      assert ctx[q].st = P_DONE "packet that arrived after its partner had left missed the partner command";
    end;
  end;
end;

-- Dispatcher

procedure start_lookup(p : Pkt);
var m : Msg;
begin
  ctx[p].st := P_LOOKUP;
  undefine ctx[p].status;
  undefine ctx[p].line;
  msg(m, M_LOOKUP, p);
  m.flow := ctx[p].flow;
  m.syn := ctx[p].syn;
  send(dsp_fsc, m);
end;

procedure make_ready(p : Pkt; s : Status; l : Line);
begin
  ctx[p].st := P_READY;
  ctx[p].status := s;
  if s = FOUND | s = INSERTED then
    ctx[p].line := l;

    -- A line with its poison bit set is answered POISONED, also when a handoff passes it on
    if POISON & l.poison then
      ctx[p].status := POISONED;
    end;
  else
    undefine ctx[p].line;
  end;
  check_state(p);
  if PARTNER & p < NPKT & ctx[p].command = C_NO_COMMAND then
    check_after(p);
    for q : Pkt do
      ctx[p].after[q] := false;
    end;
    assert !(ctx[p].clean & ctx[p].status = POISONED)
      "reply entry still poisoned after a pair onto it had left";
    ctx[p].clean := false;
  end;

  -- The age check and a partner command decide on the state they read instead of running on a thread
  if p = NPKT then
    ctx[p].st := P_AGE;
  elsif ctx[p].command != C_NO_COMMAND then
    ctx[p].st := P_COMMAND;
  else
    push(ready_q, p);
  end;
end;

procedure unpin(f : Flow);
var m : Msg;
begin
  msg(m, M_UNPIN, 0);
  m.flow := f;
  send(dsp_fsc, m);
end;

-- Send an update of entry k, which must be made under k's own lock
procedure send_update(p : Pkt; m : Msg; k : Key);
begin
  assert k != NFLOW "update of the third flow";
  assert ctx[p].owner "entry updated without its key's lock";
  assert lck[ctx[p].lock].hash = lock_hash(k) "entry updated without its key's lock";
  send(dsp_fsc, m);
end;

-- Pass the lock of p to its head waiter, or free it.
procedure hand_off(p : Pkt; h : Handoff; l : Line);
var e : LockId;
    w : Pkt;
    k : Handoff;
begin
  e := ctx[p].lock;
  ctx[p].owner := false;
  undefine ctx[p].lock;
  if lck[e].n = 0 then
    unpin(ctx[p].flow);
    undefine lck[e];
    lck[e].valid := false;
    lck[e].n := 0;
  else
    w := lck[e].w[0];
    for i : Pkt do
      if i + 1 < lck[e].n then
        lck[e].w[i] := lck[e].w[i + 1];
      end;
    end;
    lck[e].n := lck[e].n - 1;
    undefine lck[e].w[lck[e].n];
    lck[e].owner := w;
    ctx[w].owner := true;
    ctx[w].lock := e;
    k := h;

    -- A waiter of another flow shares only the lock hash, so it looks its own state up.
    if ctx[w].flow != ctx[p].flow then
      unpin(ctx[p].flow);
      if FIX_KEY_COMPARE then
        k := H_RELOOKUP;
      end;
    end;

    -- A waiter behind a retire that left no entry looks up again, so a SYN is auto-inserted.
    if k = H_NO_ENTRY & FIX_RELOOKUP then
      k := H_RELOOKUP;
    end;

    switch k
    case H_LINE:
      make_ready(w, FOUND, l);
    case H_NO_ENTRY:
      make_ready(w, NOT_FOUND, l);
    case H_RELOOKUP:
      start_lookup(w);
    end;
  end;
end;

procedure lock_take(p : Pkt);
var e : LockSel;
begin
  e := lock_find(lock_hash(ctx[p].flow));
  if e != NLOCK then
    lck[e].w[lck[e].n] := p;
    lck[e].n := lck[e].n + 1;
    ctx[p].st := P_WAIT;
  else
    e := lock_free();
    assert e != NLOCK "lock table full";
    lck[e].valid := true;
    lck[e].hash := lock_hash(ctx[p].flow);
    lck[e].owner := p;
    lck[e].n := 0;
    ctx[p].owner := true;
    ctx[p].lock := e;
    start_lookup(p);
  end;
end;

-- Lock stage for a parsed packet. A reissued packet that kept its lock goes straight to its lookup.
procedure lock_stage(p : Pkt);
var e : LockSel;
begin
  if ctx[p].owner then
    start_lookup(p);
  elsif FIX_DR1 then
    lock_take(p);
  else
    e := lock_find(lock_hash(ctx[p].flow));
    ctx[p].st := P_LOCK_READ;
    ctx[p].read_hit := e != NLOCK;
    if e != NLOCK then
      ctx[p].read_lock := e;
    end;
  end;
end;

function lock_stage_free() : boolean;
begin
  return FIX_DR1 | !exists q : Pkt do ctx[q].st = P_LOCK_READ end;
end;

-- Partner commands

-- Hand the retiring packet's lock on. Without the fix a packet with a command keeps its lock
-- until the command ends, so it holds two locks at once.
procedure retire_hand(p : Pkt; h : Handoff; l : Line; c : Command);
begin
  if c != C_NO_COMMAND & !FIX_ONE_LOCK then
    ctx[p].held := ctx[p].lock;
    ctx[p].held_flow := ctx[p].flow;
    ctx[p].held_hand := h;
    ctx[p].held_line := l;
    ctx[p].owner := false;
    undefine ctx[p].lock;
  else
    hand_off(p, h, l);
  end;
end;

procedure end_command(p : Pkt);
begin
  ctx[p].st := P_DONE;
  if ctx[p].held != NLOCK then
    ctx[p].lock := ctx[p].held;
    ctx[p].flow := ctx[p].held_flow;
    ctx[p].owner := true;
    ctx[p].held := NLOCK;
    hand_off(p, ctx[p].held_hand, ctx[p].held_line);
    undefine ctx[p].held_flow;
    undefine ctx[p].held_hand;
    undefine ctx[p].held_line;
  end;
  ctx[p].command := C_NO_COMMAND;
  ctx[p].recorded := false;
  ctx[p].reused := false;
  undefine ctx[p].own_reply;
  undefine ctx[p].flow;
  undefine ctx[p].syn;
end;

procedure partner_enter(p : Pkt);
begin
  if FIX_PARTNER_LOCK then
    lock_take(p);
  else
    start_lookup(p);
  end;
end;

-- The retiring packet's context becomes the command's context, on the partner key
procedure partner_start(p : Pkt; c : Command; f : Flow);
begin
  ctx[p].pending := C_NO_COMMAND;
  ctx[p].command := c;
  ctx[p].flow := partner(f);
  ctx[p].syn := false;
  if FIX_PARTNER_EARLY then
    partner_enter(p);
  else
    ctx[p].st := P_PARTNER;
  end;

  -- Write the reorder record, after which the packet may leave the block
  ctx[p].recorded := true;
  if POISON & c = C_PAIR then
    pair_left[partner(f)] := true;
  end;
end;

-- Without the fix the command enters the lock stage some time after the reorder record
ruleset p : Pkt do
  rule "partner enter"
    ctx[p].st = P_PARTNER & lock_stage_free()
  ==>
  begin
    partner_enter(p);
  end;
end;

-- Without the fix the context was freed at retire, and a new packet writes its key into it
ruleset p : Pkt do
  rule "context reuse"
    !FIX_PARTNER_CONTEXT & ctx[p].command != C_NO_COMMAND & !ctx[p].reused
  ==>
  begin
    ctx[p].flow := partner(ctx[p].flow);
    ctx[p].reused := true;
  end;
end;

procedure command_hand(p : Pkt; h : Handoff; l : Line);
begin
  ctx[p].st := P_DONE;
  if FIX_PARTNER_LOCK then
    hand_off(p, h, l);
  else
    unpin(ctx[p].flow);
  end;
  end_command(p);
end;

-- Insert, write, delete or discard under the partner key's lock
ruleset p : Pkt do
  rule "partner decide"
    ctx[p].st = P_COMMAND
  ==>
  var k : Flow;
      s : Status;
      l : Line;
      n : Line;
      m : Msg;
  begin
    k := ctx[p].flow;
    s := ctx[p].status;
    l := ctx[p].line;
    undefine ctx[p].status;
    undefine ctx[p].line;
    if s = LOOKUP_ERROR then
      command_hand(p, H_RELOOKUP, l);

    elsif ctx[p].command = C_PAIR & s = NOT_FOUND then
      ctx[p].st := P_INSERT;
      msg(m, M_INSERT, p);
      m.flow := k;
      send_update(p, m, k);

    -- The entry is relearned as a reply entry, whatever marker the lost line held
    elsif ctx[p].command = C_PAIR & s = POISONED then
      assert ref_ver[k] < MAXVER "version counter overflow";
      ref_ver[k] := ref_ver[k] + 1;
      ref_reply[k] := true;
      ref_poison[k] := false;
      n := l;
      n.ver := ref_ver[k];
      n.reply := true;
      if FIX_POISON_PAIR then
        n.poison := false;
        msg(m, M_RETIRE_WRITE, p);
        m.line := n;
        send_update(p, m, k);
        command_hand(p, H_LINE, n);

      -- Without the fix the lost line's marker decides, as for a found entry, and a write
      -- keeps the poison
      elsif l.reply then
        msg(m, M_RETIRE_WRITE, p);
        m.line := n;
        send_update(p, m, k);
        command_hand(p, H_LINE, n);
      else
        command_hand(p, H_LINE, l);
      end;

    elsif ctx[p].command = C_PAIR & (l.reply | !FIX_MARKER_CHECK) then
      assert ref_reply[k] "pair replaced an original-direction entry";
      assert l.ver < MAXVER "version counter overflow";
      n := l;
      n.ver := l.ver + 1;
      n.reply := true;
      ref_ver[k] := n.ver;
      msg(m, M_RETIRE_WRITE, p);
      m.line := n;
      send_update(p, m, k);
      command_hand(p, H_LINE, n);

    elsif ctx[p].command = C_UNPAIR & (s = FOUND | s = POISONED)
          & (l.reply != ctx[p].own_reply | !FIX_MARKER_CHECK) then
      assert ref_reply[k] != ctx[p].own_reply "unpair deleted an entry of its own direction";
      ref_exists[k] := false;
      ref_poison[k] := false;
      msg(m, M_DELETE, p);
      m.line := l;
      send_update(p, m, k);
      command_hand(p, H_NO_ENTRY, l);

    elsif s = FOUND | s = POISONED then
      command_hand(p, H_LINE, l);
    else
      command_hand(p, H_NO_ENTRY, l);
    end;
  end;
end;

-- Arrival from the parser, behind any reissued packet
ruleset f : Flow; s : boolean do
  rule "arrive"
    arrived < NPKT & parse_q.n = 0 & lock_stage_free()
    & !(PARTNER & ((f = 1 & s) | (arrived > 0 & f = first_flow)))
  ==>
  var p : Pkt;
  begin
    p := arrived;
    arrived := arrived + 1;
    ctx[p].flow := f;
    ctx[p].syn := s;
    ctx[p].clean := POISON & pair_left[f];
    if PARTNER & p = 0 then
      first_flow := f;
    end;

    -- Note the partner commands whose packet has left and that this packet must see
    if PARTNER then
      for q : Pkt do
        if ctx[q].command != C_NO_COMMAND & ctx[q].recorded & ctx[q].st != P_DONE then
          ctx[p].after[q] := ctx[q].flow = f;
        end;
      end;
    end;
    lock_stage(p);
  end;
end;

rule "reissue arrive"
  parse_q.n > 0 & lock_stage_free()
==>
var p : Pkt;
begin
  p := parse_q.q[0];
  pop_pkt(parse_q);
  lock_stage(p);
end;

-- Age check, in a cycle in which no packet is offered. A check whose lock is held is skipped,
-- so it never waits behind a packet. It uses the run's one error event.
ruleset f : Flow do
  rule "age check"
    AGE_CHECKS & errors < ERROR_BUDGET & ctx[NPKT].st = P_IDLE & parse_q.n = 0 & lock_stage_free()
  ==>
  begin
    errors := errors + 1;
    ctx[NPKT].flow := f;
    ctx[NPKT].syn := false;
    if !FIX_AGE_LOCK then
      start_lookup(NPKT);
    elsif lock_find(lock_hash(f)) != NLOCK then
      ctx[NPKT].st := P_DONE;
      undefine ctx[NPKT].flow;
      undefine ctx[NPKT].syn;
    else
      lock_take(NPKT);
    end;
  end;
end;

-- An expired flow is deleted as a delete retire would, and the lock passes on
ruleset expire : boolean do
  rule "age decide"
    ctx[NPKT].st = P_AGE
  ==>
  var f : Flow;
      s : Status;
      l : Line;
      m : Msg;
  begin
    f := ctx[NPKT].flow;
    s := ctx[NPKT].status;
    l := ctx[NPKT].line;
    ctx[NPKT].st := P_DONE;
    undefine ctx[NPKT].status;
    undefine ctx[NPKT].line;
    undefine ctx[NPKT].syn;
    if expire & (s = FOUND | s = POISONED) then
      ref_exists[f] := false;
      ref_poison[f] := false;
      msg(m, M_DELETE, NPKT);
      m.line := l;
      send(dsp_fsc, m);
      if !FIX_AGE_LOCK then
        unpin(f);
      elsif FIX_AGE_HANDOFF then
        hand_off(NPKT, H_NO_ENTRY, l);
      else
        hand_off(NPKT, H_LINE, l);
      end;
    elsif !FIX_AGE_LOCK then
      unpin(f);
    else
      hand_off(NPKT, H_RELOOKUP, l);
    end;
    undefine ctx[NPKT].flow;
  end;
end;

-- Second half of the split lock stage
ruleset p : Pkt do
  rule "dsp lock update"
    ctx[p].st = P_LOCK_READ
  ==>
  var e : LockSel;
  begin
    if ctx[p].read_hit then
      e := ctx[p].read_lock;
      lck[e].w[lck[e].n] := p;
      lck[e].n := lck[e].n + 1;
      ctx[p].st := P_WAIT;
    else
      e := lock_free();
      assert e != NLOCK "lock table full";
      lck[e].valid := true;
      lck[e].hash := lock_hash(ctx[p].flow);
      lck[e].owner := p;
      lck[e].n := 0;
      ctx[p].owner := true;
      ctx[p].lock := e;
      start_lookup(p);
    end;
    ctx[p].read_hit := false;
    undefine ctx[p].read_lock;
  end;
end;

-- State and insert results from the cache
procedure dsp_receive(r : Msg);
var m : Msg;
    p : Pkt;
    l : Line;
    f : Flow;
    c : Command;
begin
  m := r;
  p := m.pkt;
  switch m.kind
  case M_STATE:
    if ctx[p].st != P_LOOKUP then
      error "dsp: state for a packet that is not looking up";
    end;
    make_ready(p, m.status, m.line);

  case M_INSERT_ACK:
    if ctx[p].st != P_INSERT then
      error "dsp: insert result for a packet that did not insert";
    end;
    ctx[p].st := P_DONE;
    f := ctx[p].flow;
    c := ctx[p].pending;
    if m.ok then
      l := m.line;
      msg(m, M_RETIRE_WRITE, p);
      m.line := l;
      send_update(p, m, l.key);
      retire_hand(p, H_LINE, l, c);
    else
      retire_hand(p, H_NO_ENTRY, l, c);
    end;
    if ctx[p].command != C_NO_COMMAND then
      end_command(p);
    elsif c != C_NO_COMMAND then
      partner_start(p, c, f);
    else
      undefine ctx[p].flow;
      undefine ctx[p].syn;
    end;

  else
    error "dsp: unexpected message";
  end;
end;

-- Ready list to the lowest free thread
rule "dispatch"
  ready_q.n > 0 & exists t : Thr do !thr[t].busy & !thr[t].dead end
==>
var p : Pkt;
    t : Thr;
    found : boolean;
begin
  p := ready_q.q[0];
  pop_pkt(ready_q);
  found := false;
  for i : Thr do
    if !found & !thr[i].busy & !thr[i].dead then
      t := i;
      found := true;
    end;
  end;
  thr[t].busy := true;
  thr[t].pkt := p;
  ctx[p].thr := t;
  ctx[p].st := P_RUN;
  assert ctx[p].owner "packet dispatched without its lock";
end;

-- Retire with a disposition. The retire read and the retire bus are not modelled.
procedure retire(p : Pkt; d : Disp; bank : Line; asked : Command);
var f : Flow;
    e : LockId;
    m : Msg;
    s : Status;
    l : Line;
    c : Command;
begin
  f := ctx[p].flow;
  e := ctx[p].lock;
  s := ctx[p].status;
  l := ctx[p].line;
  c := asked;

  -- Without the fix a relearn makes no partner command, and its record is written at once
  if d = D_RELEARN & !FIX_RELEARN_PAIR then
    if c = C_PAIR then
      pair_left[partner(f)] := true;
    end;
    c := C_NO_COMMAND;
  end;
  if c != C_NO_COMMAND then
    ctx[p].own_reply := false;
    if s = FOUND | s = INSERTED | s = POISONED then
      ctx[p].own_reply := l.reply;
    end;
  end;
  assert ctx[p].owner "retire without the lock";
  check_order(p);
  thr[ctx[p].thr].busy := false;
  undefine thr[ctx[p].thr].pkt;
  ctx[p].st := P_DONE;
  undefine ctx[p].thr;
  undefine ctx[p].status;
  undefine ctx[p].line;
  undefine ctx[p].syn;

  switch d
  case D_WRITE:
    assert ref_exists[f] "write to a flow that does not exist";
    ref_ver[f] := bank.ver;
    if FIX_DR2 | lck[e].n = 0 then
      msg(m, M_RETIRE_WRITE, p);
      m.line := bank;
      send_update(p, m, f);
    end;
    retire_hand(p, H_LINE, bank, c);

  case D_RELEARN:
    assert ref_exists[f] "relearn of a flow that does not exist";
    ref_ver[f] := bank.ver;
    ref_poison[f] := false;
    msg(m, M_RETIRE_WRITE, p);
    m.line := bank;
    send_update(p, m, f);
    retire_hand(p, H_LINE, bank, c);

  case D_DISCARD:
    if s = LOOKUP_ERROR then
      retire_hand(p, H_RELOOKUP, l, c);
    elsif s = FOUND | s = INSERTED | s = POISONED then
      if FIX_DR2 then
        retire_hand(p, H_LINE, l, c);
      else
        retire_hand(p, H_LINE, bank, c);
      end;
    else
      retire_hand(p, H_NO_ENTRY, l, c);
    end;

  case D_DELETE:
    ref_exists[f] := false;
    ref_poison[f] := false;
    msg(m, M_DELETE, p);
    m.line := l;
    send_update(p, m, f);
    if FIX_DR3 then
      retire_hand(p, H_NO_ENTRY, l, c);
    else
      retire_hand(p, H_LINE, l, c);
    end;

  case D_INSERT:
    ctx[p].st := P_INSERT;
    ctx[p].pending := c;
    msg(m, M_INSERT, p);
    m.flow := f;
    send_update(p, m, f);

  case D_KILL:
    hand_off(p, H_RELOOKUP, l);
  end;
  if ctx[p].st = P_DONE & c != C_NO_COMMAND then
    partner_start(p, c, f);
  elsif ctx[p].st = P_DONE then
    undefine ctx[p].flow;
  end;
end;

-- Firmware completion and retire. Relearn is offered only after POISONED, with a write's version.
ruleset p : Pkt; d : Disp; scratch : boolean; c : Command do
  rule "thread done"
    ctx[p].st = P_RUN & d != D_KILL
    & (c = C_NO_COMMAND | (PARTNER & (c = C_UNPAIR | ctx[p].flow = 0)))
    & (((ctx[p].status = FOUND | ctx[p].status = INSERTED)
        & (d = D_WRITE | d = D_DELETE | d = D_DISCARD))
       | (ctx[p].status = NOT_FOUND & (d = D_INSERT | d = D_DISCARD))
       | (ctx[p].status = POISONED & d = D_RELEARN)
       | d = D_DISCARD)
    & (!scratch | (!FIX_DR2 & d = D_DISCARD
                   & (ctx[p].status = FOUND | ctx[p].status = INSERTED)))
  ==>
  var bank : Line;
  begin
    undefine bank;

    -- Model a discard that used the state words as scratch with a bumped version
    if d = D_WRITE | d = D_RELEARN | scratch then
      assert ctx[p].line.ver < MAXVER "version counter overflow";
      bank := ctx[p].line;
      bank.ver := ctx[p].line.ver + 1;
      bank.poison := false;

      -- Without the fix the retire line is built without the reply marker
      if !FIX_MARKER_KEEP then
        bank.reply := false;
      end;
    elsif !FIX_DR2 & d = D_DISCARD & (ctx[p].status = FOUND | ctx[p].status = INSERTED) then
      bank := ctx[p].line;
    end;
    retire(p, d, bank, c);
  end;
end;

-- Watchdog kill
ruleset p : Pkt do
  rule "kill"
    FAULTS & errors < ERROR_BUDGET & ctx[p].st = P_RUN
  ==>
  var bank : Line;
  begin
    errors := errors + 1;
    undefine bank;
    retire(p, D_KILL, bank, C_NO_COMMAND);
  end;
end;

-- Engine parity error and reissue
ruleset p : Pkt do
  rule "engine fail"
    FAULTS & errors < ERROR_BUDGET & ctx[p].st = P_RUN
  ==>
  var l : Line;
  begin
    errors := errors + 1;
    thr[ctx[p].thr].busy := false;
    thr[ctx[p].thr].dead := true;
    undefine thr[ctx[p].thr].pkt;
    undefine ctx[p].thr;
    undefine ctx[p].status;
    undefine ctx[p].line;

    -- Without the fix the lock passes on as after a kill, and the reissue locks again.
    if !FIX_DR9 then
      undefine l;
      hand_off(p, H_RELOOKUP, l);
    end;
    ctx[p].st := P_PARSE;
    push_front(parse_q, p);
  end;
end;

-- Flow-state cache

procedure install(l : Line; d : boolean; pin : boolean; var ok : boolean);
var v : WaySel;
    m : Msg;
begin
  v := victim();
  ok := v != NWAY;
  if ok then
    if way[v].valid & way[v].dirty then
      msg(m, M_WRITE_BACK, 0);
      m.line := way[v].line;

      -- Without the fix an evicted line loses its poison bit
      if !FIX_POISON_KEEP then
        m.line.poison := false;
      end;
      send(fsc_flk, m);
    end;
    way[v].valid := true;
    way[v].dirty := d;
    way[v].pin := pin;
    way[v].line := l;
  end;
end;

function way_of(f : Key) : WaySel;
begin
  for v : Way do
    if way[v].valid & way[v].line.key = f then
      return v;
    end;
  end;
  return NWAY;
end;

function fq_of(f : Key) : 0..NFQ;
begin
  for i : FqId do
    if fq[i].valid & fq[i].line.key = f then
      return i;
    end;
  end;
  return NFQ;
end;

-- Requests from the dispatcher, in order
rule "fsc request"
  dsp_fsc.n > 0
  & (dsp_fsc.m[0].kind != M_RETIRE_WRITE | FIX_DR12
     | fq_of(dsp_fsc.m[0].line.key) != NFQ | way_of(dsp_fsc.m[0].line.key) != NWAY
     | victim() != NWAY)
==>
var m : Msg;
    r : Msg;
    v : WaySel;
    i : 0..NFQ;
    w : WbCount;
    ok : boolean;
begin
  m := dsp_fsc.m[0];
  pop(dsp_fsc);
  switch m.kind
  case M_LOOKUP:
    assert ctx[m.pkt].st = P_LOOKUP & (ctx[m.pkt].owner | (m.pkt = NPKT & !FIX_AGE_LOCK))
      "state read without the lock";
    i := fq_of(m.flow);
    v := way_of(m.flow);
    w := wb_key(m.flow);
    msg(r, M_STATE, m.pkt);
    r.status := FOUND;
    if i != NFQ then
      fq[i].pin := true;
      r.line := fq[i].line;
      dsp_receive(r);
    elsif !FIX_DR4 & w != NWB then
      r.line := wb[w].line;
      dsp_receive(r);
    elsif v != NWAY then
      way[v].pin := true;
      r.line := way[v].line;
      dsp_receive(r);
    else
      msg(r, M_MISS, m.pkt);
      r.flow := m.flow;
      r.syn := m.syn;
      send(fsc_flk, r);
    end;

  case M_RETIRE_WRITE:
    i := fq_of(m.line.key);
    v := way_of(m.line.key);
    if i != NFQ then
      fq[i].line := m.line;
      fq[i].dirty := true;
    elsif v != NWAY then
      way[v].line := m.line;
      way[v].dirty := true;
    else
      install(m.line, true, true, ok);
      if !ok then
        assert FIX_DR12 "retire waited for a way";
        msg(r, M_WRITE_BACK, 0);
        r.line := m.line;
        send(fsc_flk, r);
      end;
    end;

  case M_DELETE:
    i := fq_of(m.line.key);
    v := way_of(m.line.key);
    if i != NFQ then
      undefine fq[i];
      fq[i].valid := false;
    end;
    if v != NWAY then
      undefine way[v];
      way[v].valid := false;
    end;
    send(fsc_flk, m);

  case M_UNPIN:
    i := fq_of(m.flow);
    v := way_of(m.flow);
    if i != NFQ then
      fq[i].pin := false;
    end;
    if v != NWAY then
      way[v].pin := false;
    end;

  case M_INSERT:
    send(fsc_flk, m);

  else
    error "fsc: unexpected request";
  end;
end;

-- Results from flow lookup
procedure fsc_result(result : Msg);
var m : Msg;
    r : Msg;
begin
  m := result;
  switch m.kind
  case M_FILL:
    if ctx[m.pkt].st != P_LOOKUP then
      error "fsc: fill for a packet that is not looking up";
    end;
    msg(r, M_STATE, m.pkt);
    r.status := m.status;
    if m.status = FOUND | m.status = INSERTED then
      r.line := m.line;
      for i : FqId do
        if !fq[i].valid & !isundefined(m.line.key) then
          fq[i].valid := true;
          fq[i].dirty := false;
          fq[i].pin := true;
          fq[i].line := m.line;
          undefine m.line.key;
        end;
      end;
    end;
    dsp_receive(r);

  case M_INSERT_DONE:
    msg(r, M_INSERT_ACK, m.pkt);
    r.ok := m.ok;
    if m.ok then
      r.line := m.line;
    end;
    dsp_receive(r);

  else
    error "fsc: unexpected result";
  end;
end;

-- Fetch queue install
ruleset i : FqId do
  rule "fsc install"
    fq[i].valid & (FIX_DR12 | victim() != NWAY)
  ==>
  var ok : boolean;
      m : Msg;
  begin
    install(fq[i].line, fq[i].dirty, fq[i].pin, ok);
    if !ok then
      -- Drop a fill that finds the set fully pinned. Its dirty data goes through the write buffer.
      if fq[i].dirty then
        msg(m, M_WRITE_BACK, 0);
        m.line := fq[i].line;
        send(fsc_flk, m);
      end;
    end;
    undefine fq[i];
    fq[i].valid := false;
  end;
end;

-- Flow lookup

procedure fill(p : Pkt; s : Status; l : Line);
var m : Msg;
begin
  msg(m, M_FILL, p);
  m.status := s;
  if s = FOUND | s = INSERTED then
    m.line := l;
  end;
  fsc_result(m);
  ctx[p].flk := L_IDLE;
  undefine ctx[p].flk_slot;
  ctx[p].flk_insert := false;
end;

-- Claim the lowest free slot that is not pending, and write the entry line first.
-- A slot whose delete has not landed is skipped too, because the new entry line
-- could otherwise reach DRAM while the slot still names the deleted flow.
procedure claim_slot(p : Pkt; b : Bucket; var ok : boolean; var l : Line);
var f : Flow;
begin
  f := ctx[p].flow;
  ok := false;
  undefine l;
  for s : Slot do
    if !ok & !b[s].valid & claim[s].st = C_NONE & (!FIX_DELETE_HOLD | !word_pending(s)) then
      ok := true;
      claim_check(f, ctx[p].command = C_PAIR);
      l.key := f;
      l.ver := ref_ver[f];
      l.slot := s;
      l.reply := ctx[p].command = C_PAIR;
      l.poison := false;
      claim[s].st := C_ENTRY;
      claim[s].key := f;
      claim[s].deleted := false;
      wb_push_entry(l, true);
    end;
  end;
end;

procedure not_found(p : Pkt; b : Bucket);
var ok : boolean;
    l : Line;
begin
  if ctx[p].syn then
    claim_slot(p, b, ok, l);
    if ok then
      fill(p, INSERTED, l);
    else
      fill(p, TABLE_FULL, l);
    end;
  else
    fill(p, NOT_FOUND, l);
  end;
end;

rule "flk request"
  fsc_flk.n > 0
==>
var m : Msg;
    w : SlotWord;
begin
  m := fsc_flk.m[0];
  pop(fsc_flk);
  switch m.kind
  case M_MISS:
    if ctx[m.pkt].flk != L_IDLE then
      error "flk: miss for a packet with a lookup in flight";
    end;
    ctx[m.pkt].flk := L_BUCKET_WANT;
    ctx[m.pkt].flk_insert := false;
  case M_INSERT:
    if ctx[m.pkt].flk != L_IDLE | ctx[m.pkt].st != P_INSERT then
      error "flk: unexpected insert";
    end;
    ctx[m.pkt].flk := L_BUCKET_WANT;
    ctx[m.pkt].flk_insert := true;
  case M_WRITE_BACK:
    wb_push_entry(m.line, false);
  case M_DELETE:
    w.valid := false;
    w.sig := m.line.key;
    wb_push_word(m.line.slot, w, false);

    -- Cancel the slot write of an insert whose entry line has not landed
    if FIX_DELETE_CLAIM & claim[m.line.slot].st = C_ENTRY then
      claim[m.line.slot].deleted := true;
    end;
  else
    error "flk: unexpected request";
  end;
end;

-- Bucket read issue
ruleset p : Pkt do
  rule "flk bucket read"
    ctx[p].flk = L_BUCKET_WANT & rd_free() != NRD
  ==>
  var r : RdId;
  begin
    r := rd_free();
    read_issue(r, p, NSLOT);
    ctx[p].flk := L_BUCKET;
  end;
end;

-- Entry read issue, or service from the write buffer
ruleset p : Pkt do
  rule "flk entry read"
    ctx[p].flk = L_ENTRY_WANT & fq_free()
    & (wb_line(ctx[p].flk_slot) | rd_free() != NRD)
  ==>
  var r : RdId;
      l : Line;
  begin
    if wb_line(ctx[p].flk_slot) then
      l := wb_newest(ctx[p].flk_slot);
      if l.key = ctx[p].flow then
        fill(p, FOUND, l);
      else
        fill(p, NOT_FOUND, l);
      end;
    else
      r := rd_free();
      read_issue(r, p, ctx[p].flk_slot);
      ctx[p].flk := L_ENTRY;
    end;
  end;
end;

-- Read return, with an optional SLVERR
ruleset r : RdId; slverr : boolean do
  rule "flk read return"
    rd[r].busy & fq_free()
    & (!slverr | (FAULTS & errors < ERROR_BUDGET & !ctx[rd[r].pkt].flk_insert))
  ==>
  var p : Pkt;
      f : Flow;
      id : LineId;
      b : Bucket;
      e : EntryLine;
      l : Line;
      m : Msg;
      hit : SlotSel;
      ok : boolean;
  begin
    p := rd[r].pkt;
    f := ctx[p].flow;
    id := rd[r].id;
    undefine l;

    -- Patch with every write of the line that was pending while the read was out, oldest first
    if id = NSLOT then
      b := rd[r].bucket;

      -- A slot claimed for an insert counts as valid until its own slot write is queued
      if FIX_CLAIM_VISIBLE & !ctx[p].flk_insert then
        for s : Slot do
          if claim[s].st = C_ENTRY & !claim[s].deleted then
            b[s].valid := true;
            b[s].sig := claim[s].key;
          end;
        end;
      end;
      if FIX_DR7 then
        for i : WbId do
          if i < wb_n & rd[r].patch[i] then
            b[wb[i].word_slot] := wb[i].word;
          end;
        end;
      end;
    else
      e := rd[r].entry;
      if FIX_DR7 then
        for i : WbId do
          if i < wb_n & rd[r].patch[i] then
            e.valid := true;
            e.key := wb[i].line.key;
            e.ver := wb[i].line.ver;
            e.reply := wb[i].line.reply;
            e.poison := wb[i].line.poison;
          end;
        end;
      end;
    end;
    undefine rd[r];
    rd[r].busy := false;

    -- Release completed writes that no outstanding read still needs
    for i := NWB - 1 to 0 by -1 do
      if i < wb_n then
        if wb[i].done & !read_pending(i) then
          wb_remove(i);
        end;
      end;
    end;

    if slverr then
      errors := errors + 1;
      fill(p, LOOKUP_ERROR, l);

    elsif id = NSLOT & ctx[p].flk_insert then
      claim_slot(p, b, ok, l);
      msg(m, M_INSERT_DONE, p);
      m.ok := ok;
      if ok then
        m.line := l;
      end;
      fsc_result(m);
      ctx[p].flk := L_IDLE;
      ctx[p].flk_insert := false;

    elsif id = NSLOT then
      hit := NSLOT;
      for s : Slot do
        if b[s].valid & b[s].sig = f then
          hit := s;
        end;
      end;
      if hit != NSLOT then
        ctx[p].flk := L_ENTRY_WANT;
        ctx[p].flk_slot := hit;
      else
        not_found(p, b);
      end;

    else
      if e.valid & e.key = f then
        l.key := f;
        l.ver := e.ver;
        l.slot := id;
        l.reply := e.reply;
        l.poison := e.poison;
        fill(p, FOUND, l);
      else
        fill(p, NOT_FOUND, l);
      end;
    end;
  end;
end;

-- DRAM write and B response
ruleset i : WbId do
  rule "dram write"
    i < wb_n & !wb[i].done
    & (!FIX_DR7 | !exists j : WbId do j < i & wb[j].id = wb[i].id & !wb[j].done end)
  ==>
  var w : SlotWord;
      s : Slot;
  begin
    if wb[i].id = NSLOT then
      s := wb[i].word_slot;
      dram_bucket[s] := wb[i].word;
      if wb[i].claim then
        undefine claim[s];
        claim[s].st := C_NONE;
      end;
    else
      s := wb[i].id;
      dram_entry[s].valid := true;
      dram_entry[s].key := wb[i].line.key;
      dram_entry[s].ver := wb[i].line.ver;
      dram_entry[s].reply := wb[i].line.reply;
      dram_entry[s].poison := wb[i].line.poison;

      -- Issue the slot write of an insert only after its entry line has landed
      if wb[i].claim then
        assert claim[s].st = C_ENTRY "entry write without a claim";
        if claim[s].deleted then
          undefine claim[s];
          claim[s].st := C_NONE;
        else
          claim[s].st := C_SLOT;
          w.valid := true;
          w.sig := claim[s].key;
          wb_push_word(s, w, true);
        end;
      end;
    end;
    wb[i].done := true;
    if !FIX_DR7 | !read_pending(i) then
      wb_remove(i);
    end;
  end;
end;

-- The key of a slot as the next lookup sees it (a live claim, else the newest queued slot
-- write, else DRAM), or NFLOW + 1 when it is free
function slot_now(s : Slot) : 0..NFLOW + 1;
var w : SlotWord;
begin
  w := dram_bucket[s];
  for i : WbId do
    if i < wb_n & wb[i].id = NSLOT then
      if wb[i].word_slot = s then
        w := wb[i].word;
      end;
    end;
  end;
  if claim[s].st = C_ENTRY & !claim[s].deleted then
    w.valid := true;
    w.sig := claim[s].key;
  end;
  if !w.valid then
    return NFLOW + 1;
  end;
  return w.sig;
end;

-- Quiescence

function quiescent() : boolean;
begin
  return arrived = NPKT
         & (forall p : Pkt do ctx[p].st = P_DONE | (p = NPKT & ctx[p].st = P_IDLE) end)
         & dsp_fsc.n = 0 & fsc_flk.n = 0
         & wb_n = 0
         & (forall r : RdId do !rd[r].busy end)
         & (forall i : FqId do !fq[i].valid end)
         & (forall s : Slot do claim[s].st = C_NONE end);
end;

rule "idle"
  quiescent()
==>
begin
end;

-- Properties

invariant "one owner per lock"
  forall p : Pkt do forall q : Pkt do
    (p != q & ctx[p].owner & ctx[q].owner)
    -> lock_hash(ctx[p].flow) != lock_hash(ctx[q].flow)
  end end;

invariant "owner matches its lock entry"
  forall p : Pkt do
    ctx[p].owner -> (lck[ctx[p].lock].valid & lck[ctx[p].lock].owner = p)
  end;

invariant "state is read only under the lock"
  forall p : Pkt do
    (ctx[p].st = P_LOOKUP | ctx[p].st = P_READY | ctx[p].st = P_RUN
     | ctx[p].st = P_INSERT | ctx[p].st = P_AGE | ctx[p].st = P_COMMAND)
    -> ctx[p].owner
  end;

invariant "a context owns at most one lock"
  forall e : LockId do forall x : LockId do
    (e != x & lck[e].valid & lck[x].valid) -> lck[e].owner != lck[x].owner
  end end;

invariant "one entry per key"
  forall s : Slot do forall t : Slot do
    (s != t & slot_now(s) <= NFLOW) -> slot_now(s) != slot_now(t)
  end end;

invariant "DRAM pairs every valid slot with its own flow's entry"
  forall s : Slot do
    dram_bucket[s].valid
    -> (dram_entry[s].valid & dram_entry[s].key = dram_bucket[s].sig)
  end;

invariant "cached copy is never older than a pending write"
  forall v : Way do forall i : WbId do
    (way[v].valid & i < wb_n & wb[i].id != NSLOT)
    -> (wb[i].line.key != way[v].line.key | wb[i].line.ver <= way[v].line.ver)
  end end;

-- The newest copy of flow f once everything has drained: its cache line, else the DRAM entry
-- that its slot names
function table_matches(f : Flow) : boolean;
var v : WaySel;
begin
  v := way_of(f);
  if v != NWAY then
    return ref_exists[f] & way[v].line.poison = ref_poison[f]
           & (ref_poison[f] | (way[v].line.ver = ref_ver[f] & way[v].line.reply = ref_reply[f]));
  end;
  for s : Slot do
    if dram_bucket[s].valid & dram_bucket[s].sig = f then
      return ref_exists[f] & dram_entry[s].poison = ref_poison[f]
             & (ref_poison[f] | (dram_entry[s].ver = ref_ver[f] & dram_entry[s].reply = ref_reply[f]));
    end;
  end;
  return !ref_exists[f];
end;

invariant "table matches the reference at quiescence"
  (POISON & quiescent()) -> forall f : Flow do table_matches(f) end;

invariant "nothing leaks at quiescence"
  quiescent()
  -> ((forall e : LockId do !lck[e].valid end)
      & (forall v : Way do !way[v].valid | !way[v].pin end)
      & (forall t : Thr do !thr[t].busy end)
      & parse_q.n = 0 & ready_q.n = 0);


-- Initial tables: each flow is absent, in DRAM, or cached dirty over an older DRAM copy

ruleset aliased : boolean; third : boolean; init_a : 0..2; init_b : 0..2; reply_b : boolean;
        poison_a : boolean; poison_b : boolean do
  startstate "init"
  var a : 0..2;
      b : 0..2;
      next : Slot;
      reply : boolean;
      lost : boolean;
  begin
    -- With partner commands flow B may start as a stale reply entry or as another connection's original
    reply := PARTNER & reply_b;
    lock_alias := aliased;
    arrived := 0;
    errors := 0;
    undefine first_flow;

    a := init_a;
    b := init_b;
    if third & a > 0 & b > 0 then
      b := 0;
    end;
    if a = 2 & b = 2 then
      b := 1;
    end;

    for p : Pkt do
      undefine ctx[p];
      ctx[p].st := P_IDLE;
      ctx[p].owner := false;
      ctx[p].flk := L_IDLE;
      ctx[p].flk_insert := false;
      ctx[p].read_hit := false;
      ctx[p].pending := C_NO_COMMAND;
      ctx[p].command := C_NO_COMMAND;
      ctx[p].recorded := false;
      ctx[p].reused := false;
      ctx[p].held := NLOCK;
      ctx[p].clean := false;
      for q : Pkt do
        ctx[p].after[q] := false;
      end;
    end;
    for t : Thr do
      undefine thr[t];
      thr[t].busy := false;
      thr[t].dead := false;
    end;
    for e : LockId do
      undefine lck[e];
      lck[e].valid := false;
      lck[e].n := 0;
    end;
    undefine parse_q;
    parse_q.n := 0;
    undefine ready_q;
    ready_q.n := 0;
    undefine dsp_fsc;
    dsp_fsc.n := 0;
    undefine fsc_flk;
    fsc_flk.n := 0;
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
    for s : Slot do
      undefine claim[s];
      claim[s].st := C_NONE;
      undefine dram_bucket[s];
      dram_bucket[s].valid := false;
      undefine dram_entry[s];
      dram_entry[s].valid := false;
    end;
    for k : Key do
      ref_exists[k] := false;
      ref_reply[k] := false;
      ref_poison[k] := false;
    end;
    for f : Flow do
      ref_ver[f] := 0;
      pair_left[f] := false;
    end;

    -- Place the third flow in the last slot
    if third then
      dram_bucket[NSLOT - 1].valid := true;
      dram_bucket[NSLOT - 1].sig := NFLOW;
      dram_entry[NSLOT - 1].valid := true;
      dram_entry[NSLOT - 1].key := NFLOW;
      dram_entry[NSLOT - 1].ver := 0;
      dram_entry[NSLOT - 1].reply := false;
      dram_entry[NSLOT - 1].poison := false;
      ref_exists[NFLOW] := true;
    end;

    -- Place flows A and B. A poisoned flow's newest copy has its poison bit set.
    next := 0;
    for f : Flow do
      if (f = 0 & a > 0) | (f = 1 & b > 0) then
        lost := POISON & ((f = 0 & poison_a) | (f = 1 & poison_b));
        dram_bucket[next].valid := true;
        dram_bucket[next].sig := f;
        dram_entry[next].valid := true;
        dram_entry[next].key := f;
        dram_entry[next].ver := 0;
        dram_entry[next].reply := f = 1 & reply;
        dram_entry[next].poison := false;
        ref_exists[f] := true;
        ref_reply[f] := f = 1 & reply;
        ref_poison[f] := lost;
        if (f = 0 & a = 2) | (f = 1 & b = 2) then
          way[0].valid := true;
          way[0].pin := false;
          way[0].dirty := true;
          way[0].line.key := f;
          way[0].line.slot := next;
          way[0].line.ver := 1;
          way[0].line.reply := f = 1 & reply;
          way[0].line.poison := lost;
          ref_ver[f] := 1;
        else
          dram_entry[next].poison := lost;
        end;
        if next + 1 < NSLOT then
          next := next + 1;
        end;
      end;
    end;
  end;
end;
