-- Table epochs at message level: three routers on a ring, root 0, one firmware agent

const
  NumRouters: 3;
  NumPackets: 3;
  NumEpochs: 2;
  FaultBudget: 0;
  StrayBudget: 0;
  AnyReadOrder: true;
  Root: 0;
  NoDepth: 3;
  NoTree: 8;

type
  Router: 0..NumRouters-1;
  Dir: 0..1;
  LinkId: 0..NumRouters-1;
  Bank: 0..1;
  Epoch: 0..NumEpochs-1;
  Tree: 0..7;
  Content: 0..NoTree;
  DepthValue: 0..NoDepth;
  Count: 0..2*NumPackets;
  Packet: scalarset(NumPackets);

  BankState: enum {Free, Loaded, Current, Draining};
  BankRec: record
    state: BankState;
    epoch: Epoch;
    content: Content;
    same: boolean;   -- free bank: RAM agrees with the firmware's shadow of it
  end;

  -- Escape-lane credit of one output, one packet slot downstream
  Credit: enum {CrFree, CrHeld, CrOwed, CrDown};
  OutRec: record
    credit: Credit;
    bank: Bank;
  end;

  RouterRec: record
    enabled: boolean;
    bank: array [Bank] of BankRec;
    out: array [Dir] of OutRec;
  end;

  Place: enum {New, Adaptive, Escape, Done};
  PacketRec: record
    place: Place;
    at: Router;
    dest: Router;
    onLink: boolean;
    recovered: boolean;
    inDir: Dir;
    epoch: Epoch;
    tree: Tree;
    phase: boolean;
    bound: boolean;
    bank: Bank;
    routed: boolean;
    nextDir: Dir;
  end;

  FwPhase: enum {Idle, Committing, FirstPass, SecondPass, Retiring};
  FirmwareRec: record
    phase: FwPhase;
    cur: Epoch;
    curTree: Tree;
    next: Epoch;
    nextTree: Tree;
    links: Tree;
    pending: boolean;
    down: array [Router] of boolean;
    joining: array [Router] of boolean;
    done: array [Router] of boolean;
    valid: array [Router] of array [Bank] of boolean;
    failed: boolean;
    watch: array [Router] of boolean;
    oldBank: array [Router] of Bank;
    moved: array [Router] of boolean;
  end;

var
  linkUp: array [LinkId] of boolean;
  restorable: array [LinkId] of boolean;
  budget: 0..FaultBudget;
  strays: 0..StrayBudget;
  rt: array [Router] of RouterRec;
  pk: array [Packet] of PacketRec;
  dead: array [Router] of boolean;
  started: boolean;
  fw: FirmwareRec;

-- Ring geometry

function Neighbour(r: Router; d: Dir): Router;
begin
  if d = 0 then
    return (r + 1) % NumRouters;
  else
    return (r + NumRouters - 1) % NumRouters;
  end;
end;

function LinkOf(r: Router; d: Dir): LinkId;
begin
  if d = 0 then
    return r;
  else
    return (r + NumRouters - 1) % NumRouters;
  end;
end;

function LinkBetween(a: Router; b: Router): LinkId;
begin
  if b = (a + 1) % NumRouters then
    return a;
  else
    return b;
  end;
end;

function Live(r: Router; d: Dir): boolean;
begin
  return linkUp[LinkOf(r, d)];
end;

function Bit(l: LinkId): Tree;
begin
  switch l
  case 0:
    return 1;
  case 1:
    return 2;
  else
    return 4;
  end;
end;

function InTree(t: Tree; l: LinkId): boolean;
begin
  return (t / Bit(l)) % 2 = 1;
end;

-- Up*/down* tables of a BFS tree from the root over the links in t

function Depth(t: Tree; n: Router): DepthValue;
begin
  if n = Root then
    return 0;
  end;
  if InTree(t, LinkBetween(Root, n)) then
    return 1;
  end;
  if InTree(t, LinkBetween(Root, 3 - Root - n)) & InTree(t, LinkBetween(3 - Root - n, n)) then
    return 2;
  end;
  return NoDepth;
end;

function Usable(t: Tree; a: Router; b: Router): boolean;
begin
  return a != b & InTree(t, LinkBetween(a, b)) & Depth(t, a) != NoDepth & Depth(t, b) != NoDepth;
end;

function GoesUp(t: Tree; a: Router; b: Router): boolean;
begin
  return Depth(t, b) < Depth(t, a) | (Depth(t, b) = Depth(t, a) & b < a);
end;

function DownStep(t: Tree; a: Router; b: Router): boolean;
begin
  return Usable(t, a, b) & !GoesUp(t, a, b);
end;

function DownReach(t: Tree; a: Router; d: Router): boolean;
begin
  if a = d | DownStep(t, a, d) then
    return true;
  end;
  return DownStep(t, a, 3 - a - d) & DownStep(t, 3 - a - d, d);
end;

function Legal(t: Content; r: Router; dest: Router; n: Router; phase: boolean): boolean;
begin
  if t = NoTree then
    return false;
  end;
  if !Usable(t, r, n) | Depth(t, dest) = NoDepth then
    return false;
  end;
  if GoesUp(t, r, n) then
    return !phase & !DownReach(t, r, dest);
  end;
  return DownReach(t, n, dest);
end;

-- Router state views

function InChange(r: Router): boolean;
begin
  return exists b: Bank do
    rt[r].bank[b].state = Loaded | rt[r].bank[b].state = Draining
  end;
end;

function SlotBusy(n: Router; d: Dir): boolean;
begin
  return exists p: Packet do
    pk[p].place = Escape & !pk[p].recovered & pk[p].at = n & pk[p].inDir = d
  end;
end;

function Resident(r: Router; b: Bank): Count;
var
  count: Count;
begin
  count := 0;
  for p: Packet do
    if pk[p].place = Escape & pk[p].at = r & !pk[p].onLink & pk[p].bound & pk[p].bank = b then
      count := count + 1;
    end;
  end;
  for d: Dir do
    if rt[r].out[d].credit = CrHeld & rt[r].out[d].bank = b then
      count := count + 1;
    end;
  end;
  return count;
end;

function CurrentBank(r: Router): Bank;
begin
  if rt[r].bank[0].state = Current then
    return 0;
  end;
  return 1;
end;

function HasCurrent(r: Router): boolean;
begin
  return exists b: Bank do rt[r].bank[b].state = Current end;
end;

function HasLoaded(r: Router): boolean;
begin
  return exists b: Bank do rt[r].bank[b].state = Loaded end;
end;

function HasEpoch(r: Router; e: Epoch): boolean;
begin
  return exists b: Bank do rt[r].bank[b].state != Free & rt[r].bank[b].epoch = e end;
end;

function BankOfEpoch(r: Router; e: Epoch): Bank;
begin
  if rt[r].bank[0].state != Free & rt[r].bank[0].epoch = e then
    return 0;
  end;
  return 1;
end;

-- Register rules for the bank commands

function ArmOk(r: Router; b: Bank; e: Epoch): boolean;
var
  other: Bank;
begin
  other := 1 - b;
  return rt[r].enabled
       & rt[r].bank[b].state = Free
       & (rt[r].bank[other].state = Free | rt[r].bank[other].epoch != e);
end;

procedure DoArm(r: Router; b: Bank; e: Epoch);
begin
  rt[r].bank[b].state := Loaded;
  rt[r].bank[b].epoch := e;
end;

procedure DoCommit(r: Router);
begin
  assert !(rt[r].bank[0].state = Loaded & rt[r].bank[1].state = Loaded) "commit with two loaded banks";
  for b: Bank do
    if rt[r].bank[b].state = Current then
      rt[r].bank[b].state := Draining;
    elsif rt[r].bank[b].state = Loaded then
      rt[r].bank[b].state := Current;
    end;
  end;
end;

-- Drain counters and credits

-- The event counter is too wide to wrap within one check, so only whether it
-- moved since the first-pass read is kept
procedure Bump(r: Router; b: Bank);
begin
  if fw.watch[r] then
    if fw.oldBank[r] = b then
      fw.moved[r] := true;
    end;
  end;
end;

-- The credit returns in the step that frees the slot. A later return only makes
-- the upstream count overlap longer, which the drain check tolerates.
procedure FreeSlot(n: Router; d: Dir);
var
  u: Router;
  o: Dir;
begin
  u := Neighbour(n, d);
  o := 1 - d;
  if rt[u].out[o].credit = CrHeld then
    Bump(u, rt[u].out[o].bank);
    rt[u].out[o].credit := CrFree;
    undefine rt[u].out[o].bank;
  elsif rt[u].out[o].credit = CrOwed then
    rt[u].out[o].credit := CrFree;
  end;
end;

procedure ClearRoute(p: Packet);
begin
  pk[p].routed := false;
  undefine pk[p].nextDir;
end;

procedure Finish(p: Packet);
begin
  undefine pk[p];
  pk[p].place := Done;
end;

-- Escape packet leaves the router it is held at, by any exit
procedure Leave(p: Packet);
begin
  if !pk[p].recovered then
    FreeSlot(pk[p].at, pk[p].inDir);
  end;
  if pk[p].bound then
    Bump(pk[p].at, pk[p].bank);
  end;
end;

-- Ejected to the local port with the reinjection tag; the host sends it again at once
procedure Eject(p: Packet);
var
  r: Router;
  d: Router;
begin
  r := pk[p].at;
  d := pk[p].dest;
  undefine pk[p];
  if dead[d] then
    pk[p].place := Done;
  else
    pk[p].place := Adaptive;
    pk[p].at := r;
    pk[p].dest := d;
  end;
end;

-- Heads still held in the count are released, because their credits will never return
procedure DropLink(l: LinkId);
var
  r: Router;
begin
  linkUp[l] := false;
  restorable[l] := true;
  for p: Packet do
    if pk[p].place = Escape & pk[p].onLink & LinkOf(pk[p].at, pk[p].inDir) = l then
      Finish(p);
    end;
  end;
  for d: Dir do
    if d = 0 then
      r := l;
    else
      r := (l + 1) % NumRouters;
    end;
    if rt[r].out[d].credit = CrHeld then
      Bump(r, rt[r].out[d].bank);
    end;
    rt[r].out[d].credit := CrDown;
    undefine rt[r].out[d].bank;
  end;
  for p: Packet do
    if pk[p].place = Escape & !pk[p].onLink & pk[p].routed then
      if LinkOf(pk[p].at, pk[p].nextDir) = l then
        ClearRoute(p);
      end;
    end;
  end;
end;

procedure RaiseCredit(u: Router; d: Dir);
begin
  if SlotBusy(Neighbour(u, d), 1 - d) then
    rt[u].out[d].credit := CrOwed;
  else
    rt[u].out[d].credit := CrFree;
  end;
end;

-- Head leaves on output d, stamped with the epoch of the bank it is bound to
procedure Send(p: Packet; d: Dir);
var
  r: Router;
begin
  r := pk[p].at;
  Leave(p);
  rt[r].out[d].credit := CrHeld;
  rt[r].out[d].bank := pk[p].bank;
  pk[p].phase := pk[p].phase | !GoesUp(pk[p].tree, r, Neighbour(r, d));
  pk[p].at := Neighbour(r, d);
  pk[p].inDir := 1 - d;
  pk[p].onLink := true;
  pk[p].recovered := false;
  pk[p].bound := false;
  undefine pk[p].bank;
  ClearRoute(p);
end;

-- A route whose output has a credit is used at once, else it is stored
procedure Route(p: Packet; d: Dir);
begin
  if rt[pk[p].at].out[d].credit = CrFree then
    Send(p, d);
  else
    pk[p].routed := true;
    pk[p].nextDir := d;
  end;
end;

-- Firmware helpers

function AllDone(): boolean;
begin
  return forall r: Router do fw.done[r] end;
end;

function InTurn(r: Router): boolean;
begin
  return forall q: Router do q >= r | fw.done[q] end;
end;

procedure StartPhase(ph: FwPhase);
begin
  fw.phase := ph;
  for r: Router do
    fw.done[r] := fw.down[r];
  end;
end;

procedure MarkDown(r: Router);
begin
  fw.down[r] := true;
  fw.pending := true;
  for b: Bank do
    fw.valid[r][b] := false;
  end;
  if fw.phase != Idle then
    fw.done[r] := true;
  end;
  if fw.phase = FirstPass | fw.phase = SecondPass then
    fw.failed := true;
  end;
end;

procedure StopWatching();
begin
  for r: Router do
    fw.watch[r] := false;
    undefine fw.oldBank[r];
    undefine fw.moved[r];
  end;
end;

-- An unbound head is ejected without a lookup, so it cannot use the old tables
function OldEpochLeft(): boolean;
begin
  return exists p: Packet do
    pk[p].place = Escape & pk[p].epoch = fw.cur & (pk[p].onLink | pk[p].bound)
  end;
end;

function Quiet(): boolean;
begin
  return fw.phase = Idle & forall p: Packet do pk[p].place = Done end;
end;

-- Faults come one at a time, so the ring never splits
function Whole(): boolean;
begin
  return forall l: LinkId do linkUp[l] end & forall r: Router do rt[r].enabled end;
end;

-- Initial network: link 0 (routers 0 and 1) is down and epoch 0 holds the tree without it

startstate
begin
  budget := FaultBudget;
  strays := StrayBudget;
  for l: LinkId do
    linkUp[l] := l != 0;
    restorable[l] := l = 0;
  end;
  for r: Router do
    rt[r].enabled := true;
    rt[r].bank[0].state := Current;
    rt[r].bank[0].epoch := 0;
    rt[r].bank[0].content := 6;
    undefine rt[r].bank[0].same;
    rt[r].bank[1].state := Free;
    undefine rt[r].bank[1].epoch;
    undefine rt[r].bank[1].content;
    rt[r].bank[1].same := false;
    for d: Dir do
      undefine rt[r].out[d].bank;
      if Live(r, d) then
        rt[r].out[d].credit := CrFree;
      else
        rt[r].out[d].credit := CrDown;
      end;
    end;
    dead[r] := false;
  end;
  for p: Packet do
    undefine pk[p];
    pk[p].place := New;
  end;
  started := false;
  undefine fw;
  fw.phase := Idle;
  fw.cur := 0;
  fw.curTree := 6;
  fw.links := 6;
  fw.pending := false;
  fw.failed := false;
  for r: Router do
    fw.down[r] := false;
    fw.joining[r] := false;
    fw.valid[r][0] := true;
    fw.valid[r][1] := false;
    fw.watch[r] := false;
  end;
end;

-- Injection at the start, any source, one packet per destination

ruleset p: Packet; d: Router; s: Router do
  rule "inject"
    pk[p].place = New & s != d & forall q: Packet do pk[q].place = New | pk[q].dest != d end
  ==>
  begin
    pk[p].place := Adaptive;
    pk[p].at := s;
    pk[p].dest := d;
    started := forall q: Packet do pk[q].place != New end;
  end;
end;

-- Adaptive packets

ruleset p: Packet do
  rule "recovery without a current bank"
    started & pk[p].place = Adaptive & pk[p].at != pk[p].dest & !HasCurrent(pk[p].at)
  ==>
  begin
    Eject(p);
  end;

  rule "recovery to a dead destination"
    started & pk[p].place = Adaptive & pk[p].at != pk[p].dest & HasCurrent(pk[p].at)
    & dead[pk[p].dest]
  ==>
  begin
    Finish(p);
  end;

  rule "recovery finds no path"
    started & pk[p].place = Adaptive & pk[p].at != pk[p].dest & HasCurrent(pk[p].at)
    & !dead[pk[p].dest]
    & !exists d: Dir do
        Live(pk[p].at, d)
        & Legal(rt[pk[p].at].bank[CurrentBank(pk[p].at)].content, pk[p].at, pk[p].dest,
                Neighbour(pk[p].at, d), false)
      end
  ==>
  begin
    assert rt[pk[p].at].bank[CurrentBank(pk[p].at)].content != NoTree "recovery read a table of unknown contents";
    Eject(p);
  end;
end;

ruleset p: Packet; d: Dir do
  rule "adaptive delivered over a live link"
    started & pk[p].place = Adaptive & Neighbour(pk[p].at, d) = pk[p].dest & Live(pk[p].at, d)
  ==>
  begin
    Finish(p);
  end;

  rule "recovery"
    started & pk[p].place = Adaptive & pk[p].at != pk[p].dest & HasCurrent(pk[p].at)
    & !dead[pk[p].dest] & Live(pk[p].at, d)
    & Legal(rt[pk[p].at].bank[CurrentBank(pk[p].at)].content, pk[p].at, pk[p].dest,
            Neighbour(pk[p].at, d), false)
  ==>
  var
    r: Router;
    b: Bank;
  begin
    r := pk[p].at;
    b := CurrentBank(r);
    assert rt[r].bank[b].content != NoTree "recovery read a table of unknown contents";
    pk[p].place := Escape;
    pk[p].onLink := false;
    pk[p].recovered := true;
    pk[p].epoch := rt[r].bank[b].epoch;
    pk[p].tree := rt[r].bank[b].content;
    pk[p].phase := false;
    pk[p].bound := true;
    pk[p].bank := b;
    pk[p].routed := false;
    Bump(r, b);
    Route(p, d);
  end;
end;

-- Escape packets

ruleset p: Packet do
  rule "escape arrives"
    pk[p].place = Escape & pk[p].onLink
  ==>
  var
    r: Router;
  begin
    r := pk[p].at;
    pk[p].onLink := false;
    if HasEpoch(r, pk[p].epoch) then
      pk[p].bound := true;
      pk[p].bank := BankOfEpoch(r, pk[p].epoch);
      Bump(r, pk[p].bank);
    else
      pk[p].bound := false;
    end;
  end;

  rule "escape delivered"
    pk[p].place = Escape & !pk[p].onLink & !pk[p].routed & pk[p].at = pk[p].dest
  ==>
  begin
    Leave(p);
    Finish(p);
  end;

  rule "escape without a live bank ejected"
    pk[p].place = Escape & !pk[p].onLink & !pk[p].routed & pk[p].at != pk[p].dest & !pk[p].bound
  ==>
  begin
    Leave(p);
    Eject(p);
  end;

  rule "escape to a dead destination"
    pk[p].place = Escape & !pk[p].onLink & !pk[p].routed & pk[p].at != pk[p].dest & pk[p].bound
    & dead[pk[p].dest]
  ==>
  begin
    Leave(p);
    Finish(p);
  end;

  rule "escape finds no path"
    pk[p].place = Escape & !pk[p].onLink & !pk[p].routed & pk[p].at != pk[p].dest & pk[p].bound
    & !dead[pk[p].dest]
    & !exists d: Dir do
        Live(pk[p].at, d)
        & Legal(rt[pk[p].at].bank[pk[p].bank].content, pk[p].at, pk[p].dest,
                Neighbour(pk[p].at, d), pk[p].phase)
      end
  ==>
  begin
    assert rt[pk[p].at].bank[pk[p].bank].content = pk[p].tree "escape packet routed by other tables than its own";
    Leave(p);
    Eject(p);
  end;

  -- Escape timeout, only while the router has a loaded or draining bank
  rule "escape timeout ejected"
    pk[p].place = Escape & !pk[p].onLink & pk[p].routed & !pk[p].recovered
    & rt[pk[p].at].out[pk[p].nextDir].credit != CrFree & InChange(pk[p].at)
  ==>
  begin
    Leave(p);
    Eject(p);
  end;

  rule "escape sent"
    pk[p].place = Escape & !pk[p].onLink & pk[p].routed
    & rt[pk[p].at].out[pk[p].nextDir].credit = CrFree
  ==>
  begin
    Send(p, pk[p].nextDir);
  end;
end;

ruleset p: Packet; d: Dir do
  rule "escape routed"
    pk[p].place = Escape & !pk[p].onLink & !pk[p].routed & pk[p].at != pk[p].dest & pk[p].bound
    & !dead[pk[p].dest] & Live(pk[p].at, d)
    & Legal(rt[pk[p].at].bank[pk[p].bank].content, pk[p].at, pk[p].dest,
            Neighbour(pk[p].at, d), pk[p].phase)
  ==>
  var
    r: Router;
    b: Bank;
  begin
    r := pk[p].at;
    b := pk[p].bank;
    assert rt[r].bank[b].state != Free "escape packet routed by a free bank";
    assert rt[r].bank[b].epoch = pk[p].epoch "escape packet routed by a bank of another epoch";
    assert rt[r].bank[b].content = pk[p].tree "escape packet routed by other tables than its own";
    Route(p, d);
  end;
end;

-- Faults

ruleset l: LinkId do
  rule "link drops"
    started & budget > 0 & Whole()
  ==>
  begin
    budget := budget - 1;
    DropLink(l);
  end;

  rule "link comes back"
    started & !linkUp[l] & restorable[l] & rt[l].enabled & rt[(l + 1) % NumRouters].enabled
  ==>
  begin
    linkUp[l] := true;
    restorable[l] := false;
    RaiseCredit(l, 0);
    RaiseCredit((l + 1) % NumRouters, 1);
  end;
end;

-- A reset clears the event counter, which may then equal the firmware's first-pass copy (v false) or not
ruleset r: Router; v: boolean do
  rule "router reset"
    started & r != Root & budget > 0 & Whole() & (!v | fw.watch[r])
  ==>
  begin
    budget := budget - 1;
    for p: Packet do
      if (pk[p].place = Adaptive | pk[p].place = Escape) & pk[p].at = r then
        Finish(p);
      end;
    end;
    for d: Dir do
      if Live(r, d) then
        DropLink(LinkOf(r, d));
      end;
    end;
    rt[r].enabled := false;
    for b: Bank do
      rt[r].bank[b].state := Free;
      undefine rt[r].bank[b].epoch;
      undefine rt[r].bank[b].content;
      rt[r].bank[b].same := false;
    end;
    for d: Dir do
      rt[r].out[d].credit := CrDown;
      undefine rt[r].out[d].bank;
    end;
    if fw.watch[r] then
      fw.moved[r] := v;
    end;
  end;
end;

-- Firmware: fault reports, read together

function Unseen(): boolean;
begin
  return exists l: LinkId do InTree(fw.links, l) != linkUp[l] end
       | exists r: Router do !rt[r].enabled & !fw.down[r] end;
end;

rule "firmware reads the fault reports"
  Unseen()
==>
begin
  for l: LinkId do
    if InTree(fw.links, l) != linkUp[l] then
      if linkUp[l] then
        fw.links := fw.links + Bit(l);
      else
        fw.links := fw.links - Bit(l);
      end;
      fw.pending := true;
    end;
  end;
  for r: Router do
    if !rt[r].enabled & !fw.down[r] then
      MarkDown(r);
    end;
  end;
end;

-- Firmware: epoch change

-- Tables go into the free bank, as a diff where the shadow of that bank is trusted
procedure LoadAndArm(r: Router);
var
  b: Bank;
  good: boolean;
begin
  if rt[r].bank[0].state = Free then
    b := 0;
  elsif rt[r].bank[1].state = Free then
    b := 1;
  else
    error "no free bank to load";
  end;
  good := !fw.valid[r][b] | rt[r].bank[b].same;
  fw.valid[r][b] := true;
  if ArmOk(r, b, fw.next) then
    DoArm(r, b, fw.next);
    if good then
      rt[r].bank[b].content := fw.nextTree;
    else
      rt[r].bank[b].content := NoTree;
    end;
    undefine rt[r].bank[b].same;
  else
    assert !rt[r].enabled "arm refused at a router that was not reset";
    rt[r].bank[b].same := good;
    MarkDown(r);
  end;
end;

rule "firmware starts a change and arms every router"
  fw.phase = Idle & fw.pending & forall r: Router do !fw.joining[r] end
==>
begin
  fw.pending := false;
  fw.next := (fw.cur + 1) % NumEpochs;
  fw.nextTree := fw.links;
  for n: Router do
    dead[n] := Depth(fw.links, n) = NoDepth | fw.down[n];
  end;
  for r: Router do
    if !fw.down[r] then
      LoadAndArm(r);
    end;
  end;
  StartPhase(Committing);
end;

ruleset r: Router do
  rule "firmware commits"
    fw.phase = Committing & !fw.done[r]
  ==>
  begin
    if rt[r].enabled & HasLoaded(r) then
      DoCommit(r);
    elsif rt[r].enabled then
      assert HasEpoch(r, fw.next) & rt[r].bank[BankOfEpoch(r, fw.next)].state = Current
             "commit refused at a router that was not reset";
    else
      MarkDown(r);
    end;
    fw.done[r] := true;
  end;

  rule "firmware first pass read"
    fw.phase = FirstPass & !fw.done[r] & (AnyReadOrder | InTurn(r))
  ==>
  var
    b: Bank;
  begin
    if HasEpoch(r, fw.cur) then
      b := BankOfEpoch(r, fw.cur);
      fw.watch[r] := true;
      fw.oldBank[r] := b;
      fw.moved[r] := false;
      if Resident(r, b) != 0 then
        fw.failed := true;
      end;
    end;
    fw.done[r] := true;
  end;

  rule "firmware second pass read"
    fw.phase = SecondPass & !fw.done[r] & (AnyReadOrder | InTurn(r))
  ==>
  begin
    if fw.watch[r] then
      if rt[r].bank[fw.oldBank[r]].state != Draining | Resident(r, fw.oldBank[r]) != 0 | fw.moved[r] then
        fw.failed := true;
      end;
    end;
    fw.done[r] := true;
  end;
end;

-- Out of order: a retire before the drain check has passed
ruleset r: Router; b: Bank do
  rule "stray retire"
    strays > 0 & rt[r].bank[b].state = Draining
  ==>
  begin
    strays := strays - 1;
    if Resident(r, b) = 0 then
      rt[r].bank[b].state := Free;
      undefine rt[r].bank[b].epoch;
      undefine rt[r].bank[b].content;
      rt[r].bank[b].same := true;
    end;
  end;
end;

rule "firmware ends committing"
  fw.phase = Committing & AllDone()
==>
begin
  fw.failed := false;
  StartPhase(FirstPass);
end;

rule "firmware ends first pass"
  fw.phase = FirstPass & AllDone()
==>
begin
  StartPhase(SecondPass);
end;

rule "firmware ends second pass"
  fw.phase = SecondPass & AllDone()
==>
begin
  if fw.failed then
    fw.failed := false;
    StopWatching();
    StartPhase(FirstPass);
  else
    assert !OldEpochLeft() "drain check passed with a packet of the old epoch in the network";
    StopWatching();
    StartPhase(Retiring);
  end;
end;

-- Retires in any order are alike once the drain check has passed
rule "firmware retires everywhere"
  fw.phase = Retiring
==>
var
  b: Bank;
begin
  for r: Router do
    if !fw.down[r] & HasEpoch(r, fw.cur) then
      b := BankOfEpoch(r, fw.cur);
      assert rt[r].bank[b].state = Draining "old epoch bank is not draining at retire";
      assert Resident(r, b) = 0 "retire refused after the drain check passed";
      rt[r].bank[b].state := Free;
      undefine rt[r].bank[b].epoch;
      undefine rt[r].bank[b].content;
      rt[r].bank[b].same := true;
    end;
  end;
  fw.cur := fw.next;
  fw.curTree := fw.nextTree;
  undefine fw.next;
  undefine fw.nextTree;
  fw.phase := Idle;
  for r: Router do
    undefine fw.done[r];
  end;
end;

-- Firmware: rejoin of a reset router, between changes

ruleset r: Router do
  rule "firmware loads and enables a reset router"
    fw.phase = Idle & fw.down[r] & !fw.joining[r] & !rt[r].enabled
  ==>
  begin
    assert rt[r].bank[0].state = Free & rt[r].bank[1].state = Free "a reset router holds a live bank";
    rt[r].bank[0].same := true;
    fw.valid[r][0] := true;
    rt[r].enabled := true;
    fw.joining[r] := true;
  end;

  rule "firmware arms and commits a rejoined router"
    fw.phase = Idle & fw.joining[r]
  ==>
  begin
    if ArmOk(r, 0, fw.cur) then
      DoArm(r, 0, fw.cur);
      rt[r].bank[0].content := fw.curTree;
      undefine rt[r].bank[0].same;
      DoCommit(r);
      fw.down[r] := false;
    else
      assert !rt[r].enabled "arm refused at a router that was not reset";
      MarkDown(r);
    end;
    fw.joining[r] := false;
  end;
end;

rule "quiet"
  Quiet()
==>
begin
end;

-- Properties

invariant "live banks hold the tables of their epoch"
  forall r: Router do forall b: Bank do
    (rt[r].enabled & rt[r].bank[b].state != Free)
    -> (rt[r].bank[b].epoch = fw.cur & rt[r].bank[b].content = fw.curTree
        | fw.phase != Idle & rt[r].bank[b].epoch = fw.next & rt[r].bank[b].content = fw.nextTree)
  end end;

invariant "live banks have distinct epochs"
  forall r: Router do
    !(rt[r].bank[0].state != Free & rt[r].bank[1].state != Free
      & rt[r].bank[0].epoch = rt[r].bank[1].epoch)
  end;

invariant "bound banks are live"
  forall p: Packet do
    (pk[p].place = Escape & !pk[p].onLink & pk[p].bound)
    -> rt[pk[p].at].bank[pk[p].bank].state != Free
       & rt[pk[p].at].bank[pk[p].bank].epoch = pk[p].epoch
  end;

invariant "credits agree with the slots"
  forall r: Router do forall d: Dir do
    (Live(r, d) = (rt[r].out[d].credit != CrDown))
    & (Live(r, d)
       -> (rt[r].out[d].credit = CrHeld | rt[r].out[d].credit = CrOwed)
          = SlotBusy(Neighbour(r, d), 1 - d))
  end end;

liveness "every packet finishes and every change ends"
  Quiet();
