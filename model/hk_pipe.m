-- ============================================================================
-- hk_pipe.m  Cycle model of the directory pipeline and trackers
-- ============================================================================

-- ---- Sizes -------------------------------------------------------------------
-- One set of two ways with four lines, so misses need victims and a recall
-- can run on a general tracker. With one way and three lines a miss can find
-- the way claimed and park. Operations of other sets appear only as cycles in
-- which P1 takes nothing.
const
  NumWays    : 2;
  NumLines   : 4;
  NumGen     : 3;
  NumRecall  : 1;
  NumTrk     : NumGen + NumRecall;
  MaxEnds    : 2;

type
  Way     : scalarset(NumWays);
  Line    : scalarset(NumLines);
  Trk     : scalarset(NumTrk);
  Stage   : 2 .. 6;
  QIdx    : 0 .. NumTrk;

  -- A read needs a way on a miss. A drop empties its way on a hit and needs
  -- none on a miss (WriteBack or Evict of the last holder, Atomic). A stash
  -- keeps its way on a hit and takes one on a miss only if it can at once.
  Kind    : enum { KRead, KDrop, KStash };
  OpKind  : enum { LkReq, LkInstall, LkRelease };

  -- TEnding is an active tracker whose release takes effect at the end of
  -- the cycle. It still holds its line and way until then.
  TState  : enum { TFree, TWait, TReady, TPipe, TClaim, TParked, TActive, TEnding };
  Act     : enum { AHit, AMiss, AEmpty, AVictim, AClaim, APark, AInstall, ARelease,
                   AReplay };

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
    release  : boolean;
  end;

  LineQueue : record
    q : array [0 .. NumTrk - 1] of Trk;
    n : QIdx;
  end;

  PipeOp : record
    valid   : boolean;
    op      : OpKind;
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
    present : boolean;
    match   : array [Trk] of boolean;
  end;

  Header : record
    valid : boolean;
    line  : Line;
    kind  : Kind;
  end;

  -- The request allocated by P1 in this cycle, if any
  NewReq : record
    valid : boolean;
    tid   : Trk;
    line  : Line;
  end;

  Cycle : record
    hdr     : Header;
    takeTrk : boolean;
    tid     : Trk;
    takeHdr : boolean;
    stall   : boolean;
  end;

var
  ram      : array [Way] of Entry;
  trk      : array [Trk] of Tracker;
  reserved : array [Trk] of boolean;
  lq       : array [Line] of LineQueue;
  pipe     : array [Stage] of PipeOp;
  wake     : boolean;

-- ---- Trackers and wait lists -------------------------------------------------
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

-- The head leaves its list and the next entry becomes ready to look up.
procedure EndHead(l: Line; t: Trk);
begin
  assert lq[l].n > 0 & lq[l].q[0] = t "ending tracker not at the head";
  PopQueue(l);
  FreeTracker(t);
  if lq[l].n > 0 then
    trk[lq[l].q[0]].st := TReady;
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

-- A recall takes a reserved tracker, else a free general one that the
-- request allocated in the same cycle has not taken.
function RecallOk(t: Trk; a: NewReq): boolean;
begin
  return trk[t].st = TFree & !(a.valid & t = a.tid);
end;

function FreeRecall(a: NewReq): boolean;
begin
  return exists t: Trk do RecallOk(t, a) end;
end;

function NewOn(a: NewReq; l: Line): boolean;
begin
  return a.valid & a.line = l;
end;

function PickRecall(a: NewReq): Trk;
var
  r     : Trk;
  found : boolean;
begin
  found := false;
  for t: Trk do
    if !found & reserved[t] & RecallOk(t, a) then
      r := t;
      found := true;
    end;
  end;
  for t: Trk do
    if !found & RecallOk(t, a) then
      r := t;
      found := true;
    end;
  end;
  return r;
end;

-- A tracker on the line, released or not in this cycle
function OnLine(l: Line): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].line = l end;
end;

-- A tracker on the line that stays after this cycle
function LineHeld(l: Line): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].st != TEnding & trk[t].line = l end;
end;

function IsHead(t: Trk): boolean;
begin
  return trk[t].st != TFree & trk[t].st != TWait & trk[t].st != TEnding;
end;

function Holding(w: Way): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].hasWay & trk[t].way = w end;
end;

function Claimed(w: Way): boolean;
begin
  return exists t: Trk do trk[t].st != TFree & trk[t].install & trk[t].claimWay = w end;
end;

function EndCount(): QIdx;
var
  n : QIdx;
begin
  n := 0;
  for t: Trk do
    if trk[t].st = TEnding then
      n := n + 1;
    end;
  end;
  return n;
end;

function PipeEmpty(): boolean;
begin
  return forall s: Stage do !pipe[s].valid end;
end;

-- ---- P4 choice ---------------------------------------------------------------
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

-- A stash never claims, so it has a choice only of an empty or idle way.
function StashOk(w: Way): boolean;
begin
  if exists x: Way do EmptyOk(x) end then
    return EmptyOk(w);
  end;
  return VictimOk(w);
end;

function LookupMiss(k: Kind): boolean;
begin
  return pipe[4].valid & pipe[4].op = LkReq & pipe[4].kind = k
       & !(exists w: Way do pipe[4].row[w].valid & pipe[4].row[w].tag = pipe[4].line end);
end;

function ReadMiss(): boolean;
begin
  return LookupMiss(KRead);
end;

-- A miss that finds every way claimed has no choice to make and parks, and
-- a stash that finds no empty or idle way is dropped.
function NeedsChoice(): boolean;
begin
  return (ReadMiss() & !pipe[4].chosen & exists w: Way do ChoiceOk(w) end)
       | (LookupMiss(KStash) & !pipe[4].chosen & exists w: Way do StashOk(w) end);
end;

function WayOk(w: Way): boolean;
begin
  if pipe[4].kind = KStash then
    return StashOk(w);
  end;
  return ChoiceOk(w);
end;

-- A pass that starts a snoop job or takes a recall tracker can be refused
-- because the snoop unit or the allocation port is busy.
function StallOk(): boolean;
begin
  return pipe[5].valid
       & (pipe[5].act = AHit | pipe[5].act = AVictim | pipe[5].act = AClaim
          | (pipe[5].act = AInstall & pipe[5].present));
end;

-- ---- Stage actions -----------------------------------------------------------
-- P4: hit or miss, the victim or claim line, and the CAM search on that line.
-- The search sees the request allocated by P1 in this cycle and is
-- registered for P5.
procedure DecideP4(a: NewReq);
var
  hit : boolean;
  w   : Way;
  v   : Line;
begin
  if !pipe[4].valid then
    return;
  end;
  if pipe[4].op = LkInstall then
    w := trk[pipe[4].tid].claimWay;
    pipe[4].act := AInstall;
    pipe[4].way := w;
    pipe[4].present := pipe[4].row[w].valid & pipe[4].row[w].tag = pipe[4].line;
  elsif pipe[4].op = LkRelease then
    pipe[4].act := ARelease;
    pipe[4].way := trk[pipe[4].tid].way;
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
    elsif pipe[4].kind = KStash & !pipe[4].chosen then
      assert !(exists x: Way do StashOk(x) end) "stash miss without a way";
      cover "stash dropped with every way busy or claimed" true;
      pipe[4].act := AMiss;
    elsif !pipe[4].chosen then
      assert !(exists x: Way do ChoiceOk(x) end) "read miss without a way";
      cover "a miss parks" true;
      pipe[4].act := APark;
    else
      cover "a miss passes over an empty claimed way"
        exists x: Way do !pipe[4].row[x].valid & pipe[4].claimed[x] end;
      w := pipe[4].way;
      if exists x: Way do EmptyOk(x) end then
        pipe[4].act := AEmpty;
      else
        v := pipe[4].row[w].tag;
        pipe[4].victim := v;
        if exists x: Way do VictimOk(x) end then
          pipe[4].act := AVictim;
        else
          pipe[4].act := AClaim;
        end;
        for t: Trk do
          pipe[4].match[t] := (trk[t].st != TFree & trk[t].line = v) | (NewOn(a, v) & t = a.tid);
        end;
        cover "victim search sees a request allocated in its cycle" NewOn(a, v);
      end;
    end;
  end;
  if pipe[4].act != ARelease then
    undefine pipe[4].row;
  end;
  undefine pipe[4].busy;
  undefine pipe[4].claimed;
  undefine pipe[4].chosen;
end;

-- P5: the registered search decides. A victim line with any tracker, one
-- released in this cycle included, and a claim line without a head that
-- stays replay, and so does a pass refused for want of a recall tracker.
procedure DecideP5(a: NewReq; stall: boolean);
var
  v     : Line;
  t     : Trk;
  rt    : Trk;
  found : boolean;
  head  : boolean;
  now   : boolean;
begin
  if !pipe[5].valid then
    return;
  end;
  t := pipe[5].tid;

  -- A stash that cannot have its recall tracker at once is dropped, and the
  -- write goes on without a way.
  if pipe[5].act = AVictim & pipe[5].kind = KStash then
    v := pipe[5].victim;
    found := (exists u: Trk do pipe[5].match[u] & trk[u].st != TFree end) | NewOn(a, v);
    if stall | found | !FreeRecall(a) then
      cover "stash dropped on a busy victim line" found;
      cover "stash dropped without a recall tracker" !FreeRecall(a);
      pipe[5].act := AMiss;
      undefine pipe[5].way;
      undefine pipe[5].victim;
    else
      cover "stash takes a victim way" true;
    end;
  elsif stall then
    cover "P5 refused by a busy snoop unit or allocation port" true;
    pipe[5].act := AReplay;
  end;

  if pipe[5].act = AVictim then
    v := pipe[5].victim;
    found := (exists u: Trk do pipe[5].match[u] & trk[u].st != TFree end) | NewOn(a, v);
    now := OnLine(v) | NewOn(a, v);
    assert found = now "registered victim search disagrees with the trackers";
    if found | !FreeRecall(a) then
      cover "victim replays on a busy line" found;
      cover "victim replays on a request allocated in this cycle"
        NewOn(a, v) & !OnLine(v);
      cover "replay without a recall tracker" !FreeRecall(a);
      pipe[5].act := AReplay;
    else
      rt := PickRecall(a);
      cover "recall on a general tracker" !reserved[rt];
      trk[rt].line := v;
      trk[rt].kind := KDrop;
      trk[rt].install := false;
      trk[rt].hasWay := false;
      trk[rt].release := false;
      trk[rt].st := TActive;
      Append(v, rt);
    end;

  elsif pipe[5].act = AClaim then
    v := pipe[5].victim;
    head := exists u: Trk do pipe[5].match[u] & IsHead(u) end;
    assert head = (exists u: Trk do IsHead(u) & trk[u].line = v end)
      "registered claim search disagrees with the trackers";
    if !head | !FreeRecall(a) then
      cover "claim replays on an idle line" !OnLine(v) & !NewOn(a, v);
      cover "claim replays as its head is released" !head & OnLine(v);
      cover "claim replays on a request allocated in this cycle"
        !OnLine(v) & NewOn(a, v);
      cover "claim replays without a recall tracker" head;
      pipe[5].act := AReplay;
    else
      cover "claim placed" true;
      cover "claim placed beside a new request on its line" NewOn(a, v);
      rt := PickRecall(a);
      trk[rt].line := v;
      trk[rt].kind := KDrop;
      trk[rt].install := true;
      trk[rt].claimWay := pipe[5].way;
      trk[rt].claimant := t;
      trk[rt].hasWay := false;
      trk[rt].release := false;
      trk[rt].st := TWait;
      InsertSecond(v, rt);
      trk[t].st := TClaim;
    end;
  end;

  undefine pipe[5].match;
  if pipe[5].act = AReplay then
    undefine pipe[5].way;
    undefine pipe[5].victim;
    undefine pipe[5].present;
  end;
end;

-- P6: row write, holds and the end of a replay or an install
procedure CommitP6();
var
  w : Way;
  t : Trk;
  c : Trk;
  v : Line;
begin
  if !pipe[6].valid then
    return;
  end;
  t := pipe[6].tid;
  switch pipe[6].act
  case AReplay:
    trk[t].st := TReady;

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

  case APark:
    if wake then
      trk[t].st := TReady;
    else
      trk[t].st := TParked;
    end;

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
    assert trk[t].st = TClaim "claim without a waiting claimant";

  -- The release pass writes back the row it read, with only its own way
  -- emptied, so the row must not have changed since P1.
  case ARelease:
    w := pipe[6].way;
    assert forall x: Way do
        pipe[6].row[x].valid = ram[x].valid
        & (ram[x].valid -> pipe[6].row[x].tag = ram[x].tag)
      end "row changed between the release read and write";
    assert trk[t].hasWay & trk[t].way = w "release of a way not recorded";
    assert ram[w].valid & ram[w].tag = pipe[6].line "released way holds another line";
    cover "release pass beside a claim on its way" Claimed(w);
    ram[w].valid := false;
    undefine ram[w].tag;
    trk[t].hasWay := false;
    undefine trk[t].way;
    trk[t].release := false;
    trk[t].st := TActive;

  case AInstall:
    w := pipe[6].way;
    c := trk[t].claimant;
    v := pipe[6].line;
    assert trk[c].st = TClaim "install without a waiting claimant";
    assert !Holding(w) "claimed way still held";
    cover "install finds the victim" pipe[6].present;
    cover "install finds the way empty" !pipe[6].present;
    if pipe[6].present then
      assert ram[w].valid & ram[w].tag = v "claimed way changed line";
    else
      assert !ram[w].valid "claimed way holds another line";
    end;
    trk[t].install := false;
    undefine trk[t].claimWay;
    undefine trk[t].claimant;
    trk[t].st := TActive;
    ram[w].valid := true;
    ram[w].tag := trk[c].line;
    trk[c].st := TActive;
    trk[c].hasWay := true;
    trk[c].way := w;
  end;
end;

function Installs(): boolean;
begin
  return pipe[6].valid & pipe[6].act = AInstall;
end;

-- ---- Clock -------------------------------------------------------------------
-- One cycle. The header, if any, is allocated on the trackers free at the
-- start of the cycle, and its CAM search does not see trackers released in
-- it. P1 takes the header or a ready tracker only while no operation is in
-- P2 to P6, which is the set interlock. Releases take effect at the end.
procedure Clock(c: Cycle);
var
  a        : NewReq;
  hdrHit   : boolean;
  wakeNext : boolean;
  op       : PipeOp;
  t        : Trk;
begin
  undefine a;
  a.valid := false;
  hdrHit := false;
  if c.hdr.valid then
    if FreeGeneral() then
      a.valid := true;
      a.tid := PickGeneral();
      a.line := c.hdr.line;
      hdrHit := LineHeld(a.line);
    else
      cover "request retried" true;
    end;
  end;
  cover "P1 waits on the set interlock"
    !PipeEmpty() & ((exists u: Trk do trk[u].st = TReady end) | (a.valid & !hdrHit));

  -- P6 to P4, with the wake-up of parked misses a cycle after an install
  wakeNext := Installs();
  CommitP6();
  DecideP5(a, c.stall);
  DecideP4(a);

  -- P2 busy-way query, which still sees trackers released in this cycle
  if pipe[2].valid then
    for w: Way do
      pipe[2].busy[w] := Holding(w);
      pipe[2].claimed[w] := Claimed(w);
    end;
    pipe[2].chosen := false;
  end;

  -- releases and wake-up
  for u: Trk do
    if trk[u].st = TEnding then
      EndHead(trk[u].line, u);
    elsif trk[u].st = TParked & wake then
      cover "a parked miss is woken" true;
      trk[u].st := TReady;
    end;
  end;
  wake := wakeNext;

  -- P1 allocation
  if a.valid then
    t := a.tid;
    trk[t].line := a.line;
    trk[t].kind := c.hdr.kind;
    trk[t].install := false;
    trk[t].hasWay := false;
    trk[t].release := false;
    Append(a.line, t);
    assert (lq[a.line].n > 1) = hdrHit "request CAM disagrees with its wait list";
    if hdrHit then
      trk[t].st := TWait;
    elsif c.takeHdr then
      trk[t].st := TPipe;
    else
      trk[t].st := TReady;
    end;
  end;

  -- P1 take, reading the row
  undefine op;
  op.valid := false;
  if c.takeHdr then
    assert a.valid & !hdrHit "P1 takes a header that was not allocated";
    op.valid := true;
    op.op := LkReq;
    op.kind := c.hdr.kind;
    op.tid := a.tid;
    op.line := a.line;
  elsif c.takeTrk then
    t := c.tid;
    op.valid := true;
    op.tid := t;
    op.line := trk[t].line;
    if trk[t].install then
      op.op := LkInstall;
    elsif trk[t].release then
      op.op := LkRelease;
    else
      op.op := LkReq;
      op.kind := trk[t].kind;
    end;
    trk[t].st := TPipe;
  end;
  if op.valid then
    op.row := ram;
  end;

  -- advance
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := op;
end;

-- ---- Start state -------------------------------------------------------------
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
  for s: Stage do
    ClearOp(s);
  end;
  wake := false;
end;

-- ---- Inputs ------------------------------------------------------------------
-- A transaction ends when its responses are in. At most two trackers are
-- released in one cycle.
ruleset t: Trk do
  rule "transaction ends"
    trk[t].st = TActive & EndCount() < MaxEnds
  ==>
  begin
    trk[t].st := TEnding;
  end;
end;

-- A declined stash makes a release pass, which is ready at once and has the
-- priority of successors and replays.
ruleset t: Trk do
  rule "stash declined"
    trk[t].st = TActive & trk[t].kind = KStash & trk[t].hasWay & !trk[t].release
  ==>
  begin
    trk[t].release := true;
    trk[t].st := TReady;
  end;
end;

ruleset w: Way do
  rule "P4 picks a way"
    NeedsChoice() & WayOk(w)
  ==>
  begin
    pipe[4].chosen := true;
    pipe[4].way := w;
  end;
end;

-- ---- Cycles ------------------------------------------------------------------
-- Each cycle may bring a request header, and P1 may take a ready tracker, the
-- new header or nothing. Taking nothing stands for an operation of another
-- set and for a P6 write to another set of the bank, and any order among
-- ready trackers covers the age order of the issue queue.
function CycleOk(stall: boolean): boolean;
begin
  return !NeedsChoice() & (!stall | StallOk());
end;

ruleset stall: boolean do
  rule "clock"
    CycleOk(stall)
  ==>
  var
    c : Cycle;
  begin
    undefine c;
    c.hdr.valid := false;
    c.takeTrk := false;
    c.takeHdr := false;
    c.stall := stall;
    Clock(c);
  end;

  ruleset t: Trk do
    rule "clock, P1 takes a ready tracker"
      CycleOk(stall) & PipeEmpty() & trk[t].st = TReady
    ==>
    var
      c : Cycle;
    begin
      undefine c;
      c.hdr.valid := false;
      c.takeTrk := true;
      c.tid := t;
      c.takeHdr := false;
      c.stall := stall;
      Clock(c);
    end;
  end;

  ruleset l: Line; k: Kind do
    rule "clock with a header"
      CycleOk(stall)
    ==>
    var
      c : Cycle;
    begin
      undefine c;
      c.hdr.valid := true;
      c.hdr.line := l;
      c.hdr.kind := k;
      c.takeTrk := false;
      c.takeHdr := false;
      c.stall := stall;
      Clock(c);
    end;

    rule "clock with a header that P1 takes"
      CycleOk(stall) & PipeEmpty() & FreeGeneral() & !LineHeld(l)
    ==>
    var
      c : Cycle;
    begin
      undefine c;
      c.hdr.valid := true;
      c.hdr.line := l;
      c.hdr.kind := k;
      c.takeTrk := false;
      c.takeHdr := true;
      c.stall := stall;
      Clock(c);
    end;

    ruleset t: Trk do
      rule "clock with a header, P1 takes a ready tracker"
        CycleOk(stall) & PipeEmpty() & trk[t].st = TReady
      ==>
      var
        c : Cycle;
      begin
        undefine c;
        c.hdr.valid := true;
        c.hdr.line := l;
        c.hdr.kind := k;
        c.takeTrk := true;
        c.tid := t;
        c.takeHdr := false;
        c.stall := stall;
        Clock(c);
      end;
    end;
  end;
end;

-- ---- Invariants --------------------------------------------------------------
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
  (forall t: Trk do trk[t].st = TFree end)
  & PipeEmpty();
