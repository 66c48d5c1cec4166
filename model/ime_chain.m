-- Chain messages between the counter level, two tree levels and the root

const
  NUM_CHAINS : 3;
  MAX_VALUE  : 4;
  BUF_SLOTS  : 2;
  ROOT_SLOTS : 2;
  TOP        : 2;
  EVICTIONS  : 1;

  -- Protocol rules, every one true in the design. A variant clears one of
  -- them to show the failure that the rule prevents.
  IN_ORDER_EMIT       : true;
  END_RECORDS         : true;
  DUE_RECORDS         : true;
  POP_OLDER_OR_EQUAL  : true;
  MERGED_FETCHER_VERI : true;
  EARLY_FILL          : true;

  -- Pin scope of a cache line: 2 until the chains on its node are emitted,
  -- 1 only while a chain on it waits for its hash, 0 never
  PIN_SCOPE           : 2;

  -- Memory may answer one fetch per run with the previous version of the
  -- node or counter block
  TAMPER              : true;

type
  Seq      : 0..NUM_CHAINS-1;
  Count    : 0..NUM_CHAINS;
  Value    : 0..MAX_VALUE;
  Child    : 0..1;
  Slot     : 0..1;
  TreeLvl  : 1..TOP;
  FetchLvl : 0..TOP;
  AnyLvl   : 0..TOP+1;
  BufIdx   : 0..BUF_SLOTS-1;
  BufCount : 0..BUF_SLOTS;
  BufFind  : -1..BUF_SLOTS-1;
  RootIdx  : 0..ROOT_SLOTS-1;
  RootCount: 0..ROOT_SLOTS;
  CtxFind  : -1..NUM_CHAINS-1;

  Op : enum { VERI, UPD };

  -- Level-1 nodes use slot 0 only and keep slot 1 at zero. The hash of a
  -- node is its content, so equal content gives an equal hash and any
  -- change a different one.
  Content    : array [Slot] of Value;
  LevelFlags : array [FetchLvl] of boolean;

  Msg : record
    seq   : Seq;
    op    : Op;
    spec  : boolean;
    cf    : boolean;
    index : Child;
    hash  : Content;
    taint : boolean;
  end;

  Queue : record
    msg : array [Seq] of Msg;
    n   : Count;
  end;

  CtxState : enum { C_WAIT, C_READY };

  Ctx : record
    seq     : Seq;
    node    : Child;
    op      : Op;
    state   : CtxState;
    spec    : boolean;
    fetched : boolean;
    hash    : Content;
    taint   : boolean;
  end;

  CheckState : enum { K_NONE, K_DATA, K_QUEUED, K_HASHING, K_DONE };
  UpdState   : enum { U_NONE, U_HASHING, U_DONE };

  Entry : record
    node    : Child;
    seq     : Seq;
    upd     : boolean;
    fetcher : Seq;
    check   : CheckState;
    uhash   : UpdState;
    merge   : array [Slot] of Value;
    base    : Content;
    data    : Content;
    btaint  : boolean;
    taint   : boolean;
    newest  : Seq;
  end;

  Line : record
    valid : boolean;
    node  : Child;
    data  : Content;
    dirty : boolean;
  end;

  JobKind : enum { J_CHECK, J_UPD };

  Job : record
    busy  : boolean;
    kind  : JobKind;
    owner : Seq;
    data  : Content;
    taint : boolean;
  end;

  PendExpect : record
    valid : boolean;
    node  : Child;
    slot  : Slot;
  end;

  Level : record
    inq     : Queue;
    ctx     : array [Seq] of Ctx;
    ctx_n   : Count;
    buf     : array [BufIdx] of Entry;
    buf_n   : BufCount;
    line    : Line;
    job     : array [Child] of Job;
    pexp    : array [Seq] of PendExpect;
    mem     : array [Child] of Content;
  end;

  RootEntry : record
    seq   : Seq;
    data  : Content;
    taint : boolean;
  end;

  ChainRec : record
    has_chk     : LevelFlags;
    chk         : array [FetchLvl] of Content;
    chk_taint   : LevelFlags;
    has_exp     : LevelFlags;
    exp         : array [FetchLvl] of Content;
    due         : LevelFlags;
    has_end     : boolean;
    end_trusted : boolean;
    filled      : boolean;
  end;

  Mshr : record
    busy   : boolean;
    seq    : Seq;
    data   : Value;
    taint  : boolean;
    hashed : boolean;
  end;

var
  -- counter level
  ctr       : array [Child] of Value;
  ctr_mem   : array [Child] of Value;
  ctr_on    : array [Child] of boolean;
  mshr      : array [Child] of Mshr;
  chains    : Count;
  chain_op  : array [Seq] of Op;
  chain_blk : array [Seq] of Child;
  draining  : boolean;
  tampered  : boolean;
  evictions : 0..EVICTIONS;

  -- tree levels and root
  L         : array [TreeLvl] of Level;
  rootq     : Queue;
  root      : Content;
  rbuf      : array [RootIdx] of RootEntry;
  rbuf_n    : RootCount;

  -- verifier
  rec       : array [Seq] of ChainRec;
  passed    : Count;
  locked    : boolean;

-- Tree geometry: block b sits in level-1 node b, level-1 node i in slot i of
-- the single level-2 node, and the level-2 node under the root.

function ParentNode(k: TreeLvl; c: Child): Child;
begin
  if k = 1 then return c; else return 0; endif;
end;

function ParentSlot(k: TreeLvl; c: Child): Slot;
begin
  if k = 1 then return 0; else return c; endif;
end;

function Pair(a: Value; b: Value): Content;
var c: Content;
begin
  c[0] := a; c[1] := b; return c;
end;

-- Entry of a child as the child level would hash it
function EntryOf(c: Content; s: Slot): Content;
begin
  return Pair(c[s], 0);
end;

-- Hash of a level-k node as its parent stores it
function HashOf(k: FetchLvl; c: Content): Content;
begin
  if k = TOP then return c; else return Pair(c[0], 0); endif;
end;

function Genuine(k: TreeLvl; n: Child): Content;
begin
  if k = 1 then return Pair(ctr[n], 0); else return Pair(ctr[0], ctr[1]); endif;
end;

-- The previous version of a node: one entry one step back
function Older(a: Content; b: Content): boolean;
begin
  return (a[0] + 1 = b[0] & a[1] = b[1]) | (a[0] = b[0] & a[1] + 1 = b[1]);
end;

function NoFlags(): LevelFlags;
var m: LevelFlags;
begin
  for j: FetchLvl do m[j] := false; endfor;
  return m;
end;

-- Queues

procedure Push(var q: Queue; m: Msg);
begin
  assert q.n < NUM_CHAINS "queue overflow";
  q.msg[q.n] := m;
  q.n := q.n + 1;
end;

procedure Pop(var q: Queue);
begin
  for i: Seq do
    if i + 1 < q.n then q.msg[i] := q.msg[i + 1]; endif;
  endfor;
  q.n := q.n - 1;
  undefine q.msg[q.n];
end;

-- Records to the verifier

procedure SendCheck(s: Seq; j: FetchLvl; h: Content; t: boolean);
begin
  assert s >= passed "check record after the chain passed";
  assert !rec[s].has_chk[j] "second check record";
  rec[s].has_chk[j] := true;
  rec[s].chk[j] := h;
  rec[s].chk_taint[j] := t;
  if rec[s].has_exp[j] & rec[s].exp[j] != h then locked := true; endif;
end;

procedure SendExpect(s: Seq; j: FetchLvl; h: Content);
begin
  assert s >= passed "expect record after the chain passed";
  assert !rec[s].has_exp[j] "second expect record";
  rec[s].has_exp[j] := true;
  rec[s].exp[j] := h;
  if rec[s].has_chk[j] & rec[s].chk[j] != h then locked := true; endif;
end;

-- A level that takes a chain with child fetched announces the pair it owes,
-- at intake and so before the chain can end
procedure SendDue(s: Seq; j: FetchLvl);
begin
  assert s >= passed "due record after the chain passed";
  assert !rec[s].due[j] "second due record";
  rec[s].due[j] := true;
end;

procedure SendEnd(s: Seq; k: AnyLvl; trusted: boolean);
begin
  assert s >= passed "end record after the chain passed";
  assert !rec[s].has_end "second end record";
  rec[s].has_end := true;
  rec[s].end_trusted := trusted;
end;

-- Level tables

function NewestEntry(k: TreeLvl; n: Child): BufFind;
var f: BufFind;
begin
  f := -1;
  for i: BufIdx do
    if i < L[k].buf_n then
      if L[k].buf[i].node = n then f := i; endif;
    endif;
  endfor;
  return f;
end;

function LineHit(k: TreeLvl; n: Child): boolean;
begin
  return L[k].line.valid & L[k].line.node = n;
end;

function FindCtx(k: TreeLvl; s: Seq): CtxFind;
var f: CtxFind;
begin
  f := -1;
  for i: Seq do
    if i < L[k].ctx_n then
      if L[k].ctx[i].seq = s then f := i; endif;
    endif;
  endfor;
  return f;
end;

procedure AddCtx(k: TreeLvl; s: Seq; n: Child; o: Op; st: CtxState;
                 sp: boolean; f: boolean);
var c: Ctx;
begin
  c.seq := s;
  c.node := n;
  c.op := o;
  c.state := st;
  c.spec := sp;
  c.fetched := f;
  undefine c.hash;
  c.taint := false;
  L[k].ctx[L[k].ctx_n] := c;
  L[k].ctx_n := L[k].ctx_n + 1;
end;

procedure RemoveCtx(k: TreeLvl; at: Seq);
begin
  for i: Seq do
    if i >= at & i + 1 < L[k].ctx_n then L[k].ctx[i] := L[k].ctx[i + 1]; endif;
  endfor;
  L[k].ctx_n := L[k].ctx_n - 1;
  undefine L[k].ctx[L[k].ctx_n];
end;

procedure AddEntry(k: TreeLvl; e: Entry);
begin
  assert L[k].buf_n < BUF_SLOTS "speculative buffer overflow";
  L[k].buf[L[k].buf_n] := e;
  L[k].buf_n := L[k].buf_n + 1;
end;

-- A node is pinned while a version of it has not had its hash emitted to
-- the parent
function Pinned(k: TreeLvl; n: Child): boolean;
begin
  if PIN_SCOPE = 0 then return false; endif;
  return exists i: Seq do
    i < L[k].ctx_n & L[k].ctx[i].node = n
    & ((PIN_SCOPE = 2 & L[k].ctx[i].op = UPD) | L[k].ctx[i].state = C_WAIT)
  endexists;
end;

function NeedsEntry(k: TreeLvl; m: Msg): boolean;
var n: Child; e: BufFind;
begin
  n := ParentNode(k, m.index);
  e := NewestEntry(k, n);
  if m.op = VERI then
    return e < 0 & !LineHit(k, n);
  elsif e >= 0 then
    return L[k].buf[e].uhash != U_NONE;
  else
    return !(LineHit(k, n) & !m.spec);
  endif;
end;

procedure NewFetch(k: TreeLvl; n: Child; s: Seq; u: boolean);
var e: Entry;
begin
  e.node := n;
  e.seq := s;
  e.upd := u;
  e.fetcher := s;
  e.check := K_DATA;
  e.uhash := U_NONE;
  undefine e.merge;
  undefine e.base;
  undefine e.data;
  e.btaint := false;
  e.taint := false;
  e.newest := s;
  AddEntry(k, e);
end;

procedure NewVersion(k: TreeLvl; n: Child; s: Seq; d: Content; t: boolean);
var e: Entry;
begin
  e.node := n;
  e.seq := s;
  e.upd := true;
  undefine e.fetcher;
  e.check := K_NONE;
  e.uhash := U_NONE;
  undefine e.merge;
  undefine e.base;
  e.data := d;
  e.btaint := false;
  e.taint := t;
  e.newest := s;
  AddEntry(k, e);
end;

-- Intake of the head message at level k

procedure TakeIn(k: TreeLvl; m: Msg);
var n: Child; sl: Slot; e: BufFind; hit: boolean; d: Content;
begin
  n := ParentNode(k, m.index);
  sl := ParentSlot(k, m.index);
  e := NewestEntry(k, n);
  hit := LineHit(k, n);

  -- expected entry for a fetched child, from the version before this update
  if m.cf then
    SendDue(m.seq, k - 1);
    if e >= 0 then
      if L[k].buf[e].check = K_DATA then
        if isundefined(L[k].buf[e].merge[sl]) then
          L[k].pexp[m.seq].valid := true;
          L[k].pexp[m.seq].node := n;
          L[k].pexp[m.seq].slot := sl;
        else
          SendExpect(m.seq, k - 1, Pair(L[k].buf[e].merge[sl], 0));
        endif;
      else
        SendExpect(m.seq, k - 1, EntryOf(L[k].buf[e].data, sl));
      endif;
    elsif hit then
      SendExpect(m.seq, k - 1, EntryOf(L[k].line.data, sl));
    else
      L[k].pexp[m.seq].valid := true;
      L[k].pexp[m.seq].node := n;
      L[k].pexp[m.seq].slot := sl;
    endif;
  endif;

  if m.op = VERI then
    if e >= 0 then
      SendEnd(m.seq, k, false);
    elsif hit then
      SendEnd(m.seq, k, true);
    else
      NewFetch(k, n, m.seq, false);
      AddCtx(k, m.seq, n, VERI, C_READY, false, true);
    endif;

  elsif e >= 0 & L[k].buf[e].uhash = U_NONE then
    -- merge into the newest unhashed version, which takes the newer seq
    cover "update merged into a node still being fetched" L[k].buf[e].check = K_DATA;
    cover "update merged into a fetched node of a VERI chain" !L[k].buf[e].upd;
    if L[k].buf[e].check = K_DATA then
      L[k].buf[e].merge[sl] := m.hash[0];
    else
      L[k].buf[e].data[sl] := m.hash[0];
    endif;
    L[k].buf[e].upd := true;
    L[k].buf[e].seq := m.seq;
    if m.seq > L[k].buf[e].newest then L[k].buf[e].newest := m.seq; endif;
    L[k].buf[e].taint := L[k].buf[e].taint | m.taint;
    AddCtx(k, m.seq, n, UPD, C_WAIT, true, false);

  elsif e >= 0 then
    d := L[k].buf[e].data;
    d[sl] := m.hash[0];
    NewVersion(k, n, m.seq, d, L[k].buf[e].taint | m.taint);
    AddCtx(k, m.seq, n, UPD, C_WAIT, true, false);

  elsif hit & !m.spec then
    assert !m.taint "trusted update carries unverified data";
    cover "trusted update while the node has a hash job out" L[k].job[n].busy;
    L[k].line.data[sl] := m.hash[0];
    L[k].line.dirty := true;
    AddCtx(k, m.seq, n, UPD, C_WAIT, false, false);

  elsif hit then
    d := L[k].line.data;
    d[sl] := m.hash[0];
    NewVersion(k, n, m.seq, d, m.taint);
    AddCtx(k, m.seq, n, UPD, C_WAIT, true, false);

  else
    NewFetch(k, n, m.seq, true);
    L[k].buf[L[k].buf_n - 1].merge[sl] := m.hash[0];
    L[k].buf[L[k].buf_n - 1].taint := m.taint;
    AddCtx(k, m.seq, n, UPD, C_WAIT, true, true);
  endif;
end;

-- Newest waiting chain on a node, the one a new hash job serves
function NewestWaiting(k: TreeLvl; n: Child): CtxFind;
var f: CtxFind;
begin
  f := -1;
  for i: Seq do
    if i < L[k].ctx_n then
      if L[k].ctx[i].node = n & L[k].ctx[i].state = C_WAIT then f := i; endif;
    endif;
  endfor;
  return f;
end;

function CheckQueued(k: TreeLvl; n: Child): BufFind;
var f: BufFind;
begin
  f := -1;
  for i: BufIdx do
    if i < L[k].buf_n then
      if L[k].buf[i].node = n & L[k].buf[i].check = K_QUEUED then f := i; endif;
    endif;
  endfor;
  return f;
end;

function CanSubmit(k: TreeLvl; n: Child): boolean;
var e: BufFind;
begin
  if L[k].job[n].busy then return false; endif;
  if CheckQueued(k, n) >= 0 then return true; endif;
  if NewestWaiting(k, n) < 0 then return false; endif;
  e := NewestEntry(k, n);
  if e >= 0 then
    return L[k].buf[e].check = K_NONE | L[k].buf[e].check = K_DONE;
  endif;
  return true;
end;

procedure Submit(k: TreeLvl; n: Child);
var e: BufFind; w: CtxFind; ws: Seq; i: Count;
begin
  e := CheckQueued(k, n);
  if e >= 0 then
    L[k].job[n].busy := true;
    L[k].job[n].kind := J_CHECK;
    L[k].job[n].owner := L[k].buf[e].fetcher;
    L[k].job[n].data := L[k].buf[e].base;
    L[k].job[n].taint := L[k].buf[e].btaint;
    L[k].buf[e].check := K_HASHING;
  else
    w := NewestWaiting(k, n);
    ws := L[k].ctx[w].seq;
    e := NewestEntry(k, n);
    L[k].job[n].busy := true;
    L[k].job[n].kind := J_UPD;
    L[k].job[n].owner := ws;
    if e >= 0 then
      assert L[k].buf[e].uhash = U_NONE "second hash job on one version";
      L[k].job[n].data := L[k].buf[e].data;
      L[k].job[n].taint := L[k].buf[e].taint;
      L[k].buf[e].uhash := U_HASHING;
    else
      assert LineHit(k, n) "trusted update without its line";
      L[k].job[n].data := L[k].line.data;
      L[k].job[n].taint := false;
    endif;

    -- older chains merged into this version end here, or go on as VERI
    -- when they fetched the node at this level
    i := 0;
    while i < L[k].ctx_n do
      if L[k].ctx[i].node = n & L[k].ctx[i].state = C_WAIT & L[k].ctx[i].seq != ws then
        if L[k].ctx[i].fetched & MERGED_FETCHER_VERI then
          cover "merged chain that fetched the node goes on as VERI" true;
          L[k].ctx[i].op := VERI;
          L[k].ctx[i].state := C_READY;
          i := i + 1;
        else
          SendEnd(L[k].ctx[i].seq, k, false);
          RemoveCtx(k, i);
        endif;
      else
        i := i + 1;
      endif;
    endwhile;
  endif;
end;

-- A level presents a hash request as soon as the node has no job out
procedure Kick(k: TreeLvl; n: Child);
begin
  if CanSubmit(k, n) then Submit(k, n); endif;
end;

procedure JobDone(k: TreeLvl; n: Child);
var c: CtxFind;
begin
  if L[k].job[n].kind = J_CHECK then
    SendCheck(L[k].job[n].owner, k, HashOf(k, L[k].job[n].data), L[k].job[n].taint);
    for i: BufIdx do
      if i < L[k].buf_n then
        if L[k].buf[i].node = n & L[k].buf[i].check = K_HASHING then
          L[k].buf[i].check := K_DONE;
        endif;
      endif;
    endfor;
  else
    c := FindCtx(k, L[k].job[n].owner);
    assert c >= 0 "hash result without its chain";
    assert L[k].ctx[c].state = C_WAIT "hash result for a chain not waiting";
    L[k].ctx[c].state := C_READY;
    L[k].ctx[c].hash := HashOf(k, L[k].job[n].data);
    L[k].ctx[c].taint := L[k].job[n].taint;
    for i: BufIdx do
      if i < L[k].buf_n then
        if L[k].buf[i].node = n & L[k].buf[i].uhash = U_HASHING then
          L[k].buf[i].uhash := U_DONE;
        endif;
      endif;
    endfor;
  endif;
  undefine L[k].job[n];
  L[k].job[n].busy := false;
  Kick(k, n);
end;

procedure Emit(k: TreeLvl; at: Seq);
var c: Ctx; m: Msg;
begin
  c := L[k].ctx[at];
  assert c.state = C_READY "emit before ready";
  m.seq := c.seq;
  m.op := c.op;
  m.spec := c.spec;
  m.cf := c.fetched;
  m.index := c.node;
  if c.op = UPD then
    m.hash := c.hash;
    m.taint := c.taint;
  else
    undefine m.hash;
    m.taint := false;
  endif;
  if k = TOP then Push(rootq, m); else Push(L[k + 1].inq, m); endif;
  RemoveCtx(k, at);
end;

procedure Evict(k: TreeLvl);
begin
  if L[k].line.dirty then
    L[k].mem[L[k].line.node] := L[k].line.data;
  endif;
  undefine L[k].line;
  L[k].line.valid := false;
end;

-- Release of chain s: every head entry with an older or equal seq pops
procedure PopLevel(k: TreeLvl; s: Seq);
var e: Entry; go: boolean;
begin
  go := true;
  while go & L[k].buf_n > 0 do
    e := L[k].buf[0];
    if (POP_OLDER_OR_EQUAL & e.seq <= s) | (!POP_OLDER_OR_EQUAL & e.seq = s) then
      assert e.newest <= s "entry released before every chain in it passed";
      assert e.check = K_NONE | e.check = K_DONE "entry released before its check";
      assert !e.upd | e.uhash = U_DONE "entry released before its hash";
      assert !e.taint "unverified node released";
      cover "entry of an older chain popped behind a newer one" e.seq < s;
      for i: BufIdx do
        if i + 1 < L[k].buf_n then L[k].buf[i] := L[k].buf[i + 1]; endif;
      endfor;
      L[k].buf_n := L[k].buf_n - 1;
      undefine L[k].buf[L[k].buf_n];

      if LineHit(k, e.node) then
        assert L[k].line.data[0] <= e.data[0] & L[k].line.data[1] <= e.data[1]
               "release overwrites a newer cached version";
        L[k].line.data := e.data;
        L[k].line.dirty := L[k].line.dirty | e.upd;
      elsif !L[k].line.valid | !Pinned(k, L[k].line.node) then
        if L[k].line.valid then Evict(k); endif;
        L[k].line.valid := true;
        L[k].line.node := e.node;
        L[k].line.data := e.data;
        L[k].line.dirty := e.upd;
      elsif e.upd then
        cover "released node written to memory, its way pinned" true;
        L[k].mem[e.node] := e.data;
      endif;
    else
      go := false;
    endif;
  endwhile;
end;

procedure PopRoot(s: Seq);
var go: boolean;
begin
  go := true;
  while go & rbuf_n > 0 do
    if (POP_OLDER_OR_EQUAL & rbuf[0].seq <= s) | (!POP_OLDER_OR_EQUAL & rbuf[0].seq = s) then
      assert !rbuf[0].taint "unverified root released";
      root := rbuf[0].data;
      for i: RootIdx do
        if i + 1 < rbuf_n then rbuf[i] := rbuf[i + 1]; endif;
      endfor;
      rbuf_n := rbuf_n - 1;
      undefine rbuf[rbuf_n];
    else
      go := false;
    endif;
  endwhile;
end;

procedure Fill(s: Seq);
var b: Child;
begin
  b := chain_blk[s];
  assert mshr[b].busy & mshr[b].seq = s "fill without its miss";
  assert !mshr[b].taint "unverified counter block filled";
  assert mshr[b].data = ctr[b] "stale counter block filled";
  ctr_on[b] := true;
  undefine mshr[b];
  mshr[b].busy := false;
  rec[s].filled := true;
end;

-- Verifier conditions

-- Every owed pair present, after the end record. Without due records the
-- verifier can only ask that the checks it holds have their expects.
function Complete(s: Seq): boolean;
begin
  if END_RECORDS & !rec[s].has_end then return false; endif;
  if DUE_RECORDS then
    return forall j: FetchLvl do
      !rec[s].due[j] | (rec[s].has_chk[j] & rec[s].has_exp[j])
    endforall;
  endif;
  return forall j: FetchLvl do !rec[s].has_chk[j] | rec[s].has_exp[j] endforall;
end;

function Matches(s: Seq): boolean;
begin
  return forall j: FetchLvl do
    !(rec[s].has_chk[j] & rec[s].has_exp[j]) | rec[s].chk[j] = rec[s].exp[j]
  endforall;
end;

function Mismatch(s: Seq): boolean;
begin
  return exists j: FetchLvl do
    rec[s].has_chk[j] & rec[s].has_exp[j] & rec[s].chk[j] != rec[s].exp[j]
  endexists;
end;

function EarlyReady(s: Seq): boolean;
begin
  return s < chains & s >= passed & chain_op[s] = VERI & !rec[s].filled
         & rec[s].has_end & rec[s].end_trusted & Complete(s) & Matches(s);
end;

function LevelIdle(k: TreeLvl): boolean;
begin
  return L[k].inq.n = 0 & L[k].ctx_n = 0 & L[k].buf_n = 0
         & (forall n: Child do !L[k].job[n].busy endforall);
end;

function Drained(): boolean;
begin
  return draining & passed = chains & rootq.n = 0 & rbuf_n = 0
         & (forall k: TreeLvl do LevelIdle(k) endforall);
end;

function RootCurrent(): boolean;
begin
  return root[0] = ctr[0] & root[1] = ctr[1];
end;

function TreeCurrent(): boolean;
var d: Content; g: Content;
begin
  for k: TreeLvl do
    for n: Child do
      if k = 1 | n = 0 then
        if LineHit(k, n) then d := L[k].line.data; else d := L[k].mem[n]; endif;
        g := Genuine(k, n);
        if d != g then return false; endif;
      endif;
    endfor;
  endfor;
  return true;
end;

-- Memory answers a fetch with the stored node, or once per run with an
-- older version of it
function FetchAnswer(k: TreeLvl; n: Child; v0: Value; v1: Value): boolean;
var d: Content; m: Content;
begin
  if k < TOP & v1 != 0 then return false; endif;
  d := Pair(v0, v1);
  m := L[k].mem[n];
  return d = m | (TAMPER & !tampered & Older(d, m));
end;

--------------------------------------------------------------------------
-- Start: a consistent tree over counters of 1, with a choice of what is on
-- chip at each level

ruleset c0: boolean; c1: boolean; l1: 0..2; l2: boolean do
startstate "warm caches"
  for b: Child do ctr[b] := 1; ctr_mem[b] := 1; undefine mshr[b]; mshr[b].busy := false; endfor;
  ctr_on[0] := c0;
  ctr_on[1] := c1;
  chains := 0;
  undefine chain_op;
  undefine chain_blk;
  draining := false;
  tampered := false;
  evictions := 0;

  for k: TreeLvl do
    undefine L[k];
    L[k].inq.n := 0;
    L[k].ctx_n := 0;
    L[k].buf_n := 0;
    L[k].line.valid := false;
    for n: Child do L[k].job[n].busy := false; endfor;
    for s: Seq do L[k].pexp[s].valid := false; endfor;
  endfor;
  L[1].mem[0] := Pair(1, 0);
  L[1].mem[1] := Pair(1, 0);
  L[2].mem[0] := Pair(1, 1);
  L[2].mem[1] := Pair(0, 0);
  if l1 < 2 then
    L[1].line.valid := true;
    L[1].line.node := l1;
    L[1].line.data := Pair(1, 0);
    L[1].line.dirty := false;
  endif;
  if l2 then
    L[2].line.valid := true;
    L[2].line.node := 0;
    L[2].line.data := Pair(1, 1);
    L[2].line.dirty := false;
  endif;

  undefine rootq;
  rootq.n := 0;
  root := Pair(1, 1);
  undefine rbuf;
  rbuf_n := 0;

  undefine rec;
  for s: Seq do
    rec[s].has_chk := NoFlags();
    rec[s].chk_taint := NoFlags();
    rec[s].has_exp := NoFlags();
    rec[s].due := NoFlags();
    rec[s].has_end := false;
    rec[s].filled := false;
  endfor;
  passed := 0;
  locked := false;
endstartstate;
endruleset;

--------------------------------------------------------------------------
-- Counter level: new chains, in seq order

ruleset b: Child do
  rule "write hit starts UPD"
    !locked & !draining & chains < NUM_CHAINS & ctr_on[b] & !mshr[b].busy & ctr[b] < MAX_VALUE
  ==>
  var m: Msg;
  begin
    ctr[b] := ctr[b] + 1;
    m.seq := chains;
    m.op := UPD;
    m.spec := false;
    m.cf := false;
    m.index := b;
    m.hash := Pair(ctr[b], 0);
    m.taint := false;
    Push(L[1].inq, m);
    chain_op[chains] := UPD;
    chain_blk[chains] := b;
    chains := chains + 1;
  endrule;

  ruleset v: Value do
  rule "miss starts VERI"
    !locked & !draining & chains < NUM_CHAINS & !ctr_on[b] & !mshr[b].busy
    & (v = ctr_mem[b] | (TAMPER & !tampered & v + 1 = ctr_mem[b]))
  ==>
  var m: Msg;
  begin
    if v != ctr_mem[b] then tampered := true; endif;
    cover "stale counter block returned" v != ctr_mem[b];
    mshr[b].busy := true;
    mshr[b].seq := chains;
    mshr[b].data := v;
    mshr[b].taint := v != ctr_mem[b];
    mshr[b].hashed := false;
    m.seq := chains;
    m.op := VERI;
    m.spec := false;
    m.cf := true;
    m.index := b;
    undefine m.hash;
    m.taint := false;
    Push(L[1].inq, m);
    chain_op[chains] := VERI;
    chain_blk[chains] := b;
    chains := chains + 1;
  endrule;
  endruleset;

  rule "counter block hashed"
    !locked & mshr[b].busy & !mshr[b].hashed
  ==>
  begin
    SendCheck(mshr[b].seq, 0, Pair(mshr[b].data, 0), mshr[b].taint);
    mshr[b].hashed := true;
  endrule;

  rule "evict counter block"
    !locked & ctr_on[b] & evictions < EVICTIONS
  ==>
  begin
    evictions := evictions + 1;
    ctr_mem[b] := ctr[b];
    ctr_on[b] := false;
  endrule;
endruleset;

rule "power-fail warning stops new chains"
  !draining
==>
begin
  draining := true;
endrule;

--------------------------------------------------------------------------
-- Tree levels

ruleset k: TreeLvl do
  rule "intake"
    !locked & L[k].inq.n > 0
    & (!NeedsEntry(k, L[k].inq.msg[0]) | L[k].buf_n < BUF_SLOTS)
  ==>
  var m: Msg;
  begin
    m := L[k].inq.msg[0];
    Pop(L[k].inq);
    TakeIn(k, m);
    Kick(k, ParentNode(k, m.index));
  endrule;

  ruleset n: Child do
    rule "hash job returns"
      !locked & L[k].job[n].busy
    ==>
    begin
      JobDone(k, n);
    endrule;
  endruleset;

  ruleset i: BufIdx; v0: Value; v1: Value do
    rule "fetch returns"
      !locked & i < L[k].buf_n & L[k].buf[i].check = K_DATA
      & FetchAnswer(k, L[k].buf[i].node, v0, v1)
    ==>
    var d: Content; n: Child;
    begin
      n := L[k].buf[i].node;
      d := Pair(v0, v1);
      if d != L[k].mem[n] then tampered := true; endif;
      cover "stale level-1 node returned" d != L[k].mem[n] & k = 1;
      cover "stale level-2 node returned" d != L[k].mem[n] & k = 2;
      L[k].buf[i].base := d;
      L[k].buf[i].btaint := d != L[k].mem[n];
      L[k].buf[i].taint := L[k].buf[i].taint | d != L[k].mem[n];
      for sl: Slot do
        if !isundefined(L[k].buf[i].merge[sl]) then d[sl] := L[k].buf[i].merge[sl]; endif;
      endfor;
      undefine L[k].buf[i].merge;
      L[k].buf[i].data := d;
      L[k].buf[i].check := K_QUEUED;
      assert !L[k].job[n].busy "hash job out on a node that was not on chip";
      for s: Seq do
        if L[k].pexp[s].valid then
          if L[k].pexp[s].node = n then
            SendExpect(s, k - 1, EntryOf(L[k].buf[i].base, L[k].pexp[s].slot));
            undefine L[k].pexp[s];
            L[k].pexp[s].valid := false;
          endif;
        endif;
      endfor;
      Kick(k, n);
    endrule;
  endruleset;

  ruleset i: Seq do
    rule "emit upward"
      !locked & i < L[k].ctx_n & L[k].ctx[i].state = C_READY
      & (i = 0 | !IN_ORDER_EMIT)
      & (k = TOP | L[k + 1].inq.n < NUM_CHAINS)
    ==>
    begin
      Emit(k, i);
    endrule;
  endruleset;

  rule "evict node"
    !locked & L[k].line.valid & !Pinned(k, L[k].line.node) & evictions < EVICTIONS
  ==>
  begin
    evictions := evictions + 1;
    Evict(k);
  endrule;
endruleset;

--------------------------------------------------------------------------
-- Root

rule "root intake"
  !locked & rootq.n > 0
  & (rootq.msg[0].op = VERI | !rootq.msg[0].spec | rbuf_n < ROOT_SLOTS)
==>
var m: Msg; newest: Content;
begin
  m := rootq.msg[0];
  Pop(rootq);
  if rbuf_n > 0 then newest := rbuf[rbuf_n - 1].data; else newest := root; endif;
  if m.cf then
    SendDue(m.seq, TOP);
    SendExpect(m.seq, TOP, newest);
  endif;
  if m.op = VERI then
    SendEnd(m.seq, TOP + 1, rbuf_n = 0);
  elsif !m.spec then
    assert rbuf_n = 0 "trusted root update behind speculative roots";
    assert !m.taint "trusted root update carries unverified data";
    root := m.hash;
    SendEnd(m.seq, TOP + 1, false);
  else
    rbuf[rbuf_n].seq := m.seq;
    rbuf[rbuf_n].data := m.hash;
    rbuf[rbuf_n].taint := m.taint;
    rbuf_n := rbuf_n + 1;
    cover "two speculative roots buffered" rbuf_n = ROOT_SLOTS;
    SendEnd(m.seq, TOP + 1, false);
  endif;
endrule;

--------------------------------------------------------------------------
-- Verifier

rule "chain passes in order"
  !locked & passed < chains & Complete(passed) & Matches(passed)
==>
var s: Seq;
begin
  s := passed;
  assert forall j: FetchLvl do !rec[s].chk_taint[j] endforall "tampered fetch passed";
  assert !DUE_RECORDS | (forall j: FetchLvl do
           (rec[s].has_chk[j] | rec[s].has_exp[j]) -> rec[s].due[j] endforall)
         "record of a pair that was never announced";
  for k: TreeLvl do PopLevel(k, s); endfor;
  PopRoot(s);
  if chain_op[s] = VERI & !rec[s].filled then Fill(s); endif;
  passed := passed + 1;
  undefine rec[s];
  rec[s].has_chk := NoFlags();
  rec[s].chk_taint := NoFlags();
  rec[s].has_exp := NoFlags();
  rec[s].due := NoFlags();
  rec[s].has_end := false;
  rec[s].filled := false;
endrule;

ruleset s: Seq do
  rule "trusted VERI fills its counter early"
    !locked & EARLY_FILL & EarlyReady(s)
  ==>
  begin
    assert forall j: FetchLvl do !rec[s].chk_taint[j] endforall "tampered fetch filled early";
    cover "counter filled before an older chain passed" s > passed;
    Fill(s);
  endrule;
endruleset;

rule "quiet"
  locked | Drained()
==>
begin
endrule;

--------------------------------------------------------------------------
-- Properties

invariant "no false fault"
  locked -> tampered;

invariant "root register current once every chain passed"
  !locked & passed = chains & rbuf_n = 0 & rootq.n = 0 & LevelIdle(TOP) -> RootCurrent();

invariant "drain ends with every buffer empty and the tree current"
  draining & passed = chains & !locked
  -> (Drained()
      & RootCurrent()
      & TreeCurrent()
      & (forall b: Child do ctr_on[b] | ctr_mem[b] = ctr[b] endforall));

invariant "a mismatch always locks"
  forall s: Seq do (s < chains & s >= passed & Mismatch(s)) -> locked endforall;

invariant "counter fill never waits for an older chain"
  forall s: Seq do EarlyReady(s) -> (EARLY_FILL | s = passed) endforall;

cover "stale fetch detected" locked;

cover "speculative buffer full with a chain waiting"
  exists k: TreeLvl do
    L[k].buf_n = BUF_SLOTS & L[k].inq.n > 0 & NeedsEntry(k, L[k].inq.msg[0])
  endexists;

cover "three chains drained"
  chains = NUM_CHAINS & Drained();

liveness "every chain ends or the region locks"
  locked | Drained();
