-- One tree level, cycle by cycle: lookup and apply stages, cache tags, the
-- speculative buffer table, node store rows, copies, fills, hash jobs,
-- write-backs, releases and emission

const
  NUM_CHAINS : 3;
  MAX_VALUE  : 4;
  BUF_SLOTS  : 2;
  FIFO_SLOTS : 2;
  ROWS       : 4;
  BEATS      : 2;

  -- Stalls and bypasses, every one true in the design. A variant clears one
  -- of them to show the failure it prevents.
  STORE_REREAD    : true;
  PIN_APPLY       : true;
  SUBMIT_YIELDS   : true;
  FILL_SEES_MERGE : true;
  POP_SEES_MERGE  : true;

  -- Row rules of the node store
  COPY_FOLDS      : true;
  FILL_MASK       : true;
  CHECK_ON_BEATS  : true;
  WRITE_PENDING   : true;
  JOB_FIRST_READ  : true;
  FOLD_WHEN_FULL  : true;

type
  Seq       : 0..NUM_CHAINS-1;
  Count     : 0..NUM_CHAINS;
  Value     : 0..MAX_VALUE;
  Node      : 0..1;
  Slot      : 0..BEATS-1;
  BeatCount : 0..BEATS;
  Child     : 0..2;
  BufIdx    : 0..BUF_SLOTS-1;
  BufCount  : 0..BUF_SLOTS;
  BufFind   : -1..BUF_SLOTS-1;
  SeqFind   : -1..NUM_CHAINS-1;
  FifoIdx   : 0..FIFO_SLOTS-1;
  FifoCount : 0..FIFO_SLOTS;
  Row       : 0..ROWS-1;
  RowFind   : -1..ROWS-1;

  Op : enum { VERI, UPD };

  -- Children 0 and 1 sit in slots 0 and 1 of node 0, child 2 in slot 0 of
  -- node 1. A hash is the content it covers, slot 1 of node 1 stays 1. A
  -- node moves as one beat a slot, and a hash job reads it one slot a cycle.
  Content : array [Slot] of Value;
  Mask    : array [Slot] of boolean;

  Msg : record
    seq   : Seq;
    op    : Op;
    spec  : boolean;
    cf    : boolean;
    child : Child;
    value : Value;
  end;

  -- The lookup stage reads the child's entry from the row of the node's
  -- newest version, the apply stage uses it with the tables as they are in
  -- its own cycle. snap_ok is cleared when that entry or row changes.
  Stage : record
    valid    : boolean;
    msg      : Msg;
    snap     : Value;
    snap_row : RowFind;
    snap_ok  : boolean;
  end;

  CheckState : enum { K_NONE, K_FILL, K_HASHING, K_DONE };
  UpdState   : enum { U_NONE, U_HASHING, U_DONE };
  RowState   : enum { R_FREE, R_USED, R_WRITE };

  -- Buffer table entry. mask and beats matter only while the row fills.
  Entry : record
    node    : Node;
    seq     : Seq;
    row     : Row;
    upd     : boolean;
    fetcher : Seq;
    check   : CheckState;
    uhash   : UpdState;
    mask    : Mask;
    beats   : BeatCount;
    newest  : Seq;
  end;

  Line : record
    valid : boolean;
    node  : Node;
    row   : Row;
    dirty : boolean;
  end;

  -- A new version: the source row is read in the cycle after the decision
  -- and the destination written in the next, with the entries folded in
  Copy : record
    busy  : boolean;
    read  : boolean;
    node  : Node;
    src   : Row;
    dst   : Row;
    entry : BufIdx;
    data  : Content;
    over  : array [Slot] of Value;
  end;

  -- A check job is reserved when its fetch is issued and takes the beats as
  -- they arrive. An update job reads its row one slot a cycle from the grant.
  JobKind : enum { J_CHECK, J_UPD };

  Job : record
    busy  : boolean;
    kind  : JobKind;
    owner : Seq;
    entry : BufFind;
    row   : Row;
    reads : BeatCount;
    data  : Content;
  end;

  -- One write-back at a time, its W beats taken one a cycle from its row
  WriteBack : record
    busy  : boolean;
    node  : Node;
    row   : Row;
    beats : BeatCount;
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
    rows     : array [Row] of Content;
    rstate   : array [Row] of RowState;
    line     : Line;
    copy     : Copy;
    job      : array [Node] of Job;
    wb       : WriteBack;
    mem      : array [Node] of Content;
    parent   : array [Node] of Content;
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

-- Buffer ring and rows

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

-- Row of the newest version of node n, -1 when the node is off chip
function VersionRow(var o: Level; n: Node): RowFind;
var e: BufFind;
begin
  e := NewestEntry(o, n);
  if e >= 0 then return o.buf[e].row; endif;
  if LineHolds(o, n) then return o.line.row; endif;
  return -1;
end;

function FreeRow(var o: Level): RowFind;
var f: RowFind;
begin
  f := -1;
  for r: Row do
    if f < 0 & o.rstate[r] = R_FREE then f := r; endif;
  endfor;
  return f;
end;

procedure FreeTheRow(r: Row);
begin
  assert !(S.copy.busy & (S.copy.src = r | S.copy.dst = r))
         & (forall n: Node do !S.job[n].busy | S.job[n].row != r | S.job[n].reads = BEATS endforall)
         "row freed while a store operation reads it";
  S.rstate[r] := R_FREE;
  undefine S.rows[r];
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
    return o.buf[e].uhash != U_NONE & !(FOLD_WHEN_FULL & o.buf_n = BUF_SLOTS);
  else
    return !(LineHolds(o, n) & !m.spec);
  endif;
end;

-- A message whose node has a store operation in flight waits until it
-- lands, unless it is an update folded into a copy or laid under a filling
-- row's mask. A new version also waits for the one copy register.
function Waits(var o: Level; m: Msg): boolean;
var n: Node; e: BufFind;
begin
  n := NodeOf(m.child);
  e := NewestEntry(o, n);
  if o.copy.busy & o.copy.node = n then
    if !(m.op = UPD & !m.cf & e = o.copy.entry) then return true; endif;
  endif;
  if o.copy.busy & m.op = UPD & NeedsEntry(o, m) & e >= 0 then return true; endif;
  if o.copy.busy & m.op = UPD & e < 0 & LineHolds(o, n) & m.spec then return true; endif;
  if JOB_FIRST_READ & m.op = UPD & e < 0 & LineHolds(o, n) & !m.spec
     & o.job[n].busy & o.job[n].kind = J_UPD & o.job[n].reads < BEATS then
    return true;
  endif;
  if m.op = UPD & e >= 0 & o.buf[e].uhash != U_NONE & !NeedsEntry(o, m)
     & o.job[n].busy & o.job[n].kind = J_UPD & o.job[n].reads < BEATS then
    return true;
  endif;
  return false;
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

-- New buffer entry on row r, at the tail
function NewEntry(n: Node; s: Seq; u: boolean; r: Row): BufIdx;
var p: BufIdx; e: Entry;
begin
  assert S.buf_n < BUF_SLOTS "speculative buffer overflow";
  p := (S.head + S.buf_n) % BUF_SLOTS;
  e.node := n;
  e.seq := s;
  e.row := r;
  e.upd := u;
  e.uhash := U_NONE;
  e.newest := s;
  undefine e.fetcher;
  e.check := K_NONE;
  undefine e.mask;
  undefine e.beats;
  S.buf[p] := e;
  S.buf_n := S.buf_n + 1;
  S.rstate[r] := R_USED;
  return p;
end;

-- Fetch of node n into a new row, with its check job reserved at once
function NewFetch(n: Node; s: Seq; u: boolean): BufIdx;
var p: BufIdx; r: RowFind;
begin
  r := FreeRow(S);
  assert r >= 0 "no free row for a new version";
  p := NewEntry(n, s, u, r);
  S.buf[p].fetcher := s;
  S.buf[p].check := K_FILL;
  S.buf[p].beats := 0;
  for k: Slot do S.buf[p].mask[k] := false; endfor;
  assert !S.job[n].busy "check job reserved on a node with a job out";
  S.job[n].busy := true;
  S.job[n].kind := J_CHECK;
  S.job[n].owner := s;
  S.job[n].entry := p;
  S.job[n].row := r;
  S.job[n].reads := 0;
  return p;
end;

-- New version of node n copied from row src, with entry sl replaced
procedure NewCopy(n: Node; s: Seq; src: Row; sl: Slot; v: Value);
var p: BufIdx; r: RowFind;
begin
  r := FreeRow(S);
  assert r >= 0 "no free row for a new version";
  assert !S.copy.busy "second copy in flight";
  assert forall q: BufIdx do !InBuf(S, q) | S.buf[q].row != src | S.buf[q].check != K_FILL endforall
         "version copied from a row that is still filling";
  p := NewEntry(n, s, true, r);
  S.copy.busy := true;
  S.copy.read := false;
  S.copy.node := n;
  S.copy.src := src;
  S.copy.dst := r;
  S.copy.entry := p;
  undefine S.copy.data;
  undefine S.copy.over;
  S.copy.over[sl] := v;
end;

--------------------------------------------------------------------------
-- Apply stage: the intake decision of the chain model, from the tables as
-- they are at the start of the cycle and the entry as the lookup read it

procedure Apply(var o: Level);
var m: Msg; n: Node; sl: Slot; e: BufFind; hit: boolean; s: Seq; p: BufIdx;
begin
  m := o.apply.msg;
  s := m.seq;
  n := NodeOf(m.child);
  sl := SlotOf(m.child);
  e := NewestEntry(o, n);
  hit := LineHolds(o, n);

  S.chain[s].state := Q_WAIT;
  S.chain[s].out_op := m.op;
  S.chain[s].fetched := false;

  if m.cf then
    if e >= 0 & o.buf[e].check = K_FILL & !o.buf[e].mask[sl] & o.buf[e].beats <= sl then
      S.chain[s].pend_exp := true;
    elsif e >= 0 | hit then
      assert !isundefined(o.apply.snap) "expected entry read from an unwritten row";
      SendExpect(s, o.apply.snap);
    else
      S.chain[s].pend_exp := true;
    endif;
  endif;

  if m.op = VERI then
    if e >= 0 | hit then
      EndHere(s);
    else
      p := NewFetch(n, s, false);
      S.chain[s].state := Q_READY;
      S.chain[s].fetched := true;
    endif;

  elsif e >= 0 & o.buf[e].uhash = U_NONE then
    if o.copy.busy & o.copy.entry = e then
      cover "update folded into a copy in flight" true;
      if COPY_FOLDS then
        S.copy.over[sl] := m.value;
      else
        S.rows[o.buf[e].row][sl] := m.value;
      endif;
    else
      S.rows[o.buf[e].row][sl] := m.value;
      if o.buf[e].check = K_FILL then
        cover "update laid into a row between its fill beats" o.buf[e].beats > 0;
        S.buf[e].mask[sl] := true;
      endif;
    endif;
    S.buf[e].upd := true;
    S.buf[e].seq := s;
    S.buf[e].newest := s;

  elsif e >= 0 & FOLD_WHEN_FULL & o.buf_n = BUF_SLOTS then
    -- fold into the submitted version, which a second job then covers
    cover "update folded into a version whose job was out" o.buf[e].uhash = U_HASHING;
    cover "update folded into a version whose job had returned" o.buf[e].uhash = U_DONE;
    S.rows[o.buf[e].row][sl] := m.value;
    S.buf[e].upd := true;
    S.buf[e].uhash := U_NONE;
    S.buf[e].seq := s;
    S.buf[e].newest := s;

  elsif e >= 0 then
    NewCopy(n, s, o.buf[e].row, sl, m.value);

  elsif hit & !m.spec then
    cover "trusted update while the node has a hash job out" o.job[n].busy;
    S.rows[o.line.row][sl] := m.value;
    S.line.dirty := true;

  elsif hit then
    NewCopy(n, s, o.line.row, sl, m.value);

  else
    p := NewFetch(n, s, true);
    S.rows[S.buf[p].row][sl] := m.value;
    S.buf[p].mask[sl] := true;
    S.chain[s].fetched := true;
  endif;
end;

-- Next beat of the fetch of entry p. The mask and pending expects are taken
-- from the view, which holds this cycle's apply stage when the fill sees
-- the merge.
procedure FillBeat(var o: Level; var v: Level; p: BufIdx);
var n: Node; k: Slot; x: Value; r: Row; d: Content;
begin
  n := o.buf[p].node;
  k := o.buf[p].beats;
  r := o.buf[p].row;
  d := NodeBefore(n, o.buf[p].fetcher);
  x := o.mem[n][k];
  assert x = d[k] "memory holds a stale node";
  if !(FILL_MASK & v.buf[p].mask[k]) then S.rows[r][k] := x; endif;
  if CHECK_ON_BEATS then S.job[n].data[k] := x; endif;
  for s: Seq do
    if v.chain[s].pend_exp & NodeOf(S.chain[s].child) = n & SlotOf(S.chain[s].child) = k then
      SendExpect(s, x);
      S.chain[s].pend_exp := false;
    endif;
  endfor;
  S.buf[p].beats := k + 1;
  if k + 1 = BEATS then
    if !CHECK_ON_BEATS then S.job[n].data := S.rows[r]; endif;
    S.job[n].reads := BEATS;
    S.buf[p].check := K_HASHING;
    undefine S.buf[p].mask;
    undefine S.buf[p].beats;
  endif;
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

function CanSubmit(var o: Level; n: Node): boolean;
var e: BufFind;
begin
  if o.job[n].busy then return false; endif;
  if NewestWaiting(o, n) < 0 then return false; endif;
  e := NewestEntry(o, n);
  if e >= 0 then
    return (o.buf[e].check = K_NONE | o.buf[e].check = K_DONE) & o.buf[e].uhash = U_NONE
           & !(o.copy.busy & o.copy.entry = e);
  endif;
  return LineHolds(o, n);
end;

-- The job closes its version and takes its owner. Older chains merged into
-- this version end here, or go on as VERI when they fetched the node.
procedure Seal(var o: Level; n: Node);
var w: SeqFind;
begin
  w := NewestWaiting(o, n);
  assert w >= 0 "hash job with no chain waiting";
  S.job[n].owner := w;
  if S.job[n].entry >= 0 then S.buf[S.job[n].entry].uhash := U_HASHING; endif;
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
end;

-- Grant of the hash port to node n: the first row read
procedure Submit(var o: Level; n: Node);
var p: BufFind;
begin
  p := NewestEntry(o, n);
  S.job[n].busy := true;
  S.job[n].kind := J_UPD;
  S.job[n].entry := p;
  if p >= 0 then S.job[n].row := o.buf[p].row; else S.job[n].row := o.line.row; endif;
  S.job[n].reads := 1;
  undefine S.job[n].data;
  S.job[n].data[0] := o.rows[S.job[n].row][0];
  if JOB_FIRST_READ then Seal(o, n); endif;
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
    -- A version folded into since its job read it stays open for the next job
    if S.job[n].entry >= 0 then
      if S.buf[S.job[n].entry].uhash = U_HASHING then S.buf[S.job[n].entry].uhash := U_DONE; endif;
    endif;
  endif;
  undefine S.job[n];
  S.job[n].busy := false;
end;

-- Pop of the head entry, once its chain has been released. A write-back
-- waits for the write-back register.
function PopWriteBack(var o: Level): boolean;
var e: Entry;
begin
  e := o.buf[o.head];
  if LineHolds(o, e.node) then return false; endif;
  if !o.line.valid | !Pinned(o, o.line.node) then return o.line.valid & o.line.dirty; endif;
  return e.upd;
end;

function PopGoes(var o: Level; var v: Level): boolean;
var p: BufIdx;
begin
  if o.buf_n = 0 then return false; endif;
  p := o.head;
  if !POP_SEES_MERGE & !InBuf(o, p) then return false; endif;
  if v.buf[p].seq >= o.released then return false; endif;
  return !(PopWriteBack(o) & o.wb.busy);
end;

procedure StartWriteBack(n: Node; r: Row);
begin
  assert !S.wb.busy "second write-back";
  S.wb.busy := true;
  S.wb.node := n;
  S.wb.row := r;
  S.wb.beats := 0;
  if WRITE_PENDING then
    S.rstate[r] := R_WRITE;
  else
    S.rstate[r] := R_FREE;
  endif;
end;

procedure Pop(var o: Level);
var e: Entry; p: BufIdx;
begin
  p := o.head;
  e := S.buf[p];
  assert e.newest < o.released "entry released before every chain in it passed";
  assert e.check = K_NONE | e.check = K_DONE "entry released before its check";
  assert !e.upd | e.uhash = U_DONE "entry released before its hash";
  undefine S.buf[p];
  S.head := (S.head + 1) % BUF_SLOTS;
  S.buf_n := S.buf_n - 1;
  if LineHolds(S, e.node) then
    FreeTheRow(S.line.row);
    S.line.row := e.row;
    S.line.dirty := S.line.dirty | e.upd;
  elsif !S.line.valid | !Pinned(o, S.line.node) then
    if S.line.valid then
      if S.line.dirty then
        StartWriteBack(S.line.node, S.line.row);
      else
        FreeTheRow(S.line.row);
      endif;
    endif;
    S.line.valid := true;
    S.line.node := e.node;
    S.line.row := e.row;
    S.line.dirty := e.upd;
  elsif e.upd then
    cover "released node written to memory, its way pinned" true;
    StartWriteBack(e.node, e.row);
  else
    FreeTheRow(e.row);
  endif;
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
         & !Waits(o, o.apply.msg)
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
         | (o.fifo_n > 0 & !o.lookup.valid)
         | o.copy.busy
         | (exists n: Node do o.job[n].busy & o.job[n].kind = J_UPD & o.job[n].reads < BEATS endexists)
         | PopGoes(o, o);
end;

function Idle(var o: Level): boolean;
begin
  return o.fifo_n = 0 & !o.lookup.valid & !o.apply.valid & o.buf_n = 0
         & !o.copy.busy & !o.wb.busy
         & (forall n: Node do !o.job[n].busy endforall)
         & (forall s: Seq do s >= o.chains | o.chain[s].state = Q_GONE endforall);
end;

function TreeCurrent(): boolean;
var d: Content; g: Content;
begin
  for n: Node do
    if LineHolds(S, n) then d := S.rows[S.line.row]; else d := S.mem[n]; endif;
    g := NodeBefore(n, S.chains);
    if d != g then return false; endif;
  endfor;
  return true;
end;

function ParentCurrent(): boolean;
var g: Content;
begin
  for n: Node do
    g := NodeBefore(n, S.chains);
    if S.parent[n] != g then return false; endif;
  endfor;
  return true;
end;

-- Store read of the lookup stage for a message with child fetched
procedure ReadSnap(var o: Level);
var n: Node; sl: Slot; r: RowFind;
begin
  undefine S.apply.snap;
  S.apply.snap_row := -1;
  S.apply.snap_ok := true;
  if S.apply.msg.cf then
    n := NodeOf(S.apply.msg.child);
    sl := SlotOf(S.apply.msg.child);
    r := VersionRow(o, n);
    S.apply.snap_row := r;
    if r >= 0 then
      if !isundefined(o.rows[r][sl]) then S.apply.snap := o.rows[r][sl]; endif;
    endif;
  endif;
end;

-- A read is stale once the version moved to another row or its entry changed
function SnapStale(): boolean;
var n: Node; sl: Slot; r: RowFind;
begin
  if !S.apply.msg.cf then return false; endif;
  n := NodeOf(S.apply.msg.child);
  sl := SlotOf(S.apply.msg.child);
  r := VersionRow(S, n);
  if r != S.apply.snap_row then return true; endif;
  if r < 0 then return false; endif;
  if isundefined(S.rows[r][sl]) then return !isundefined(S.apply.snap); endif;
  if isundefined(S.apply.snap) then return true; endif;
  return S.rows[r][sl] != S.apply.snap;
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
  S.copy.busy := false;
  S.wb.busy := false;
  for r: Row do S.rstate[r] := R_FREE; endfor;
  for n: Node do
    S.job[n].busy := false;
    S.mem[n][0] := 1;
    S.mem[n][1] := 1;
    S.parent[n] := S.mem[n];
  endfor;
  if l < 2 then
    S.line.valid := true;
    S.line.node := l;
    S.line.row := 0;
    S.line.dirty := false;
    S.rows[0] := S.mem[l];
    S.rstate[0] := R_USED;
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
-- UPD of child 2), one response (0 none, then the next beat of the fetch of
-- buffer slot 0 or 1, then the hash of node 0 or 1), the node whose hash
-- request is granted, a release and whether a write-back beat is taken. The
-- oldest chain is emitted as soon as it is ready, and the head entry pops
-- as soon as its chain has been released.
ruleset arrival: 0..10; response: 0..BUF_SLOTS+2; grant: -1..1; release: boolean; wbeat: boolean do
rule "cycle"
  (arrival > 0 | response > 0 | grant >= 0 | release | wbeat | Moves(S))
  & (arrival = 0 | (S.fifo_n < FIFO_SLOTS & S.chains < NUM_CHAINS))
  & (response = 0
     | (response <= BUF_SLOTS & InBuf(S, response - 1) & S.buf[response - 1].check = K_FILL
        & !(S.wb.busy & S.wb.node = S.buf[response - 1].node))
     | (response > BUF_SLOTS & S.job[response - BUF_SLOTS - 1].busy
        & S.job[response - BUF_SLOTS - 1].reads = BEATS))
  & (grant < 0 | (CanSubmit(S, grant)
                  & !(SUBMIT_YIELDS & ApplyGoes(S) & NodeOf(S.apply.msg.child) = grant)))
  & (!release | Releasable(S))
  & (!wbeat | S.wb.busy)
==>
var o: Level; went: boolean; h: SeqFind; m: Msg; k: 0..5; b: BeatCount;
begin
  o := S;

  -- hash result
  if response > BUF_SLOTS then JobDone(response - BUF_SLOTS - 1); endif;

  -- apply stage
  went := ApplyGoes(o);
  if went then Apply(o); endif;

  -- fetch beat
  if response > 0 & response <= BUF_SLOTS then
    cover "update merged in the cycle its node's beat arrives"
          went & o.apply.msg.op = UPD & NewestEntry(o, NodeOf(o.apply.msg.child)) = response - 1;
    if FILL_SEES_MERGE then FillBeat(o, S, response - 1); else FillBeat(o, o, response - 1); endif;
  endif;

  -- copy in flight
  if o.copy.busy then
    if !o.copy.read then
      S.copy.data := o.rows[o.copy.src];
      S.copy.read := true;
    else
      for sl: Slot do
        if !isundefined(S.copy.over[sl]) then S.copy.data[sl] := S.copy.over[sl]; endif;
      endfor;
      S.rows[o.copy.dst] := S.copy.data;
      undefine S.copy;
      S.copy.busy := false;
    endif;
  endif;

  -- row reads of update jobs
  for n: Node do
    if o.job[n].busy & o.job[n].kind = J_UPD & o.job[n].reads < BEATS then
      cover "trusted update held by a job's row reads"
            o.apply.valid & !went & NodeOf(o.apply.msg.child) = n & o.apply.msg.op = UPD;
      b := o.job[n].reads;
      S.job[n].data[b] := o.rows[o.job[n].row][b];
      S.job[n].reads := b + 1;
      if !JOB_FIRST_READ & b + 1 = BEATS then Seal(S, n); endif;
    endif;
  endfor;

  -- write-back beat
  if wbeat then
    b := o.wb.beats;
    S.mem[o.wb.node][b] := o.rows[o.wb.row][b];
    S.wb.beats := b + 1;
    if b + 1 = BEATS then
      if S.rstate[o.wb.row] = R_WRITE then FreeTheRow(o.wb.row); endif;
      undefine S.wb;
      S.wb.busy := false;
    endif;
  endif;

  cover "apply stage held by a full buffer" o.apply.valid & !went & o.apply.snap_ok
        & o.buf_n = BUF_SLOTS;
  cover "every row taken" FreeRow(S) < 0;

  -- release from the verifier, and pop of a released head entry
  if POP_SEES_MERGE then
    if PopGoes(o, S) then Pop(o); endif;
  else
    if PopGoes(o, o) then Pop(o); endif;
  endif;
  if release then S.released := o.released + 1; endif;

  -- hash request
  if grant >= 0 then Submit(o, grant); endif;

  -- emission of the oldest chain
  h := Head(o);
  if h >= 0 & o.chain[h].state = Q_READY then
    if o.chain[h].out_op = UPD then
      assert o.chain[h].hash = NodeBefore(NodeOf(o.chain[h].child), h + 1)
             "emitted hash is not the node as its chain left it";
      S.parent[NodeOf(o.chain[h].child)] := o.chain[h].hash;
    endif;
    assert h >= o.emitted "emission out of order";
    S.emitted := h + 1;
    S.chain[h].state := Q_GONE;
  endif;

  -- pipeline advance. A store read is good only if its entry was not written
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
    ReadSnap(o);
  endif;
  if S.apply.valid then
    if SnapStale() then
      cover "store read repeated after a row write" true;
      S.apply.snap_ok := false;
    endif;
  endif;
  if !S.lookup.valid & o.fifo_n > 0 then
    S.lookup.valid := true;
    S.lookup.msg := o.fifo[0];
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

-- The parent's entry covers the newest content once every chain has left
invariant "parent entry covers the newest node once the chains end"
  (S.fifo_n = 0 & !S.lookup.valid & !S.apply.valid
   & (forall s: Seq do s >= S.chains | S.chain[s].state = Q_GONE endforall))
  -> ParentCurrent();

invariant "drained level holds the current tree"
  (S.released = S.chains & Idle(S)) -> TreeCurrent();
