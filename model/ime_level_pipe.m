-- One tree level, cycle by cycle: lookup and apply stages, cache, buffer,
-- hash jobs, fetches, releases and emission

const
  NUM_CHAINS : 3;
  MAX_VALUE  : 4;
  BUF_SLOTS  : 2;
  FIFO_SLOTS : 2;

  -- Stalls and bypasses beyond the plan, every one true in the design. A
  -- variant clears one of them to show the failure it prevents.
  STORE_REREAD    : true;
  PIN_APPLY       : true;
  SUBMIT_YIELDS   : true;
  FILL_SEES_MERGE : true;
  POP_SEES_MERGE  : true;

type
  Seq      : 0..NUM_CHAINS-1;
  Count    : 0..NUM_CHAINS;
  Value    : 0..MAX_VALUE;
  Node     : 0..1;
  Slot     : 0..1;
  Child    : 0..2;
  BufIdx   : 0..BUF_SLOTS-1;
  BufCount : 0..BUF_SLOTS;
  BufFind  : -1..BUF_SLOTS-1;
  SeqFind  : -1..NUM_CHAINS-1;
  FifoIdx  : 0..FIFO_SLOTS-1;
  FifoCount: 0..FIFO_SLOTS;

  Op : enum { VERI, UPD };

  -- Children 0 and 1 sit in slots 0 and 1 of node 0, child 2 in slot 0 of
  -- node 1. A hash is the content it covers, slot 1 of node 1 stays 1.
  Content : array [Slot] of Value;

  Msg : record
    seq   : Seq;
    op    : Op;
    spec  : boolean;
    cf    : boolean;
    child : Child;
    value : Value;
  end;

  -- The lookup stage reads the node store, the apply stage uses what it
  -- returned (snap) with the tags as they are in its own cycle. snap_ok is
  -- cleared when the line is written after the read.
  Stage : record
    valid   : boolean;
    msg     : Msg;
    snap    : Content;
    snap_ok : boolean;
  end;

  CheckState : enum { K_NONE, K_DATA, K_QUEUED, K_HASHING, K_DONE };
  UpdState   : enum { U_NONE, U_HASHING, U_DONE };

  Entry : record
    node    : Node;
    seq     : Seq;
    upd     : boolean;
    fetcher : Seq;
    check   : CheckState;
    uhash   : UpdState;
    merge   : array [Slot] of Value;
    base    : Content;
    data    : Content;
    newest  : Seq;
  end;

  Line : record
    valid : boolean;
    node  : Node;
    data  : Content;
    dirty : boolean;
  end;

  JobKind : enum { J_CHECK, J_UPD };

  Job : record
    busy  : boolean;
    kind  : JobKind;
    owner : Seq;
    data  : Content;
    entry : BufFind;
  end;

  -- Chain queue, indexed by seq because chains pass the level in order
  ChainState : enum { Q_NONE, Q_WAIT, Q_READY, Q_GONE };

  Chain : record
    op       : Op;
    child    : Child;
    cf       : boolean;
    value    : Value;
    state    : ChainState;
    out_op   : Op;
    fetched  : boolean;
    hash     : Content;
    pend_exp : boolean;
    checked  : boolean;
    expected : boolean;
  end;

  Level : record
    fifo     : array [FifoIdx] of Msg;
    fifo_n   : FifoCount;
    lookup   : Stage;
    apply    : Stage;
    buf      : array [BufIdx] of Entry;
    head     : BufIdx;
    buf_n    : BufCount;
    line     : Line;
    job      : array [Node] of Job;
    mem      : array [Node] of Content;
    chain    : array [Seq] of Chain;
    chains   : Count;
    released : Count;
    emitted  : Count;
  end;

var
  S : Level;

-- Geometry and ghost values

function NodeOf(c: Child): Node;
begin
  if c = 2 then return 1; else return 0; endif;
end;

function SlotOf(c: Child): Slot;
begin
  if c = 1 then return 1; else return 0; endif;
end;

-- Version of a child after every update of a chain before seq s
function ChildBefore(c: Child; s: Count): Value;
var v: Value;
begin
  v := 1;
  for i: Seq do
    if i < s & i < S.chains then
      if S.chain[i].op = UPD & S.chain[i].child = c then v := S.chain[i].value; endif;
    endif;
  endfor;
  return v;
end;

-- Node content after every update of a chain before seq s
function NodeBefore(n: Node; s: Count): Content;
var d: Content;
begin
  if n = 0 then
    d[0] := ChildBefore(0, s);
    d[1] := ChildBefore(1, s);
  else
    d[0] := ChildBefore(2, s);
    d[1] := 1;
  endif;
  return d;
end;

-- Buffer ring

function InBuf(var o: Level; p: BufIdx): boolean;
begin
  return ((p - o.head + BUF_SLOTS) % BUF_SLOTS) < o.buf_n;
end;

function NewestEntry(var o: Level; n: Node): BufFind;
var f: BufFind; p: BufIdx;
begin
  f := -1;
  for i: BufIdx do
    if i < o.buf_n then
      p := (o.head + i) % BUF_SLOTS;
      if o.buf[p].node = n then f := p; endif;
    endif;
  endfor;
  return f;
end;

function LineHolds(var o: Level; n: Node): boolean;
begin
  return o.line.valid & o.line.node = n;
end;

-- A line is pinned while a chain on its node is between intake and emission,
-- and while the apply stage works on its node
function Pinned(var o: Level; n: Node): boolean;
begin
  if PIN_APPLY & o.apply.valid then
    if NodeOf(o.apply.msg.child) = n then return true; endif;
  endif;
  return exists s: Seq do
    (o.chain[s].state = Q_WAIT | o.chain[s].state = Q_READY)
    & o.chain[s].out_op = UPD & NodeOf(o.chain[s].child) = n
  endexists;
end;

function NeedsEntry(var o: Level; m: Msg): boolean;
var n: Node; e: BufFind;
begin
  n := NodeOf(m.child);
  e := NewestEntry(o, n);
  if m.op = VERI then
    return e < 0 & !LineHolds(o, n);
  elsif e >= 0 then
    return o.buf[e].uhash != U_NONE;
  else
    return !(LineHolds(o, n) & !m.spec);
  endif;
end;

-- Records

procedure SendExpect(s: Seq; v: Value);
begin
  assert !S.chain[s].expected "second expect record";
  assert v = ChildBefore(S.chain[s].child, s) "expected entry is not the child's version before this chain";
  S.chain[s].expected := true;
end;

procedure SendCheck(s: Seq; d: Content);
var g: Content;
begin
  g := NodeBefore(NodeOf(S.chain[s].child), s);
  assert !S.chain[s].checked "second check record";
  assert d = g "fetched node is not the version its parent holds";
  S.chain[s].checked := true;
end;

procedure EndHere(s: Seq);
begin
  S.chain[s].state := Q_GONE;
end;

procedure NewEntry(n: Node; s: Seq; u: boolean; fetched: boolean; d: Content);
var p: BufIdx; e: Entry;
begin
  assert S.buf_n < BUF_SLOTS "speculative buffer overflow";
  p := (S.head + S.buf_n) % BUF_SLOTS;
  e.node := n;
  e.seq := s;
  e.upd := u;
  e.uhash := U_NONE;
  undefine e.merge;
  undefine e.base;
  e.newest := s;
  if fetched then
    e.fetcher := s;
    e.check := K_DATA;
    undefine e.data;
  else
    undefine e.fetcher;
    e.check := K_NONE;
    e.data := d;
  endif;
  S.buf[p] := e;
  S.buf_n := S.buf_n + 1;
end;

--------------------------------------------------------------------------
-- Apply stage: the intake decision of the chain model, from the tables as
-- they are at the start of the cycle and the line as the lookup read it

procedure Apply(var o: Level);
var m: Msg; n: Node; sl: Slot; e: BufFind; hit: boolean; d: Content; s: Seq;
begin
  m := o.apply.msg;
  s := m.seq;
  n := NodeOf(m.child);
  sl := SlotOf(m.child);
  e := NewestEntry(o, n);
  hit := LineHolds(o, n);
  d := o.mem[n];

  S.chain[s].state := Q_WAIT;
  S.chain[s].out_op := m.op;
  S.chain[s].fetched := false;

  if m.cf then
    if e >= 0 then
      if o.buf[e].check = K_DATA then
        if isundefined(o.buf[e].merge[sl]) then
          S.chain[s].pend_exp := true;
        else
          SendExpect(s, o.buf[e].merge[sl]);
        endif;
      else
        SendExpect(s, o.buf[e].data[sl]);
      endif;
    elsif hit then
      SendExpect(s, o.apply.snap[sl]);
    else
      S.chain[s].pend_exp := true;
    endif;
  endif;

  if m.op = VERI then
    if e >= 0 | hit then
      EndHere(s);
    else
      NewEntry(n, s, false, true, d);
      S.chain[s].state := Q_READY;
      S.chain[s].fetched := true;
    endif;

  elsif e >= 0 & o.buf[e].uhash = U_NONE then
    if o.buf[e].check = K_DATA then
      S.buf[e].merge[sl] := m.value;
    else
      S.buf[e].data[sl] := m.value;
    endif;
    S.buf[e].upd := true;
    S.buf[e].seq := s;
    S.buf[e].newest := s;

  elsif e >= 0 then
    d := o.buf[e].data;
    d[sl] := m.value;
    NewEntry(n, s, true, false, d);

  elsif hit & !m.spec then
    cover "trusted update while the node has a hash job out" o.job[n].busy;
    d := o.apply.snap;
    d[sl] := m.value;
    S.line.data := d;
    S.line.dirty := true;

  elsif hit then
    d := o.apply.snap;
    d[sl] := m.value;
    NewEntry(n, s, true, false, d);

  else
    NewEntry(n, s, true, true, d);
    S.buf[(S.head + S.buf_n - 1) % BUF_SLOTS].merge[sl] := m.value;
    S.chain[s].fetched := true;
  endif;
end;

-- Memory returns the fetch of entry p. The merged values and pending expects
-- are taken from the view, which holds this cycle's apply stage when the
-- fill sees the merge.
procedure Fill(var v: Level; p: BufIdx);
var d: Content; n: Node;
begin
  n := S.buf[p].node;
  d := S.mem[n];
  assert d = NodeBefore(n, S.buf[p].fetcher) "memory holds a stale node";
  S.buf[p].base := d;
  for sl: Slot do
    if !isundefined(v.buf[p].merge[sl]) then d[sl] := v.buf[p].merge[sl]; endif;
  endfor;
  undefine S.buf[p].merge;
  S.buf[p].data := d;
  S.buf[p].check := K_QUEUED;
  for s: Seq do
    if v.chain[s].pend_exp & NodeOf(S.chain[s].child) = n then
      SendExpect(s, S.buf[p].base[SlotOf(S.chain[s].child)]);
      S.chain[s].pend_exp := false;
    endif;
  endfor;
end;

-- Hash result for node n
procedure JobDone(n: Node);
var w: Seq;
begin
  w := S.job[n].owner;
  if S.job[n].kind = J_CHECK then
    SendCheck(w, S.job[n].data);
    S.buf[S.job[n].entry].check := K_DONE;
  else
    assert S.chain[w].state = Q_WAIT "hash result for a chain not waiting";
    S.chain[w].state := Q_READY;
    S.chain[w].hash := S.job[n].data;
    if S.job[n].entry >= 0 then S.buf[S.job[n].entry].uhash := U_DONE; endif;
  endif;
  undefine S.job[n];
  S.job[n].busy := false;
end;

-- Newest chain waiting on node n
function NewestWaiting(var o: Level; n: Node): SeqFind;
var f: SeqFind;
begin
  f := -1;
  for s: Seq do
    if o.chain[s].state = Q_WAIT & NodeOf(o.chain[s].child) = n then f := s; endif;
  endfor;
  return f;
end;

function CheckQueued(var o: Level; n: Node): BufFind;
var f: BufFind;
begin
  f := -1;
  for p: BufIdx do
    if InBuf(o, p) then
      if o.buf[p].node = n & o.buf[p].check = K_QUEUED then f := p; endif;
    endif;
  endfor;
  return f;
end;

function CanSubmit(var o: Level; n: Node): boolean;
var e: BufFind;
begin
  if o.job[n].busy then return false; endif;
  if CheckQueued(o, n) >= 0 then return true; endif;
  if NewestWaiting(o, n) < 0 then return false; endif;
  e := NewestEntry(o, n);
  if e >= 0 then
    return (o.buf[e].check = K_NONE | o.buf[e].check = K_DONE) & o.buf[e].uhash = U_NONE;
  endif;
  return LineHolds(o, n);
end;

-- The hash request of node n, from the tables and data at the start of the
-- cycle
procedure Submit(var o: Level; n: Node);
var p: BufFind; w: Seq;
begin
  p := CheckQueued(o, n);
  S.job[n].busy := true;
  if p >= 0 then
    S.job[n].kind := J_CHECK;
    S.job[n].owner := o.buf[p].fetcher;
    S.job[n].data := o.buf[p].base;
    S.job[n].entry := p;
    S.buf[p].check := K_HASHING;
  else
    w := NewestWaiting(o, n);
    p := NewestEntry(o, n);
    S.job[n].kind := J_UPD;
    S.job[n].owner := w;
    S.job[n].entry := p;
    if p >= 0 then
      S.job[n].data := o.buf[p].data;
      S.buf[p].uhash := U_HASHING;
    else
      S.job[n].data := o.line.data;
    endif;

    -- older chains merged into this version end here, or go on as VERI
    -- when they fetched the node
    for s: Seq do
      if o.chain[s].state = Q_WAIT & NodeOf(o.chain[s].child) = n & s != w then
        if o.chain[s].fetched then
          cover "merged chain that fetched the node goes on as VERI" true;
          S.chain[s].state := Q_READY;
          S.chain[s].out_op := VERI;
        else
          EndHere(s);
        endif;
      endif;
    endfor;
  endif;
end;

-- Release of chain r: head entries with an older or equal seq pop, their
-- seq read from the view
procedure Release(var o: Level; var v: Level; r: Seq);
var go: boolean; p: BufIdx; e: Entry;
begin
  go := true;
  while go & S.buf_n > 0 do
    p := S.head;
    e := S.buf[p];
    if (POP_SEES_MERGE | InBuf(o, p)) & v.buf[p].seq <= r then
      assert e.newest <= r "entry released before every chain in it passed";
      assert e.check = K_NONE | e.check = K_DONE "entry released before its check";
      assert !e.upd | e.uhash = U_DONE "entry released before its hash";
      undefine S.buf[p];
      S.head := (S.head + 1) % BUF_SLOTS;
      S.buf_n := S.buf_n - 1;
      if LineHolds(S, e.node) then
        S.line.data := e.data;
        S.line.dirty := S.line.dirty | e.upd;
      elsif !S.line.valid | !Pinned(o, S.line.node) then
        if S.line.valid & S.line.dirty then S.mem[S.line.node] := S.line.data; endif;
        S.line.valid := true;
        S.line.node := e.node;
        S.line.data := e.data;
        S.line.dirty := e.upd;
      elsif e.upd then
        cover "released node written to memory, its way pinned" true;
        S.mem[e.node] := e.data;
      endif;
    else
      go := false;
    endif;
  endwhile;
end;

-- Oldest chain still in the level
function Head(var o: Level): SeqFind;
var f: SeqFind;
begin
  f := -1;
  for s: Seq do
    if f < 0 & (o.chain[s].state = Q_WAIT | o.chain[s].state = Q_READY) then f := s; endif;
  endfor;
  return f;
end;

function Releasable(var o: Level): boolean;
var r: Seq;
begin
  if o.released >= o.chains then return false; endif;
  r := o.released;
  return o.chain[r].state = Q_GONE
         & (!o.chain[r].fetched | o.chain[r].checked)
         & (!o.chain[r].cf | o.chain[r].expected);
end;

function ApplyGoes(var o: Level): boolean;
begin
  return o.apply.valid & (!STORE_REREAD | o.apply.snap_ok)
         & (!NeedsEntry(o, o.apply.msg) | o.buf_n < BUF_SLOTS);
end;

-- The pipeline changes state in a cycle without any event
function Moves(var o: Level): boolean;
var h: SeqFind;
begin
  h := Head(o);
  if h >= 0 then
    if o.chain[h].state = Q_READY then return true; endif;
  endif;
  return ApplyGoes(o)
         | (STORE_REREAD & o.apply.valid & !o.apply.snap_ok)
         | (o.lookup.valid & !o.apply.valid)
         | (o.fifo_n > 0 & !o.lookup.valid);
end;

function Idle(var o: Level): boolean;
begin
  return o.fifo_n = 0 & !o.lookup.valid & !o.apply.valid & o.buf_n = 0
         & (forall n: Node do !o.job[n].busy endforall)
         & (forall s: Seq do s >= o.chains | o.chain[s].state = Q_GONE endforall);
end;

function TreeCurrent(): boolean;
var d: Content; g: Content;
begin
  for n: Node do
    if LineHolds(S, n) then d := S.line.data; else d := S.mem[n]; endif;
    g := NodeBefore(n, S.chains);
    if d != g then return false; endif;
  endfor;
  return true;
end;

--------------------------------------------------------------------------

ruleset l: 0..2 do
startstate "level"
  undefine S;
  S.fifo_n := 0;
  S.lookup.valid := false;
  S.apply.valid := false;
  S.head := 0;
  S.buf_n := 0;
  S.line.valid := false;
  for n: Node do
    S.job[n].busy := false;
    S.mem[n][0] := 1;
    S.mem[n][1] := 1;
  endfor;
  if l < 2 then
    S.line.valid := true;
    S.line.node := l;
    S.line.data := S.mem[l];
    S.line.dirty := false;
  endif;
  for s: Seq do
    S.chain[s].state := Q_NONE;
    S.chain[s].pend_exp := false;
    S.chain[s].checked := false;
    S.chain[s].expected := false;
  endfor;
  S.chains := 0;
  S.released := 0;
  S.emitted := 0;
endstartstate;
endruleset;

-- One clock cycle. The environment picks an arriving message (arrival 0 is
-- none, 1 to 3 a VERI of child 0 to 2, 4 to 9 an UPD of child 0 or 1 that is
-- trusted, speculative, or speculative with child fetched, 10 a speculative
-- UPD of child 2), one response (0 none, then the fetch of buffer slot 0 or
-- 1, then the hash of node 0 or 1), the node whose hash request is granted
-- and a release. The oldest chain is emitted as soon as it is ready.
ruleset arrival: 0..10; response: 0..BUF_SLOTS+2; grant: -1..1; release: boolean do
rule "cycle"
  (arrival > 0 | response > 0 | grant >= 0 | release | Moves(S))
  & (arrival = 0 | (S.fifo_n < FIFO_SLOTS & S.chains < NUM_CHAINS))
  & (response = 0
     | (response <= BUF_SLOTS & InBuf(S, response - 1) & S.buf[response - 1].check = K_DATA)
     | (response > BUF_SLOTS & S.job[response - BUF_SLOTS - 1].busy))
  & (grant < 0 | (CanSubmit(S, grant)
                  & !(SUBMIT_YIELDS & ApplyGoes(S) & NodeOf(S.apply.msg.child) = grant)))
  & (!release | Releasable(S))
==>
var o: Level; went: boolean; h: SeqFind; m: Msg; k: 0..5;
begin
  o := S;

  -- hash result
  if response > BUF_SLOTS then JobDone(response - BUF_SLOTS - 1); endif;

  -- apply stage
  went := ApplyGoes(o);
  if went then Apply(o); endif;

  -- fetch response
  if response > 0 & response <= BUF_SLOTS then
    cover "update merged in the cycle its node's fetch returns"
          went & o.apply.msg.op = UPD & NewestEntry(o, NodeOf(o.apply.msg.child)) = response - 1;
    if FILL_SEES_MERGE then Fill(S, response - 1); else Fill(o, response - 1); endif;
  endif;

  cover "apply stage held by a full buffer" o.apply.valid & !went & o.apply.snap_ok;
  cover "merge target released in the same cycle" went & release & o.buf_n > 0
        & NewestEntry(o, NodeOf(o.apply.msg.child)) = o.head & o.buf[o.head].seq <= o.released;

  -- release from the verifier
  if release then
    if POP_SEES_MERGE then Release(o, S, o.released); else Release(o, o, o.released); endif;
    S.released := o.released + 1;
  endif;

  -- hash request
  if grant >= 0 then Submit(o, grant); endif;

  -- emission of the oldest chain
  h := Head(o);
  if h >= 0 & o.chain[h].state = Q_READY then
    if o.chain[h].out_op = UPD then
      assert o.chain[h].hash = NodeBefore(NodeOf(o.chain[h].child), h + 1)
             "emitted hash misses an update";
    endif;
    assert h >= o.emitted "emission out of order";
    S.emitted := h + 1;
    S.chain[h].state := Q_GONE;
  endif;

  -- pipeline advance. A store read is good only if the line was not written
  -- in the same cycle or later, otherwise the apply stage reads again.
  if went | !o.apply.valid then
    undefine S.apply;
    S.apply.valid := false;
    if o.lookup.valid then
      S.apply := o.lookup;
      undefine S.lookup;
      S.lookup.valid := false;
    endif;
  endif;
  if S.apply.valid & (!o.apply.valid | (STORE_REREAD & !o.apply.snap_ok)
                      | S.apply.msg.seq != o.apply.msg.seq) then
    if o.line.valid then
      S.apply.snap := o.line.data;
    else
      S.apply.snap[0] := 0;
      S.apply.snap[1] := 0;
    endif;
    S.apply.snap_ok := true;
  endif;
  if S.apply.valid & S.line != o.line then
    cover "store read repeated after a line write" true;
    S.apply.snap_ok := false;
  endif;
  if !S.lookup.valid & o.fifo_n > 0 then
    S.lookup.valid := true;
    S.lookup.msg := o.fifo[0];
    undefine S.lookup.snap;
    S.fifo[0] := S.fifo[1];
    undefine S.fifo[1];
    S.fifo_n := S.fifo_n - 1;
  endif;

  -- arrival
  if arrival > 0 then
    m.seq := o.chains;
    if arrival <= 3 then
      m.op := VERI;
      m.child := arrival - 1;
      m.spec := true;
      m.cf := true;
      m.value := 0;
    else
      m.op := UPD;
      if arrival = 10 then
        m.child := 2;
        m.spec := true;
        m.cf := false;
      else
        k := arrival - 4;
        m.child := k % 2;
        m.spec := k >= 2;
        m.cf := k >= 4;
      endif;
      m.value := ChildBefore(m.child, o.chains) + 1;
    endif;
    S.fifo[S.fifo_n] := m;
    S.fifo_n := S.fifo_n + 1;
    S.chain[m.seq].op := m.op;
    S.chain[m.seq].child := m.child;
    S.chain[m.seq].cf := m.cf;
    S.chain[m.seq].value := m.value;
    S.chains := o.chains + 1;
  endif;
endrule;
endruleset;

-- Every cycle rule changes the state, so a state with nothing left to do
-- before the drain is complete is a deadlock
rule "quiet"
  S.chains = NUM_CHAINS & S.released = S.chains & Idle(S)
==>
begin
endrule;

cover "three chains drained" S.chains = NUM_CHAINS & S.released = S.chains & Idle(S);

invariant "drained level holds the current tree"
  (S.released = S.chains & Idle(S)) -> TreeCurrent();
