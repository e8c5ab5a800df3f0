-- ============================================================================
-- hk_pipe.m  Cycle model of the directory pipeline and trackers
-- ============================================================================

-- ---- Sizes -------------------------------------------------------------------
-- One set of two ways with four lines, so misses need victims, two claims
-- can be pending and a recall can run on a general tracker. Writes to other
-- sets of the bank are an input that stalls the P2 read.
const
  NumWays    : 2;
  NumLines   : 4;
  NumGen     : 3;
  NumRecall  : 1;
  NumTrk     : NumGen + NumRecall;

type
  Way     : scalarset(NumWays);
  Line    : scalarset(NumLines);
  Trk     : scalarset(NumTrk);
  Stage   : 1 .. 6;
  QIdx    : 0 .. NumTrk;

  -- A read needs a way on a miss. A drop empties its way on a hit and needs
  -- none on a miss (WriteBack or Evict of the last holder, Atomic).
  Kind    : enum { KRead, KDrop };
  OpKind  : enum { LkReq, LkInstall };
  TState  : enum { TFree, TWait, TReady, TPipe, TClaim, TActive };
  Act     : enum { AHit, AMiss, AEmpty, AVictim, AClaim, AInstall };

  Entry : record
    valid : boolean;
    tag   : Line;
  end;

  Tracker : record
    st       : TState;
    line     : Line;
    kind     : Kind;
    install  : boolean;
    claimWay : Way;
    claimant : Trk;
    hasWay   : boolean;
    way      : Way;
  end;

  LineQueue : record
    q : array [0 .. NumTrk - 1] of Trk;
    n : QIdx;
  end;

  PipeOp : record
    valid   : boolean;
    op      : OpKind;
    fresh   : boolean;
    kind    : Kind;
    tid     : Trk;
    line    : Line;
    row     : array [Way] of Entry;
    busy    : array [Way] of boolean;
    claimed : array [Way] of boolean;
    chosen  : boolean;
    act     : Act;
    way     : Way;
    victim  : Line;
  end;

  Header : record
    valid : boolean;
    line  : Line;
    kind  : Kind;
  end;

var
  ram       : array [Way] of Entry;
  trk       : array [Trk] of Tracker;
  reserved  : array [Trk] of boolean;
  lq        : array [Line] of LineQueue;
  src       : array [0 .. NumTrk - 1] of Trk;
  srcN      : QIdx;
  pipe      : array [Stage] of PipeOp;
  ingress   : Header;
  bankWrite : boolean;

-- ---- Trackers and wait lists -----------------------------------------------------
function LineBusy(l: Line): boolean;
begin
  return lq[l].n > 0;
end;

procedure ClearOp(s: Stage);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

procedure FreeTracker(t: Trk);
begin
  undefine trk[t];
  trk[t].st := TFree;
end;

procedure PushSource(t: Trk);
begin
  assert srcN < NumTrk "source queue overflow";
  src[srcN] := t;
  srcN := srcN + 1;
  trk[t].st := TReady;
end;

procedure PopQueue(l: Line);
begin
  for i := 0 to NumTrk - 1 do
    if i + 1 < lq[l].n then
      lq[l].q[i] := lq[l].q[i + 1];
    end;
  end;
  lq[l].n := lq[l].n - 1;
  undefine lq[l].q[lq[l].n];
end;

procedure Append(l: Line; t: Trk);
begin
  assert lq[l].n < NumTrk "wait list overflow";
  lq[l].q[lq[l].n] := t;
  lq[l].n := lq[l].n + 1;
end;

-- Insert directly behind the active transaction of the line.
procedure InsertSecond(l: Line; t: Trk);
begin
  assert lq[l].n > 0 & lq[l].n < NumTrk "claim queue";
  for i := NumTrk - 1 to 2 by -1 do
    if i <= lq[l].n then
      lq[l].q[i] := lq[l].q[i - 1];
    end;
  end;
  lq[l].q[1] := t;
  lq[l].n := lq[l].n + 1;
end;

-- The head leaves its list and the next entry starts its pass.
procedure EndHead(l: Line; t: Trk);
begin
  assert lq[l].n > 0 & lq[l].q[0] = t "ending tracker not at the head";
  PopQueue(l);
  FreeTracker(t);
  if lq[l].n > 0 then
    PushSource(lq[l].q[0]);
  end;
end;

-- Free trackers are alike, so taking the first one found is symmetric.
function FreeGeneral(): boolean;
begin
  return exists t: Trk do !reserved[t] & trk[t].st = TFree end;
end;

function PickGeneral(): Trk;
var
  r     : Trk;
  found : boolean;
begin
  found := false;
  for t: Trk do
    if !found & !reserved[t] & trk[t].st = TFree then
      r := t;
      found := true;
    end;
  end;
  return r;
end;

-- A recall takes a reserved tracker, else a free general one.
function FreeRecall(): boolean;
begin
  return exists t: Trk do trk[t].st = TFree end;
end;

function PickRecall(): Trk;
var
  r     : Trk;
  found : boolean;
begin
  found := false;
  for t: Trk do
    if !found & reserved[t] & trk[t].st = TFree then
      r := t;
      found := true;
    end;
  end;
  if !found then
    r := PickGeneral();
  end;
  return r;
end;

function Holding(w: Way): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].hasWay & trk[t].way = w end;
end;

function Claimed(w: Way): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].install & trk[t].claimWay = w end;
end;

-- ---- P4 choice -------------------------------------------------------------------
-- Empty ways first, then idle held ways, then a claim on a busy way.
function EmptyOk(w: Way): boolean;
begin
  return !pipe[4].row[w].valid & !pipe[4].claimed[w];
end;

function VictimOk(w: Way): boolean;
begin
  return pipe[4].row[w].valid & !pipe[4].busy[w] & !pipe[4].claimed[w];
end;

function ClaimOk(w: Way): boolean;
begin
  return pipe[4].row[w].valid & !pipe[4].claimed[w];
end;

function ChoiceOk(w: Way): boolean;
begin
  if exists x: Way do EmptyOk(x) end then
    return EmptyOk(w);
  end;
  if exists x: Way do VictimOk(x) end then
    return VictimOk(w);
  end;
  return ClaimOk(w);
end;

function NeedsChoice(): boolean;
begin
  return pipe[4].valid & !pipe[4].chosen & pipe[4].op = LkReq & pipe[4].kind = KRead
       & !(exists w: Way do pipe[4].row[w].valid & pipe[4].row[w].tag = pipe[4].line end);
end;

-- ---- Stage actions ---------------------------------------------------------------
-- P1: CAM search and allocation of a new request
procedure AllocateP1();
var
  l : Line;
  t : Trk;
begin
  if !pipe[1].valid | !pipe[1].fresh then
    return;
  end;
  l := pipe[1].line;
  if !FreeGeneral() then
    cover "request retried" true;
    ClearOp(1);
    return;
  end;
  t := PickGeneral();
  trk[t].line := l;
  trk[t].kind := pipe[1].kind;
  trk[t].install := false;
  trk[t].hasWay := false;
  Append(l, t);
  if lq[l].n > 1 then
    trk[t].st := TWait;
    ClearOp(1);
  else
    trk[t].st := TPipe;
    pipe[1].fresh := false;
    pipe[1].tid := t;
  end;
end;

-- P4: hit or miss; the way of a read miss was picked by its own rule
procedure DecideP4();
var
  hit : boolean;
  w   : Way;
begin
  if !pipe[4].valid then
    return;
  end;
  if pipe[4].op = LkInstall then
    pipe[4].act := AInstall;
    pipe[4].way := trk[pipe[4].tid].claimWay;
  else
    hit := false;
    for x: Way do
      if pipe[4].row[x].valid & pipe[4].row[x].tag = pipe[4].line then
        hit := true;
        pipe[4].way := x;
      end;
    end;
    if hit then
      pipe[4].act := AHit;
    elsif pipe[4].kind = KDrop then
      pipe[4].act := AMiss;
    else
      assert pipe[4].chosen "read miss without a way";
      cover "a miss passes over an empty claimed way"
        exists x: Way do !pipe[4].row[x].valid & pipe[4].claimed[x] end;
      w := pipe[4].way;
      if exists x: Way do EmptyOk(x) end then
        pipe[4].act := AEmpty;
      elsif exists x: Way do VictimOk(x) end then
        pipe[4].act := AVictim;
        pipe[4].victim := pipe[4].row[w].tag;
      else
        pipe[4].act := AClaim;
        pipe[4].victim := pipe[4].row[w].tag;
      end;
    end;
  end;
  undefine pipe[4].row;
  undefine pipe[4].busy;
  undefine pipe[4].claimed;
  undefine pipe[4].chosen;
end;

-- P5: recall allocation with the CAM search on the victim line. A victim must
-- be idle and a claimed line busy, or the operation replays.
procedure DecideP5(var replay: boolean);
var
  v  : Line;
  rt : Trk;
begin
  replay := false;
  if !pipe[5].valid then
    return;
  end;
  if pipe[5].act != AVictim & pipe[5].act != AClaim then
    return;
  end;
  v := pipe[5].victim;
  if (pipe[5].act = AVictim) = LineBusy(v) | !FreeRecall() then
    cover "victim replays on a busy line" pipe[5].act = AVictim & LineBusy(v);
    cover "claim replays on an idle line" pipe[5].act = AClaim & !LineBusy(v);
    cover "replay without a recall tracker" !FreeRecall();
    replay := true;
    return;
  end;
  rt := PickRecall();
  cover "recall on a general tracker" !reserved[rt];
  trk[rt].line := v;
  trk[rt].hasWay := false;
  if pipe[5].act = AVictim then
    trk[rt].install := false;
    trk[rt].st := TActive;
    Append(v, rt);
  else
    trk[rt].install := true;
    trk[rt].claimWay := pipe[5].way;
    trk[rt].claimant := pipe[5].tid;
    trk[rt].st := TWait;
    InsertSecond(v, rt);
  end;
end;

-- P6: row write and commit
procedure CommitP6();
var
  w  : Way;
  t  : Trk;
  c  : Trk;
  v  : Line;
begin
  if !pipe[6].valid then
    return;
  end;
  t := pipe[6].tid;
  switch pipe[6].act
  case AHit:
    w := pipe[6].way;
    assert ram[w].valid & ram[w].tag = pipe[6].line "hit way changed";
    trk[t].st := TActive;
    if pipe[6].kind = KDrop then
      ram[w].valid := false;
      undefine ram[w].tag;
    else
      trk[t].hasWay := true;
      trk[t].way := w;
    end;

  case AMiss:
    trk[t].st := TActive;

  case AEmpty, AVictim:
    w := pipe[6].way;
    assert !Claimed(w) "claimed way taken by another miss";
    if pipe[6].act = AEmpty then
      assert !ram[w].valid "empty way filled";
    else
      cover "victim recalled" true;
      v := pipe[6].victim;
      assert ram[w].valid & ram[w].tag = v "victim way changed";
      assert !Holding(w) "way held by a tracker victimized";
    end;
    ram[w].valid := true;
    ram[w].tag := pipe[6].line;
    trk[t].st := TActive;
    trk[t].hasWay := true;
    trk[t].way := w;

  case AClaim:
    cover "claim placed" true;
    trk[t].st := TClaim;

  case AInstall:
    w := pipe[6].way;
    c := trk[t].claimant;
    assert trk[c].st = TClaim "install without a waiting claimant";
    assert !Holding(w) "claimed way still held";
    v := pipe[6].line;
    cover "install finds the victim" ram[w].valid;
    cover "install finds the way empty" !ram[w].valid;
    if ram[w].valid then
      assert ram[w].tag = v "claimed way changed line";
      trk[t].install := false;
      undefine trk[t].claimWay;
      undefine trk[t].claimant;
      trk[t].st := TActive;
    else
      EndHead(v, t);
    end;
    ram[w].valid := true;
    ram[w].tag := trk[c].line;
    trk[c].st := TActive;
    trk[c].hasWay := true;
    trk[c].way := w;
  end;
end;

-- ---- Start state -----------------------------------------------------------------
startstate "reset"
var
  n : 0 .. NumTrk;
begin
  undefine ram;
  for w: Way do
    ram[w].valid := false;
  end;
  n := 0;
  for t: Trk do
    FreeTracker(t);
    reserved[t] := n < NumRecall;
    n := n + 1;
  end;
  undefine lq;
  for l: Line do
    lq[l].n := 0;
  end;
  undefine src;
  srcN := 0;
  for s: Stage do
    ClearOp(s);
  end;
  undefine ingress;
  ingress.valid := false;
  bankWrite := false;
end;

-- ---- Inputs ----------------------------------------------------------------------
-- The ingress holds one request header until P1 takes it.
ruleset l: Line; k: Kind do
  rule "request header arrives"
    !ingress.valid
  ==>
  begin
    ingress.valid := true;
    ingress.line := l;
    ingress.kind := k;
  end;
end;

-- A transaction ends when its responses are in, at any cycle boundary.
ruleset t: Trk do
  rule "transaction ends"
    trk[t].st = TActive
  ==>
  begin
    EndHead(trk[t].line, t);
  end;
end;

rule "another set of the bank is written"
  !bankWrite
==>
begin
  bankWrite := true;
end;

ruleset w: Way do
  rule "P4 picks a way"
    NeedsChoice() & ChoiceOk(w)
  ==>
  begin
    pipe[4].chosen := true;
    pipe[4].way := w;
  end;
end;

-- ---- Clock -----------------------------------------------------------------------
-- P1 waits while an older operation on the set is in P2 to P6. A write takes
-- the bank, so a P2 read in the same cycle waits.
rule "clock"
  !NeedsChoice()
==>
var
  p1Move  : boolean;
  p2Stall : boolean;
  replay  : boolean;
  head    : Trk;
begin
  p2Stall := pipe[2].valid & (pipe[6].valid | bankWrite);

  -- P1 allocation first, so the P5 search sees a tracker allocated this cycle
  AllocateP1();
  p1Move := pipe[1].valid
          & !(exists s: Stage do s >= 2 & pipe[s].valid end)
          & (!pipe[2].valid | !p2Stall);
  cover "P2 read waits for a write" p2Stall;
  cover "P1 waits on the set interlock" pipe[1].valid & !pipe[1].fresh & !p1Move;

  CommitP6();
  DecideP5(replay);
  DecideP4();

  -- P3 busy-way mask from the trackers
  if pipe[3].valid then
    for w: Way do
      pipe[3].busy[w] := Holding(w);
      pipe[3].claimed[w] := Claimed(w);
    end;
    pipe[3].chosen := false;
  end;

  -- P2 read
  if pipe[2].valid & !p2Stall then
    pipe[2].row := ram;
  end;

  -- a replay returns to the sources with its tracker
  if replay then
    PushSource(pipe[5].tid);
    ClearOp(5);
  end;

  -- advance
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  if p2Stall then
    ClearOp(3);
  else
    pipe[3] := pipe[2];
    ClearOp(2);
    if p1Move then
      pipe[2] := pipe[1];
      ClearOp(1);
    end;
  end;

  -- P1 entry: successors and replays first, then the ingress header
  if !pipe[1].valid then
    if srcN > 0 then
      head := src[0];
      for i := 0 to NumTrk - 1 do
        if i + 1 < srcN then
          src[i] := src[i + 1];
        end;
      end;
      srcN := srcN - 1;
      undefine src[srcN];
      pipe[1].valid := true;
      pipe[1].fresh := false;
      pipe[1].tid := head;
      pipe[1].line := trk[head].line;
      if trk[head].install then
        pipe[1].op := LkInstall;
      else
        pipe[1].op := LkReq;
        pipe[1].kind := trk[head].kind;
      end;
      trk[head].st := TPipe;
    elsif ingress.valid then
      pipe[1].valid := true;
      pipe[1].fresh := true;
      pipe[1].op := LkReq;
      pipe[1].line := ingress.line;
      pipe[1].kind := ingress.kind;
      undefine ingress;
      ingress.valid := false;
    end;
  end;
  bankWrite := false;
end;

-- ---- Invariants ------------------------------------------------------------------
invariant "a line is never in two ways"
  forall w: Way do
    forall x: Way do
      (w != x & ram[w].valid & ram[x].valid) -> ram[w].tag != ram[x].tag
    end
  end;

-- A tracker that recorded a way still finds its own line there, so no way
-- holds two lines.
invariant "a recorded way holds the tracker line"
  forall t: Trk do
    (trk[t].st != TFree & trk[t].hasWay)
    ->
    (ram[trk[t].way].valid & ram[trk[t].way].tag = trk[t].line)
  end;

invariant "behind the head every entry waits"
  forall l: Line do
    forall i: QIdx do
      (i > 0 & i < lq[l].n)
      ->
      (trk[lq[l].q[i]].st = TWait & trk[lq[l].q[i]].line = l)
    end
  end;

invariant "every busy tracker is queued on its line"
  forall t: Trk do
    trk[t].st != TFree
    ->
    exists i: QIdx do
      i < lq[trk[t].line].n & lq[trk[t].line].q[i] = t
    end
  end;

invariant "one claim per way"
  forall t: Trk do
    forall u: Trk do
      (t != u & trk[t].st != TFree & trk[u].st != TFree & trk[t].install & trk[u].install)
      ->
      trk[t].claimWay != trk[u].claimWay
    end
  end;

cover "a claimed way is empty"
  exists w: Way do Claimed(w) & !ram[w].valid end;

liveness "the pipeline can drain"
  srcN = 0
  & (forall t: Trk do trk[t].st = TFree end)
  & (forall s: Stage do !pipe[s].valid end);
