-- ============================================================================
-- hk_protocol.m  Message-level model of the home node protocol
-- ============================================================================

-- ---- Sizes -------------------------------------------------------------------
-- NumPointers at NumAgents gives the full map. At 1 it gives the pointer and
-- coarse encoding, whose coarse vector covers every agent at this size.
-- MaxRequests bounds the requests outstanding at all agents together. Two
-- lines fit the time budget only at 1, one line runs unbounded at 3.
-- NumWriters at 1 adds the I/O writer and its stashes. AllOps at 0 limits
-- agents to ReadShared, Evict and WriteBack, and Stores at 0 keeps cores from
-- storing, as the runs with the writer do for time.
-- PlainWrites at 1 lets the writer also issue ordinary writes. MaxWrites
-- bounds the writes of one run.
-- SameIdOverlap at 1 lets the next write start as the previous one becomes
-- visible. At 0 it starts only after that write has released its line.
-- Stashes at 0 keeps the writer to ordinary writes, and WriteBacks at 0
-- keeps agents from WriteBack.
-- NumClasses sets the QoS classes. PartWrites at 1 lets software rewrite a
-- reserve and a limit at any time, with the sum of the reserves kept below
-- NumGen as the register checks keep it below the general trackers.
-- WrongClass at 1 lets one agent, once, spend a grant on a retried request
-- of another class, a protocol error the home must absorb.
-- WriteCharge at 1 also asks that a partition write never raises held plus
-- kept past the limit, which a raised reserve breaks while I/O writes of the
-- class hold trackers.
const
  NumAgents   : 3;
  NumLines    : 2;
  NumValues   : 2;
  NumWays     : 1;
  NumGen      : 2;
  NumRecall   : 1;
  NumPointers : 3;
  MaxRequests : 1;
  NumWriters  : 1;
  AllOps      : 0;
  Stores      : 0;
  PlainWrites : 1;
  MaxWrites   : 1;
  SameIdOverlap : 0;
  Stashes     : 1;
  WriteBacks  : 1;
  NumClasses  : 1;
  PartWrites  : 0;
  WriteCharge : 0;
  WrongClass  : 0;
  MaxQueue    : NumGen + NumRecall;
  MaxFifo     : NumAgents * NumLines;

type
  Agent   : scalarset(NumAgents);
  Line    : scalarset(NumLines);
  Value   : scalarset(NumValues);
  Way     : 0 .. NumWays - 1;
  AckCnt  : 0 .. NumAgents;
  PerLine : 0 .. NumLines;
  Cls     : scalarset(NumClasses);
  TrkCnt  : 0 .. NumGen;
  Reserve : 0 .. NumGen - 1;
  Limit   : 1 .. NumGen;

  CState  : enum { CI, CS, CE, CM };
  DState  : enum { DI, DS, DE };
  Op      : enum { NoOp, ReadShared, ReadUnique, CleanUnique, WriteBack, Evict, Atomic,
                   IoWrite };

  RspKind : enum { NoRsp, Comp, CompDBID, CompData, Retry, AtomicResult,
                   ErrComp };
  SnpKind : enum { NoSnp, SnpInv, SnpFwdShared, SnpFwdUnique };
  AnsKind : enum { NoAns, SnpResp, SnpRespData, FwdAck, FwdAckData };
  Pending : enum { NoPend, PendCompData, PendComp, PendAtomic, PendWrite };
  AckKind : enum { NoStashAck, StashAccept, StashDecline };

  -- ---- Network ---------------------------------------------------------------
  -- One slot per message class and agent-line pair. The protocol never has two
  -- messages of one class in flight for a pair, and every send asserts that.
  -- Any full slot can be delivered next, so the network is unordered.
  ReqMsg : record
    op     : Op;
    credit : boolean;
    cls    : Cls;
  end;

  -- cls is carried by Retry only
  RspMsg : record
    kind : RspKind;
    st   : CState;
    val  : Value;
    cls  : Cls;
  end;

  SnpMsg : record
    kind : SnpKind;
    fwd  : Agent;
  end;

  AnsMsg : record
    kind : AnsKind;
    val  : Value;
  end;

  DatMsg : record
    valid : boolean;
    st    : CState;
    val   : Value;
  end;

  Chan : record
    req     : ReqMsg;
    ans     : AnsMsg;
    compAck : boolean;
    wdata   : DatMsg;
    rsp     : RspMsg;
    snp     : SnpMsg;
    fwd     : DatMsg;
    stash   : DatMsg;
    sAck    : AckKind;
  end;

  -- ---- Agents ----------------------------------------------------------------
  -- req is the outstanding request. With WriteBack or Evict outstanding, st is
  -- the copy kept only to answer snoops.
  AgentLine : record
    st  : CState;
    val : Value;
    req : Op;
    cls : Cls;
  end;

  AgentState : record
    ln       : array [Line] of AgentLine;
    grants   : array [Cls] of PerLine;
    retried  : array [0 .. NumLines - 1] of Line;
    nretried : PerLine;
  end;

  -- ---- Home ------------------------------------------------------------------
  Entry : record
    state   : DState;
    tag     : Line;
    sh      : array [Agent] of boolean;
    coarse  : boolean;
    owner   : Agent;
    claimed : boolean;
    claimer : Line;
  end;

    -- An I/O write names its target in req, and only when it stashes.
  QEntry : record
    recall : boolean;
    op     : Op;
    req    : Agent;
    way    : Way;
    stash  : boolean;
    val    : Value;
    cls    : Cls;
  end;

  Waiter : record
    ag : Agent;
    cl : Cls;
  end;

  Txn : record
    started  : boolean;
    claim    : boolean;
    acks     : AckCnt;
    wantAck  : boolean;
    wantFwd  : boolean;
    wantData : boolean;
    pend     : Pending;
    wbOwner  : boolean;
    stashed  : boolean;
    wantSAck : boolean;
    release  : boolean;
  end;

  HomeLine : record
    q   : array [0 .. MaxQueue - 1] of QEntry;
    qn  : 0 .. MaxQueue;
    txn : Txn;
  end;

  HomeState : record
    way      : array [Way] of Entry;
    ln       : array [Line] of HomeLine;
    genUsed  : 0 .. NumGen;
    recUsed  : 0 .. NumRecall;
    unspent  : array [Agent] of array [Cls] of PerLine;
    promised : array [Cls] of TrkCnt;
    heldReq  : array [Cls] of TrkCnt;
    heldIo   : array [Cls] of TrkCnt;
    reserve  : array [Cls] of Reserve;
    limit    : array [Cls] of Limit;
    fifo     : array [0 .. MaxFifo - 1] of Waiter;
    fn       : 0 .. MaxFifo;
  end;

var
  net      : array [Agent] of array [Line] of Chan;
  grantNet : array [Agent] of array [Cls] of PerLine;
  agent    : array [Agent] of AgentState;
  home     : HomeState;
  mem      : array [Line] of Value;
  ghost    : array [Line] of Value;
  ioBusy   : boolean;
  ioCount  : 0 .. MaxWrites;
  faults   : 0 .. WrongClass;

-- ---- Sends -------------------------------------------------------------------
procedure SendReq(a: Agent; l: Line; op: Op; credit: boolean);
begin
  assert net[a][l].req.op = NoOp "request slot busy";
  net[a][l].req.op := op;
  net[a][l].req.credit := credit;
  net[a][l].req.cls := agent[a].ln[l].cls;
end;

procedure SendRsp(a: Agent; l: Line; k: RspKind);
begin
  assert net[a][l].rsp.kind = NoRsp "response slot busy";
  net[a][l].rsp.kind := k;
end;

procedure SendRspData(a: Agent; l: Line; k: RspKind; st: CState; v: Value);
begin
  SendRsp(a, l, k);
  net[a][l].rsp.st := st;
  net[a][l].rsp.val := v;
end;

procedure SendSnp(a: Agent; l: Line; k: SnpKind);
begin
  assert net[a][l].snp.kind = NoSnp "snoop slot busy";
  net[a][l].snp.kind := k;
end;

procedure SendFwdSnp(a: Agent; l: Line; k: SnpKind; r: Agent);
begin
  SendSnp(a, l, k);
  net[a][l].snp.fwd := r;
end;

procedure SendAns(a: Agent; l: Line; k: AnsKind);
begin
  assert net[a][l].ans.kind = NoAns "snoop answer slot busy";
  net[a][l].ans.kind := k;
end;

procedure SendAnsData(a: Agent; l: Line; k: AnsKind; v: Value);
begin
  SendAns(a, l, k);
  net[a][l].ans.val := v;
end;

procedure SendCompAck(a: Agent; l: Line);
begin
  assert !net[a][l].compAck "CompAck slot busy";
  net[a][l].compAck := true;
end;

-- Only dirty WriteData carries its data, because the home drops the rest.
procedure SendWriteData(a: Agent; l: Line; st: CState);
begin
  assert !net[a][l].wdata.valid "WriteData slot busy";
  net[a][l].wdata.valid := true;
  net[a][l].wdata.st := st;
end;

procedure SendFwdData(a: Agent; l: Line; st: CState; v: Value);
begin
  assert !net[a][l].fwd.valid "FwdData slot busy";
  net[a][l].fwd.valid := true;
  net[a][l].fwd.st := st;
  net[a][l].fwd.val := v;
end;

procedure SendStash(a: Agent; l: Line; v: Value);
begin
  assert !net[a][l].stash.valid "StashData slot busy";
  net[a][l].stash.valid := true;
  net[a][l].stash.st := CE;
  net[a][l].stash.val := v;
end;

procedure SendStashAck(a: Agent; l: Line; k: AckKind);
begin
  assert net[a][l].sAck = NoStashAck "StashAck slot busy";
  net[a][l].sAck := k;
end;

-- ---- Memory --------------------------------------------------------------------
-- Memory is left undefined while a dirty copy is newer, so any read of it then
-- is an error.
function Other(v: Value): Value;
var
  r : Value;
begin
  for x: Value do
    if x != v then
      r := x;
    end;
  end;
  return r;
end;

function MemRead(l: Line): Value;
begin
  assert !isundefined(mem[l]) "memory read while a dirty copy is newer";
  return mem[l];
end;

-- ---- Directory entry helpers -------------------------------------------------
procedure ClearEntry(w: Way);
begin
  home.way[w].state := DI;
  undefine home.way[w].tag;
  undefine home.way[w].owner;
  home.way[w].coarse := false;
  for a: Agent do
    home.way[w].sh[a] := false;
  end;
end;

function IsHit(l: Line): boolean;
begin
  return exists w: Way do
    home.way[w].state != DI & home.way[w].tag = l
  end;
end;

function WayOf(l: Line): Way;
var
  found : Way;
begin
  for w: Way do
    if home.way[w].state != DI & home.way[w].tag = l then
      found := w;
    end;
  end;
  return found;
end;

function SharerCount(w: Way): AckCnt;
var
  n : AckCnt;
begin
  n := 0;
  for a: Agent do
    if home.way[w].sh[a] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A coarse entry holds a possible sharer, never an exact one.
function ExactSharer(w: Way; a: Agent): boolean;
begin
  return home.way[w].state = DS & !home.way[w].coarse & home.way[w].sh[a];
end;

function MaySharer(w: Way; a: Agent): boolean;
begin
  return home.way[w].state = DS & (home.way[w].coarse | home.way[w].sh[a]);
end;

function Holds(w: Way; a: Agent): boolean;
begin
  if home.way[w].state = DE then
    return home.way[w].owner = a;
  end;
  return MaySharer(w, a);
end;

procedure AddSharer(w: Way; a: Agent);
begin
  if home.way[w].coarse | home.way[w].sh[a] then
    return;
  end;
  if SharerCount(w) = NumPointers then
    home.way[w].coarse := true;
    for b: Agent do
      home.way[w].sh[b] := false;
    end;
  else
    home.way[w].sh[a] := true;
  end;
end;

-- An Evict or WriteBack cannot clear a coarse entry.
procedure RemoveSharer(w: Way; a: Agent);
begin
  if home.way[w].coarse then
    return;
  end;
  home.way[w].sh[a] := false;
  if SharerCount(w) = 0 then
    ClearEntry(w);
  end;
end;

procedure MakeOwner(w: Way; l: Line; a: Agent);
begin
  home.way[w].state := DE;
  home.way[w].tag := l;
  home.way[w].owner := a;
  home.way[w].coarse := false;
  for b: Agent do
    home.way[w].sh[b] := false;
  end;
end;

-- SnpInv to every holder, each one counted
procedure InvalidateAll(w: Way; l: Line);
begin
  for a: Agent do
    if Holds(w, a) then
      SendSnp(a, l, SnpInv);
      home.ln[l].txn.acks := home.ln[l].txn.acks + 1;
    end;
  end;
end;

procedure InvalidateOthers(w: Way; l: Line; r: Agent);
begin
  for a: Agent do
    if Holds(w, a) & a != r then
      SendSnp(a, l, SnpInv);
      home.ln[l].txn.acks := home.ln[l].txn.acks + 1;
    end;
  end;
end;

-- ---- Partition ---------------------------------------------------------------
-- The counts of the specification, as they stand between two steps. A grant
-- promises a general tracker, which counts as held by its class until the
-- credited request that spends it is released.
function PromisedTotal(): TrkCnt;
var
  n : 0 .. NumGen;
begin
  n := 0;
  for c: Cls do
    n := n + home.promised[c];
  end;
  return n;
end;

function FreeUnpromised(): TrkCnt;
begin
  return NumGen - home.genUsed - PromisedTotal();
end;

function Held(c: Cls): TrkCnt;
begin
  return home.heldReq[c] + home.heldIo[c];
end;

function Kept(c: Cls): TrkCnt;
begin
  if home.reserve[c] > home.heldReq[c] then
    return home.reserve[c] - home.heldReq[c];
  end;
  return 0;
end;

function KeptTotal(): 0 .. NumClasses * NumGen;
var
  n : 0 .. NumClasses * NumGen;
begin
  n := 0;
  for c: Cls do
    n := n + Kept(c);
  end;
  return n;
end;

function SharedFree(): TrkCnt;
begin
  if FreeUnpromised() > KeptTotal() then
    return FreeUnpromised() - KeptTotal();
  end;
  return 0;
end;

function Charged(c: Cls): 0 .. 2 * NumGen;
begin
  return Held(c) + Kept(c);
end;

function KeptOk(c: Cls): boolean;
begin
  return Kept(c) > 0 & FreeUnpromised() > 0;
end;

function SharedOk(c: Cls): boolean;
begin
  return SharedFree() > 0 & Charged(c) < home.limit[c];
end;

function QueueEmpty(c: Cls): boolean;
begin
  return forall i: 0 .. MaxFifo - 1 do
    i >= home.fn | home.fifo[i].cl != c
  end;
end;

function Eligible(c: Cls): boolean;
begin
  return !QueueEmpty(c) & (KeptOk(c) | SharedOk(c));
end;

function AnyEligible(): boolean;
begin
  return exists c: Cls do Eligible(c) end;
end;

-- held plus kept may stay above a lowered limit, but never grows past it
procedure CheckCharge(c: Cls; before: 0 .. 2 * NumGen);
begin
  assert Charged(c) <= home.limit[c] | Charged(c) <= before
    "held plus kept grew past the limit";
end;

-- Grants go to the oldest head among the eligible classes, one tracker
-- each, until no head may take a free unpromised tracker.
procedure SendGrants();
var
  pos   : 0 .. MaxFifo;
  found : boolean;
  a     : Agent;
  c     : Cls;
  was   : 0 .. 2 * NumGen;
begin
  while AnyEligible() do
    found := false;
    for i := 0 to MaxFifo - 1 do
      if !found & i < home.fn then
        if Eligible(home.fifo[i].cl) then
          found := true;
          pos := i;
        end;
      end;
    end;
    a := home.fifo[pos].ag;
    c := home.fifo[pos].cl;
    cover "class grant through a kept tracker" KeptOk(c);
    cover "class grant passes over an older head" pos > 0;
    for i := 0 to MaxFifo - 1 do
      if i >= pos & i + 1 < home.fn then
        home.fifo[i] := home.fifo[i + 1];
      end;
    end;
    home.fn := home.fn - 1;
    undefine home.fifo[home.fn];
    was := Charged(c);
    home.heldReq[c] := home.heldReq[c] + 1;
    home.promised[c] := home.promised[c] + 1;
    home.unspent[a][c] := home.unspent[a][c] + 1;
    grantNet[a][c] := grantNet[a][c] + 1;
    CheckCharge(c, was);
  end;
end;

procedure IdleTxn(l: Line);
begin
  undefine home.ln[l].txn;
  home.ln[l].txn.started := false;
  home.ln[l].txn.claim := false;
end;

procedure StartTxn(l: Line);
begin
  home.ln[l].txn.started  := true;
  home.ln[l].txn.claim    := false;
  home.ln[l].txn.acks     := 0;
  home.ln[l].txn.wantAck  := false;
  home.ln[l].txn.wantFwd  := false;
  home.ln[l].txn.wantData := false;
  home.ln[l].txn.pend     := NoPend;
  home.ln[l].txn.wbOwner  := false;
  home.ln[l].txn.stashed  := false;
  home.ln[l].txn.wantSAck := false;
  home.ln[l].txn.release  := false;
end;

procedure Enqueue(l: Line; a: Agent; op: Op; c: Cls);
begin
  assert home.ln[l].qn < MaxQueue "wait list overflow";
  home.ln[l].q[home.ln[l].qn].recall := false;
  home.ln[l].q[home.ln[l].qn].op := op;
  home.ln[l].q[home.ln[l].qn].req := a;
  home.ln[l].q[home.ln[l].qn].cls := c;
  home.ln[l].qn := home.ln[l].qn + 1;
end;

-- A freed general tracker leaves its class and may pass to a waiting head.
procedure FreeGeneral(c: Cls; io: boolean);
begin
  home.genUsed := home.genUsed - 1;
  if io then
    home.heldIo[c] := home.heldIo[c] - 1;
  else
    home.heldReq[c] := home.heldReq[c] - 1;
  end;
  SendGrants();
end;

procedure Release(l: Line);
begin
  if SameIdOverlap = 0 & !home.ln[l].q[0].recall & home.ln[l].q[0].op = IoWrite then
    ioBusy := false;
  end;
  if home.ln[l].q[0].recall then
    home.recUsed := home.recUsed - 1;
  else
    FreeGeneral(home.ln[l].q[0].cls, home.ln[l].q[0].op = IoWrite);
  end;
  for i := 0 to MaxQueue - 1 do
    if i + 1 < home.ln[l].qn then
      home.ln[l].q[i] := home.ln[l].q[i + 1];
    end;
  end;
  home.ln[l].qn := home.ln[l].qn - 1;
  undefine home.ln[l].q[home.ln[l].qn];
  IdleTxn(l);
end;

-- ---- Transaction progress ------------------------------------------------------
procedure ApplyAtomic(l: Line);
var
  old : Value;
begin
  old := MemRead(l);
  assert old = ghost[l] "atomic read a stale value";
  mem[l] := Other(old);
  ghost[l] := mem[l];
  SendRsp(home.ln[l].q[0].req, l, AtomicResult);
end;

-- Every invalidation ack is in and the line is in the write buffer: B goes,
-- the next write may start, and a stash sends its data.
procedure WriteVisible(l: Line);
var
  v : Value;
begin
  v := home.ln[l].q[0].val;
  mem[l] := v;
  ghost[l] := v;
  assert ioBusy "write visible twice";
  if SameIdOverlap > 0 then
    ioBusy := false;
  end;
  if home.ln[l].txn.stashed then
    SendStash(home.ln[l].q[0].req, l, v);
    home.ln[l].txn.wantSAck := true;
  end;
end;

procedure Progress(l: Line);
var
  r : Agent;
begin
  if !home.ln[l].txn.started | home.ln[l].txn.claim | home.ln[l].txn.acks > 0 then
    return;
  end;
  if home.ln[l].txn.pend != NoPend then
    switch home.ln[l].txn.pend
    case PendCompData:
      r := home.ln[l].q[0].req;
      SendRspData(r, l, CompData, CE, MemRead(l));
    case PendComp:
      r := home.ln[l].q[0].req;
      SendRsp(r, l, Comp);
    case PendAtomic:
      ApplyAtomic(l);
    case PendWrite:
      WriteVisible(l);
    end;
    home.ln[l].txn.pend := NoPend;
  end;
  if !home.ln[l].txn.wantAck & !home.ln[l].txn.wantFwd & !home.ln[l].txn.wantData
     & !home.ln[l].txn.wantSAck & !home.ln[l].txn.release then
    Release(l);
  end;
end;

-- ---- Ways, victims and claims --------------------------------------------------
-- The victim's entry moves to a recall tracker that becomes the head of the
-- victim line, which was idle.
procedure StartRecall(w: Way);
var
  v : Line;
begin
  v := home.way[w].tag;
  assert home.recUsed < NumRecall "no recall tracker for a victim";
  assert home.ln[v].qn = 0 "victim line is busy";
  home.recUsed := home.recUsed + 1;
  home.ln[v].q[0].recall := true;
  home.ln[v].qn := 1;
  StartTxn(v);
  InvalidateAll(w, v);
  assert home.ln[v].txn.acks > 0 "recall of an entry without holders";
  ClearEntry(w);
end;

function StashHead(l: Line): boolean;
begin
  return !home.ln[l].q[0].recall & home.ln[l].q[0].op = IoWrite & home.ln[l].q[0].stash;
end;

-- The recall is queued directly behind the active transaction of the victim line.
procedure ClaimWay(w: Way; l: Line);
var
  v : Line;
begin
  v := home.way[w].tag;
  assert home.recUsed < NumRecall "no recall tracker for a claim";
  assert home.ln[v].qn > 0 & home.ln[v].qn < MaxQueue "claim queue";
  home.recUsed := home.recUsed + 1;
  for i := MaxQueue - 1 to 2 by -1 do
    if i <= home.ln[v].qn then
      home.ln[v].q[i] := home.ln[v].q[i - 1];
    end;
  end;
  undefine home.ln[v].q[1];
  home.ln[v].q[1].recall := true;
  home.ln[v].q[1].way := w;
  home.ln[v].qn := home.ln[v].qn + 1;
  home.way[w].claimed := true;
  home.way[w].claimer := l;
  cover "stash line claimed" StashHead(v);
end;

procedure GetWay(l: Line; var got: boolean; var w: Way);
var
  found : boolean;
begin
  found := false;
  for x: Way do
    if !found & home.way[x].state = DI & !home.way[x].claimed then
      found := true;
      w := x;
    end;
  end;
  if found then
    got := true;
    return;
  end;

  for x: Way do
    if !found & !home.way[x].claimed & home.ln[home.way[x].tag].qn = 0 then
      found := true;
      w := x;
    end;
  end;
  if found then
    StartRecall(w);
    got := true;
    return;
  end;

  for x: Way do
    if !found & !home.way[x].claimed then
      found := true;
      w := x;
    end;
  end;
  assert found "every way claimed";
  ClaimWay(w, l);
  got := false;
end;

-- A stash miss takes an empty way, or a victim whose line is idle when a
-- recall tracker is free. It never claims, so otherwise the stash is dropped.
procedure StashWay(var got: boolean; var w: Way);
begin
  got := false;
  for x: Way do
    if !got & home.way[x].state = DI & !home.way[x].claimed then
      got := true;
      w := x;
    end;
  end;
  for x: Way do
    if !got & home.way[x].state != DI & !home.way[x].claimed & home.recUsed < NumRecall
       & home.ln[home.way[x].tag].qn = 0 then
      cover "stash takes a victim way" true;
      StartRecall(x);
      got := true;
      w := x;
    end;
  end;
end;

procedure FillMiss(l: Line; w: Way);
var
  r : Agent;
begin
  r := home.ln[l].q[0].req;
  MakeOwner(w, l, r);
  SendRspData(r, l, CompData, CE, MemRead(l));
  home.ln[l].txn.wantAck := true;
end;

procedure ReadMiss(l: Line);
var
  got : boolean;
  w   : Way;
begin
  GetWay(l, got, w);
  if got then
    FillMiss(l, w);
  else
    home.ln[l].txn.claim := true;
  end;
end;

-- ---- Lookups -------------------------------------------------------------------
procedure LookupUnique(l: Line; r: Agent; clean: boolean);
var
  w : Way;
  o : Agent;
begin
  if !IsHit(l) then
    ReadMiss(l);
    return;
  end;
  w := WayOf(l);
  if home.way[w].state = DS then
    if clean & ExactSharer(w, r) then
      home.ln[l].txn.pend := PendComp;
    else
      home.ln[l].txn.pend := PendCompData;
    end;
    InvalidateOthers(w, l, r);
    MakeOwner(w, l, r);
    home.ln[l].txn.wantAck := true;
  else
    o := home.way[w].owner;
    assert o != r "unique request from the owner";
    SendFwdSnp(o, l, SnpFwdUnique, r);
    MakeOwner(w, l, r);
    home.ln[l].txn.wantFwd := true;
    home.ln[l].txn.wantAck := true;
  end;
end;

procedure LookupRequest(l: Line);
var
  r   : Agent;
  w   : Way;
  o   : Agent;
  hit : boolean;
  got : boolean;
begin
  if home.ln[l].q[0].op != IoWrite | home.ln[l].q[0].stash then
    r := home.ln[l].q[0].req;
  end;
  hit := IsHit(l);
  if hit then
    w := WayOf(l);
  end;
  StartTxn(l);

  switch home.ln[l].q[0].op
  case ReadShared:
    if !hit then
      ReadMiss(l);
    elsif home.way[w].state = DS then
      AddSharer(w, r);
      SendRspData(r, l, CompData, CS, MemRead(l));
      home.ln[l].txn.wantAck := true;
    else
      o := home.way[w].owner;
      assert o != r "ReadShared from the owner";
      SendFwdSnp(o, l, SnpFwdShared, r);
      home.way[w].state := DS;
      undefine home.way[w].owner;
      AddSharer(w, o);
      AddSharer(w, r);
      home.ln[l].txn.wantFwd := true;
      home.ln[l].txn.wantAck := true;
    end;

  case ReadUnique:
    LookupUnique(l, r, false);

  case CleanUnique:
    LookupUnique(l, r, true);

  case WriteBack:
    SendRsp(r, l, CompDBID);
    home.ln[l].txn.wantData := true;
    if hit then
      if home.way[w].state = DE & home.way[w].owner = r then
        home.ln[l].txn.wbOwner := true;
        ClearEntry(w);
      elsif MaySharer(w, r) then
        RemoveSharer(w, r);
      end;
    end;

  case Evict:
    SendRsp(r, l, Comp);
    if hit then
      if home.way[w].state = DE & home.way[w].owner = r then
        ClearEntry(w);
      elsif MaySharer(w, r) then
        RemoveSharer(w, r);
      end;
    end;

  case Atomic:
    home.ln[l].txn.pend := PendAtomic;
    if hit then
      InvalidateAll(w, l);
      ClearEntry(w);
    end;

  -- Full-line write. A stash commits E with its target as owner, and its
  -- target is invalidated like every other holder.
  case IoWrite:
    home.ln[l].txn.pend := PendWrite;
    got := false;
    if hit then
      cover "stash invalidates its own target" home.ln[l].q[0].stash & Holds(w, r);
      InvalidateAll(w, l);
      if home.ln[l].q[0].stash then
        got := true;
      else
        ClearEntry(w);
      end;
    elsif home.ln[l].q[0].stash then
      StashWay(got, w);
      cover "stash dropped for want of a way" !got;
    end;
    if got then
      MakeOwner(w, l, r);
      home.ln[l].txn.stashed := true;
    end;
  end;

  Progress(l);
end;

-- The recall reaches the head of the victim line: the victim leaves the way
-- if it is still there, and the waiting miss takes the way in the same write.
procedure Install(v: Line);
var
  w : Way;
  l : Line;
begin
  w := home.ln[v].q[0].way;
  assert home.way[w].claimed "install without a claim";
  l := home.way[w].claimer;
  StartTxn(v);
  if home.way[w].state != DI then
    assert home.way[w].tag = v "claimed way changed line";
    InvalidateAll(w, v);
  end;
  ClearEntry(w);
  home.way[w].claimed := false;
  undefine home.way[w].claimer;

  assert home.ln[l].txn.claim "claimer not waiting";
  home.ln[l].txn.claim := false;
  FillMiss(l, w);
  Progress(l);
  Progress(v);
end;

-- Successors look up as soon as they reach the head of their line.
procedure Advance(l: Line);
begin
  while home.ln[l].qn > 0 & !home.ln[l].txn.started do
    if home.ln[l].q[0].recall then
      Install(l);
    else
      LookupRequest(l);
    end;
  end;
end;

-- ---- Start state ---------------------------------------------------------------
ruleset v: Value do
startstate "reset"
begin
  undefine net;
  for a: Agent do
    for l: Line do
      net[a][l].req.op := NoOp;
      net[a][l].ans.kind := NoAns;
      net[a][l].compAck := false;
      net[a][l].wdata.valid := false;
      net[a][l].rsp.kind := NoRsp;
      net[a][l].snp.kind := NoSnp;
      net[a][l].fwd.valid := false;
      net[a][l].stash.valid := false;
      net[a][l].sAck := NoStashAck;
    end;
    for c: Cls do
      grantNet[a][c] := 0;
    end;
  end;

  undefine agent;
  for a: Agent do
    for l: Line do
      agent[a].ln[l].st := CI;
      agent[a].ln[l].req := NoOp;
    end;
    for c: Cls do
      agent[a].grants[c] := 0;
    end;
    agent[a].nretried := 0;
  end;

  undefine home;
  for w: Way do
    ClearEntry(w);
    home.way[w].claimed := false;
  end;
  for l: Line do
    home.ln[l].qn := 0;
    IdleTxn(l);
    mem[l] := v;
    ghost[l] := v;
  end;
  home.genUsed := 0;
  home.recUsed := 0;
  for c: Cls do
    for a: Agent do
      home.unspent[a][c] := 0;
    end;
    home.promised[c] := 0;
    home.heldReq[c] := 0;
    home.heldIo[c] := 0;
    home.reserve[c] := 0;
    home.limit[c] := NumGen;
  end;
  home.fn := 0;
  ioBusy := false;
  ioCount := 0;
  faults := 0;
end;
end;

-- ---- Agent rules ---------------------------------------------------------------
function MayIssue(st: CState; op: Op): boolean;
begin
  switch op
  case ReadShared:
    return st = CI;
  case ReadUnique:
    return st = CI & AllOps > 0;
  case CleanUnique:
    return st = CS & AllOps > 0;
  case Evict:
    return st = CS | st = CE;
  case WriteBack:
    return (st = CE | st = CM) & WriteBacks > 0;
  case Atomic:
    return AllOps > 0;
  else
    return false;
  end;
end;

function Outstanding(): 0 .. NumAgents * NumLines;
var
  n : 0 .. NumAgents * NumLines;
begin
  n := 0;
  for a: Agent do
    for l: Line do
      if agent[a].ln[l].req != NoOp then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function Usable(a: Agent; l: Line): boolean;
begin
  return agent[a].ln[l].st != CI
       & agent[a].ln[l].req != WriteBack
       & agent[a].ln[l].req != Evict;
end;

-- Each unspent grant goes to the oldest retried request of its class, resent
-- with credit.
procedure SpendGrants(a: Agent);
var
  l     : Line;
  c     : Cls;
  pos   : 0 .. NumLines;
  found : boolean;
begin
  found := true;
  while found do
    found := false;
    for i := 0 to NumLines - 1 do
      if !found & i < agent[a].nretried then
        if agent[a].grants[agent[a].ln[agent[a].retried[i]].cls] > 0 then
          found := true;
          pos := i;
        end;
      end;
    end;
    if found then
      l := agent[a].retried[pos];
      c := agent[a].ln[l].cls;
      for i := 0 to NumLines - 1 do
        if i >= pos & i + 1 < agent[a].nretried then
          agent[a].retried[i] := agent[a].retried[i + 1];
        end;
      end;
      agent[a].nretried := agent[a].nretried - 1;
      undefine agent[a].retried[agent[a].nretried];
      agent[a].grants[c] := agent[a].grants[c] - 1;
      SendReq(a, l, agent[a].ln[l].req, true);
    end;
  end;
end;

procedure TakeData(a: Agent; l: Line; st: CState; v: Value);
begin
  assert agent[a].ln[l].req = ReadShared
       | agent[a].ln[l].req = ReadUnique
       | agent[a].ln[l].req = CleanUnique "data without a read";
  assert v = ghost[l] "read returned a stale value";
  agent[a].ln[l].st := st;
  agent[a].ln[l].val := v;
  agent[a].ln[l].req := NoOp;
  undefine agent[a].ln[l].cls;
  SendCompAck(a, l);
end;

ruleset a: Agent; l: Line do

  -- The class stands for the map entry of the request's QoS value, which
  -- software can set to any class.
  ruleset op: Op; c: Cls do
    rule "agent issues request"
      agent[a].ln[l].req = NoOp & op != NoOp & MayIssue(agent[a].ln[l].st, op)
      & Outstanding() < MaxRequests
    ==>
    begin
      agent[a].ln[l].req := op;
      agent[a].ln[l].cls := c;
      SendReq(a, l, op, false);
    end;
  end;

  ruleset v: Value do
    rule "core store"
      Stores > 0
      & (agent[a].ln[l].st = CE | agent[a].ln[l].st = CM)
      & agent[a].ln[l].req != WriteBack & agent[a].ln[l].req != Evict
    ==>
    begin
      agent[a].ln[l].st := CM;
      agent[a].ln[l].val := v;
      if v != ghost[l] then
        undefine mem[l];
      end;
      ghost[l] := v;
    end;
  end;

  rule "agent receives response"
    net[a][l].rsp.kind != NoRsp
  ==>
  var
    m : RspMsg;
  begin
    m := net[a][l].rsp;
    undefine net[a][l].rsp;
    net[a][l].rsp.kind := NoRsp;
    alias s: agent[a].ln[l] do
      switch m.kind
      case Retry:
        assert s.req != NoOp "Retry without a request";
        assert m.cls = s.cls "Retry names another class";
        assert agent[a].nretried < NumLines "retry list overflow";
        agent[a].retried[agent[a].nretried] := l;
        agent[a].nretried := agent[a].nretried + 1;
        SpendGrants(a);

      case CompData:
        TakeData(a, l, m.st, m.val);

      case Comp:
        if s.req = Evict then
          s.st := CI;
          undefine s.val;
          s.req := NoOp;
          undefine s.cls;
        elsif s.req = CleanUnique then
          assert s.st = CS "Comp for CleanUnique without a copy";
          s.st := CE;
          s.req := NoOp;
          undefine s.cls;
          SendCompAck(a, l);
        else
          error "unexpected Comp";
        end;

      case CompDBID:
        assert s.req = WriteBack "unexpected CompDBID";
        SendWriteData(a, l, s.st);
        if s.st = CM then
          net[a][l].wdata.val := s.val;
        end;
        s.st := CI;
        undefine s.val;
        s.req := NoOp;
        undefine s.cls;

      case AtomicResult:
        assert s.req = Atomic "unexpected AtomicResult";
        s.req := NoOp;
        undefine s.cls;

      case ErrComp:
        assert faults > 0 "error response to a correct agent";
        s.req := NoOp;
        undefine s.cls;
      end;
    end;
  end;

  rule "agent receives snoop"
    net[a][l].snp.kind != NoSnp
  ==>
  var
    m : SnpMsg;
  begin
    m := net[a][l].snp;
    undefine net[a][l].snp;
    net[a][l].snp.kind := NoSnp;
    alias s: agent[a].ln[l] do
      switch m.kind
      case SnpInv:
        if s.st = CM then
          SendAnsData(a, l, SnpRespData, s.val);
        else
          SendAns(a, l, SnpResp);
        end;
        s.st := CI;
        undefine s.val;

      case SnpFwdShared:
        assert s.st = CE | s.st = CM "SnpFwdShared to a non-owner";
        SendFwdData(m.fwd, l, CS, s.val);
        if s.st = CM then
          SendAnsData(a, l, FwdAckData, s.val);
        else
          SendAns(a, l, FwdAck);
        end;
        s.st := CS;
        if s.req = WriteBack | s.req = Evict then
          undefine s.val;
        end;

      case SnpFwdUnique:
        assert s.st = CE | s.st = CM "SnpFwdUnique to a non-owner";
        SendFwdData(m.fwd, l, s.st, s.val);
        SendAns(a, l, FwdAck);
        s.st := CI;
        undefine s.val;
      end;
    end;
  end;

  rule "agent receives FwdData"
    net[a][l].fwd.valid
  ==>
  var
    m : DatMsg;
  begin
    m := net[a][l].fwd;
    undefine net[a][l].fwd;
    net[a][l].fwd.valid := false;
    TakeData(a, l, m.st, m.val);
  end;

  -- An agent can always decline, and accepts only an idle line in I.
  ruleset accept: boolean do
    rule "agent receives StashData"
      net[a][l].stash.valid
      & (!accept | (agent[a].ln[l].st = CI & agent[a].ln[l].req = NoOp))
    ==>
    var
      m : DatMsg;
    begin
      m := net[a][l].stash;
      undefine net[a][l].stash;
      net[a][l].stash.valid := false;
      if accept then
        assert m.val = ghost[l] "stash carries a stale value";
        agent[a].ln[l].st := m.st;
        agent[a].ln[l].val := m.val;
        SendStashAck(a, l, StashAccept);
      else
        SendStashAck(a, l, StashDecline);
      end;
    end;
  end;

end;

ruleset a: Agent; c: Cls do
  rule "agent receives CreditGrant"
    grantNet[a][c] > 0
  ==>
  begin
    grantNet[a][c] := grantNet[a][c] - 1;
    agent[a].grants[c] := agent[a].grants[c] + 1;
    SpendGrants(a);
  end;
end;

-- The faulty agent resends its oldest retried read with an unspent grant of
-- the other class, and names the read's own class.
ruleset a: Agent; d: Cls do
  rule "agent resends in the wrong class"
    faults < WrongClass & agent[a].grants[d] > 0 & agent[a].nretried > 0
    & agent[a].ln[agent[a].retried[0]].cls != d
    & agent[a].ln[agent[a].retried[0]].req != Evict
    & agent[a].ln[agent[a].retried[0]].req != WriteBack
  ==>
  var
    l : Line;
  begin
    faults := faults + 1;
    l := agent[a].retried[0];
    for i := 0 to NumLines - 1 do
      if i + 1 < agent[a].nretried then
        agent[a].retried[i] := agent[a].retried[i + 1];
      end;
    end;
    agent[a].nretried := agent[a].nretried - 1;
    undefine agent[a].retried[agent[a].nretried];
    agent[a].grants[d] := agent[a].grants[d] - 1;
    SendReq(a, l, agent[a].ln[l].req, true);
  end;
end;

-- ---- Home rules ----------------------------------------------------------------
-- A credited request of a class with no unspent grant spends a grant of the
-- other class if its agent has one, and that tracker is free again. At two
-- classes the other class is unique, so the choice is symmetric.
procedure SpendOther(a: Agent; c: Cls);
var
  found : boolean;
begin
  found := false;
  for d: Cls do
    if !found & d != c & home.unspent[a][d] > 0 then
      found := true;
      home.unspent[a][d] := home.unspent[a][d] - 1;
      home.promised[d] := home.promised[d] - 1;
      home.heldReq[d] := home.heldReq[d] - 1;
    end;
  end;
  cover "class wrong-class request frees a promised tracker" found;
  SendGrants();
end;

ruleset a: Agent; l: Line do

  rule "home receives request"
    net[a][l].req.op != NoOp
  ==>
  var
    m   : ReqMsg;
    c   : Cls;
    was : 0 .. 2 * NumGen;
  begin
    m := net[a][l].req;
    c := m.cls;
    undefine net[a][l].req;
    net[a][l].req.op := NoOp;
    if m.credit & home.unspent[a][c] = 0 then
      assert WrongClass > 0 "credited request without a grant of its class";
      SpendOther(a, c);
      SendRsp(a, l, ErrComp);
    elsif m.credit then
      home.unspent[a][c] := home.unspent[a][c] - 1;
      home.promised[c] := home.promised[c] - 1;
      home.genUsed := home.genUsed + 1;
      Enqueue(l, a, m.op, c);
      Advance(l);
    elsif QueueEmpty(c) & (KeptOk(c) | SharedOk(c)) & !AnyEligible() then
      cover "class allocated while the other class waits" home.fn > 0;
      was := Charged(c);
      home.genUsed := home.genUsed + 1;
      home.heldReq[c] := home.heldReq[c] + 1;
      CheckCharge(c, was);
      Enqueue(l, a, m.op, c);
      Advance(l);
    else
      SendRsp(a, l, Retry);
      net[a][l].rsp.cls := c;
      assert home.fn < MaxFifo "grant queue overflow";
      home.fifo[home.fn].ag := a;
      home.fifo[home.fn].cl := c;
      home.fn := home.fn + 1;
    end;
  end;

  rule "home receives snoop answer"
    net[a][l].ans.kind != NoAns
  ==>
  var
    m : AnsMsg;
  begin
    m := net[a][l].ans;
    undefine net[a][l].ans;
    net[a][l].ans.kind := NoAns;
    alias t: home.ln[l].txn do
      assert t.started "snoop answer without a transaction";
      switch m.kind
      case SnpResp:
        assert t.acks > 0 "unexpected SnpResp";
        t.acks := t.acks - 1;
      case SnpRespData:
        assert t.acks > 0 "unexpected SnpRespData";
        assert m.val = ghost[l] "stale dirty data";
        mem[l] := m.val;
        t.acks := t.acks - 1;
      case FwdAck:
        assert t.wantFwd "unexpected FwdAck";
        t.wantFwd := false;
      case FwdAckData:
        assert t.wantFwd "unexpected FwdAckData";
        assert m.val = ghost[l] "stale dirty data";
        mem[l] := m.val;
        t.wantFwd := false;
      end;
    end;
    Progress(l);
    Advance(l);
  end;

  rule "home receives CompAck"
    net[a][l].compAck
  ==>
  begin
    net[a][l].compAck := false;
    assert home.ln[l].txn.started & home.ln[l].txn.wantAck "unexpected CompAck";
    assert home.ln[l].q[0].req = a "CompAck from another agent";
    home.ln[l].txn.wantAck := false;
    Progress(l);
    Advance(l);
  end;

  rule "home receives WriteData"
    net[a][l].wdata.valid
  ==>
  var
    m : DatMsg;
  begin
    m := net[a][l].wdata;
    undefine net[a][l].wdata;
    net[a][l].wdata.valid := false;
    assert home.ln[l].txn.started & home.ln[l].txn.wantData "unexpected WriteData";
    assert home.ln[l].q[0].req = a "WriteData from another agent";
    if m.st = CM then
      assert home.ln[l].txn.wbOwner "dirty WriteData dropped";
      assert m.val = ghost[l] "stale dirty data";
      mem[l] := m.val;
    end;
    home.ln[l].txn.wantData := false;
    Progress(l);
    Advance(l);
  end;

  rule "home receives StashAck"
    net[a][l].sAck != NoStashAck
  ==>
  var
    k : AckKind;
  begin
    k := net[a][l].sAck;
    net[a][l].sAck := NoStashAck;
    alias t: home.ln[l].txn do
      assert t.started & t.wantSAck "unexpected StashAck";
      assert home.ln[l].q[0].req = a "StashAck from another agent";
      t.wantSAck := false;
      if k = StashDecline then
        t.release := true;
      end;
    end;
    Progress(l);
    Advance(l);
  end;

end;

-- ---- I/O writer ----------------------------------------------------------------
-- One AXI ID, so a write starts only after the previous one is visible. It
-- takes a shared general tracker of its class. Grants are sent in the step
-- that makes them due, so the writer never meets a head that is owed one.
function WriterReady(c: Cls): boolean;
begin
  return NumWriters > 0 & !ioBusy & SharedOk(c) & !AnyEligible()
       & ioCount < MaxWrites;
end;

-- Every write changes the value, so a stale read cannot pass unseen.
procedure StartWrite(l: Line; c: Cls);
var
  was : 0 .. 2 * NumGen;
begin
  was := Charged(c);
  home.genUsed := home.genUsed + 1;
  home.heldIo[c] := home.heldIo[c] + 1;
  CheckCharge(c, was);
  assert home.ln[l].qn < MaxQueue "wait list overflow";
  alias e: home.ln[l].q[home.ln[l].qn] do
    e.recall := false;
    e.op := IoWrite;
    e.val := Other(ghost[l]);
    e.cls := c;
  end;
  home.ln[l].qn := home.ln[l].qn + 1;
  ioBusy := true;
  ioCount := ioCount + 1;
end;

ruleset l: Line; c: Cls do
  rule "I/O write"
    WriterReady(c) & PlainWrites > 0
  ==>
  begin
    StartWrite(l, c);
    home.ln[l].q[home.ln[l].qn - 1].stash := false;
    Advance(l);
  end;

  ruleset a: Agent do
    rule "stashing I/O write"
      WriterReady(c) & Stashes > 0
    ==>
    begin
      StartWrite(l, c);
      home.ln[l].q[home.ln[l].qn - 1].stash := true;
      home.ln[l].q[home.ln[l].qn - 1].req := a;
      Advance(l);
    end;
  end;
end;

-- A declined stash writes its recorded way as I in a second pass, and the
-- line stays busy until then.
ruleset l: Line do
  rule "home release pass"
    home.ln[l].txn.started & home.ln[l].txn.release
  ==>
  var
    w : Way;
  begin
    assert IsHit(l) "release pass without its entry";
    w := WayOf(l);
    assert home.way[w].state = DE & home.way[w].owner = home.ln[l].q[0].req
      "release pass finds another entry";
    ClearEntry(w);
    home.ln[l].txn.release := false;
    Progress(l);
    Advance(l);
  end;
end;

-- ---- Partition writes --------------------------------------------------------
-- Only writes the register checks accept. A write takes effect at once and
-- sends every grant it makes due.
function ReserveSum(): 0 .. NumClasses * NumGen;
var
  n : 0 .. NumClasses * NumGen;
begin
  n := 0;
  for c: Cls do
    n := n + home.reserve[c];
  end;
  return n;
end;

ruleset c: Cls; r: Reserve; m: Limit do
  rule "partition write"
    PartWrites > 0 & r <= m & ReserveSum() - home.reserve[c] + r <= NumGen - 1
    & (r != home.reserve[c] | m != home.limit[c])
  ==>
  var
    was : 0 .. 2 * NumGen;
    fn  : 0 .. MaxFifo;
  begin
    was := Charged(c);
    fn := home.fn;
    home.reserve[c] := r;
    home.limit[c] := m;
    if WriteCharge > 0 then
      CheckCharge(c, was);
    end;
    SendGrants();
    cover "class grants restarted by a partition write" home.fn < fn;
  end;
end;

-- ---- Invariants ----------------------------------------------------------------
invariant "one exclusive copy and never alongside a shared one"
  forall l: Line do
    forall a: Agent do
      (Usable(a, l) & (agent[a].ln[l].st = CE | agent[a].ln[l].st = CM))
      ->
      forall b: Agent do
        b = a | !Usable(b, l)
      end
    end
  end;

-- A copy that can be used, or dirty data kept for a drop, is recorded in the
-- filter, snooped by a snoop still in flight, or waited for by a WriteBack.
invariant "every copy is covered"
  forall l: Line do
    forall a: Agent do
      (Usable(a, l) | agent[a].ln[l].st = CM)
      ->
      ((IsHit(l) & Holds(WayOf(l), a))
       | net[a][l].snp.kind != NoSnp
       | (home.ln[l].txn.started & home.ln[l].txn.wantData & home.ln[l].q[0].req = a))
    end
  end;

invariant "every usable copy holds the last written value"
  forall l: Line do
    forall a: Agent do
      Usable(a, l) -> agent[a].ln[l].val = ghost[l]
    end
  end;

invariant "memory is current unless a dirty copy is newer"
  forall l: Line do
    !isundefined(mem[l]) -> mem[l] = ghost[l]
  end;

invariant "stashed data is the last written value"
  forall l: Line do
    forall a: Agent do
      net[a][l].stash.valid -> net[a][l].stash.val = ghost[l]
    end
  end;

invariant "tracker accounting"
  home.genUsed + PromisedTotal() <= NumGen;

-- ---- Partition invariants ----------------------------------------------------
function HeldEntries(c: Cls; io: boolean): TrkCnt;
var
  n : TrkCnt;
begin
  n := 0;
  for l: Line do
    for i := 0 to MaxQueue - 1 do
      if i < home.ln[l].qn then
        if !home.ln[l].q[i].recall & (home.ln[l].q[i].op = IoWrite) = io
           & home.ln[l].q[i].cls = c then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function Queued(a: Agent; c: Cls): 0 .. MaxFifo;
var
  n : 0 .. MaxFifo;
begin
  n := 0;
  for i := 0 to MaxFifo - 1 do
    if i < home.fn then
      if home.fifo[i].ag = a & home.fifo[i].cl = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Retried requests an agent has not yet resent, including Retry in flight
function Unsent(a: Agent; c: Cls): 0 .. NumLines;
var
  n : 0 .. NumLines;
begin
  n := 0;
  for l: Line do
    if net[a][l].rsp.kind = Retry & net[a][l].rsp.cls = c then
      n := n + 1;
    end;
  end;
  for i := 0 to NumLines - 1 do
    if i < agent[a].nretried then
      if agent[a].ln[agent[a].retried[i]].cls = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function CreditsInFlight(a: Agent; c: Cls): 0 .. NumLines;
var
  n : 0 .. NumLines;
begin
  n := 0;
  for l: Line do
    if net[a][l].req.op != NoOp & net[a][l].req.credit
       & net[a][l].req.cls = c then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "held counts match the trackers"
  forall c: Cls do
    home.heldReq[c] = home.promised[c] + HeldEntries(c, false)
    & home.heldIo[c] = HeldEntries(c, true)
  end;

function Unspent(c: Cls): 0 .. NumAgents * NumLines;
var
  n : 0 .. NumAgents * NumLines;
begin
  n := 0;
  for a: Agent do
    n := n + home.unspent[a][c];
  end;
  return n;
end;

invariant "promised trackers equal unspent grants"
  forall c: Cls do home.promised[c] = Unspent(c) end;

-- A wrong-class resend moves a grant between the classes of its agent, so
-- after a fault only the agent's totals must balance.
function GrantBalance(a: Agent; c: Cls): boolean;
begin
  return home.unspent[a][c]
       = grantNet[a][c] + agent[a].grants[c] + CreditsInFlight(a, c);
end;

function RetryBalance(a: Agent; c: Cls): boolean;
begin
  return Queued(a, c) + grantNet[a][c] + agent[a].grants[c] = Unsent(a, c);
end;

function AgentTotals(a: Agent): boolean;
var
  unspent : 0 .. NumClasses * NumLines;
  granted : 0 .. NumClasses * NumLines * 2;
  waiting : 0 .. NumClasses * NumLines * 2;
  unsent  : 0 .. NumClasses * NumLines;
begin
  unspent := 0;
  granted := 0;
  waiting := 0;
  unsent := 0;
  for c: Cls do
    unspent := unspent + home.unspent[a][c];
    granted := granted + grantNet[a][c] + agent[a].grants[c]
               + CreditsInFlight(a, c);
    waiting := waiting + Queued(a, c) + grantNet[a][c] + agent[a].grants[c];
    unsent := unsent + Unsent(a, c);
  end;
  return unspent = granted & waiting = unsent;
end;

invariant "every unspent grant is in flight, held or resent"
  forall a: Agent do
    AgentTotals(a) & (faults > 0 | forall c: Cls do GrantBalance(a, c) end)
  end;

invariant "every retried request is queued or granted"
  forall a: Agent do
    faults > 0 | forall c: Cls do RetryBalance(a, c) end
  end;

invariant "no head waits while its class may take a free tracker"
  forall c: Cls do !Eligible(c) end;

invariant "held plus kept within the limit without partition writes"
  PartWrites > 0 | forall c: Cls do Charged(c) <= home.limit[c] end;

-- ---- Covers --------------------------------------------------------------------
-- Each cover names a race the runs must reach. A cover that a run's sizes
-- cannot reach is made true for that run by its first term.
cover "forward to an owner with a WriteBack outstanding"
  MaxRequests = 1 | WriteBacks = 0
  | exists a: Agent do exists l: Line do
    net[a][l].snp.kind != NoSnp & net[a][l].snp.kind != SnpInv
    & agent[a].ln[l].req = WriteBack
  end end;

cover "FwdAck ahead of the requester's FwdData"
  exists a: Agent do exists l: Line do
    net[a][l].fwd.valid & home.ln[l].txn.started & !home.ln[l].txn.wantFwd
  end end;

cover "dirty data forwarded for a shared read"
  Stores = 0 |
  exists a: Agent do exists l: Line do net[a][l].ans.kind = FwdAckData end end;

cover "CleanUnique from an agent that lost its copy"
  AllOps = 0
  | exists a: Agent do exists l: Line do
      agent[a].ln[l].req = CleanUnique & agent[a].ln[l].st = CI
    end end;

cover "Evict that will find itself stale"
  exists a: Agent do exists l: Line do
    agent[a].ln[l].req = Evict & agent[a].ln[l].st = CI
  end end;

cover "WriteData from a stale WriteBack"
  WriteBacks = 0
  | exists l: Line do
    home.ln[l].txn.started & home.ln[l].txn.wantData & !home.ln[l].txn.wbOwner
  end;

cover "Retry in flight"
  (NumWriters > 0 & NumClasses = 1) |
  exists a: Agent do exists l: Line do net[a][l].rsp.kind = Retry end end;

cover "CreditGrant ahead of its Retry"
  (NumWriters > 0 & NumClasses = 1) |
  exists a: Agent do exists c: Cls do agent[a].grants[c] > 0 end end;

cover "credited request in flight"
  (NumWriters > 0 & NumClasses = 1) |
  exists a: Agent do exists l: Line do
    net[a][l].req.op != NoOp & net[a][l].req.credit
  end end;

cover "atomic waits for a dirty owner"
  AllOps = 0
  | exists a: Agent do exists l: Line do
      net[a][l].ans.kind = SnpRespData & home.ln[l].txn.started
      & home.ln[l].txn.pend = PendAtomic
    end end;

cover "victim recall with a request waiting behind it"
  NumLines = 1
  | exists l: Line do
      home.ln[l].qn > 1 & home.ln[l].q[0].recall & home.ln[l].txn.started
    end;

cover "dirty victim"
  NumLines = 1 | Stores = 0
  | exists a: Agent do exists l: Line do
      net[a][l].ans.kind = SnpRespData & home.ln[l].q[0].recall
    end end;

cover "claimed way"
  NumLines = 1 | exists w: Way do home.way[w].claimed end;

cover "coarse entry"
  NumPointers = NumAgents | exists w: Way do home.way[w].coarse end;

cover "coarse invalidation of an agent without a copy"
  NumPointers = NumAgents
  | exists a: Agent do exists l: Line do
      net[a][l].snp.kind = SnpInv & agent[a].ln[l].st = CI
    end end;

cover "stash accepted"
  NumWriters = 0 | Stashes = 0
  | exists a: Agent do exists l: Line do net[a][l].sAck = StashAccept end end;

cover "stash reaches a target with a request outstanding"
  NumWriters = 0 | Stashes = 0
  | exists a: Agent do exists l: Line do
      net[a][l].stash.valid & agent[a].ln[l].req != NoOp
      & agent[a].ln[l].req != Evict & agent[a].ln[l].req != WriteBack
    end end;

cover "stash reaches a target with a drop pending"
  NumWriters = 0 | Stashes = 0
  | exists a: Agent do exists l: Line do
      net[a][l].stash.valid
      & (agent[a].ln[l].req = Evict | agent[a].ln[l].req = WriteBack)
    end end;

cover "release pass pending"
  NumWriters = 0 | Stashes = 0
  | exists l: Line do home.ln[l].txn.started & home.ln[l].txn.release end;

cover "next write issued while a stash waits"
  NumWriters = 0 | SameIdOverlap = 0
  | (ioBusy & exists l: Line do home.ln[l].txn.started & home.ln[l].txn.wantSAck end);

cover "request waits behind a stash"
  NumWriters = 0 | Stashes = 0
  | exists l: Line do
      home.ln[l].qn > 1 & home.ln[l].txn.started & home.ln[l].txn.wantSAck
      & !home.ln[l].q[1].recall
      & home.ln[l].q[1].op != IoWrite
    end;

cover "write discards a dirty owner's data"
  NumWriters = 0 | Stores = 0
  | exists a: Agent do exists l: Line do
      net[a][l].ans.kind = SnpRespData & home.ln[l].txn.started
      & home.ln[l].txn.pend = PendWrite
    end end;

cover "Retries of both classes waiting"
  NumClasses = 1
  | exists i: 0 .. MaxFifo - 1 do exists j: 0 .. MaxFifo - 1 do
      i < home.fn & j < home.fn & home.fifo[i].cl != home.fifo[j].cl
    end end;

cover "a class waits at its limit while a tracker is free"
  NumClasses = 1
  | exists c: Cls do
      !QueueEmpty(c) & Charged(c) >= home.limit[c] & FreeUnpromised() > 0
    end;

cover "held plus kept above a lowered limit"
  NumClasses = 1 | PartWrites = 0
  | exists c: Cls do Charged(c) > home.limit[c] end;

cover "I/O write held back by its class only"
  NumClasses = 1 | NumWriters = 0
  | (!ioBusy & ioCount < MaxWrites
     & exists c: Cls do exists d: Cls do !SharedOk(c) & SharedOk(d) end end);

-- ---- Liveness ------------------------------------------------------------------
liveness "every request can complete"
  faults > 0
  | forall l: Line do
    home.ln[l].qn = 0
    & forall a: Agent do agent[a].ln[l].req = NoOp end
  end;

liveness "every promised tracker can be spent"
  PromisedTotal() = 0;
