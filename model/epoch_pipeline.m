-- Table epochs through one router's pipeline, one "clock" firing per cycle

const
  NumEpochs: 2;
  NoArrival: NumEpochs;
  Behind: 1;
  Recovery: 3;

type
  Bank: 0..1;
  Epoch: 0..NumEpochs-1;
  Port: 0..1;
  -- Slot 0 and 1: escape queue of port 0, slot 1 behind slot 0. Slot 2: escape
  -- queue of port 1. Slot 3: an adaptive head of port 1 taken for recovery.
  Slot: 0..3;
  Count: 0..4;
  ArrivalValue: 0..NumEpochs;

  BankState: enum {Free, Loaded, Current, Draining};
  BankRec: record
    state: BankState;
    epoch: Epoch;
  end;

  -- Fresh: header registered in the cycle before (escape) or recover_i seen (recovery)
  Stage: enum {Empty, Fresh, Waiting, Looking, Routed, Sent};
  Entry: record
    stage: Stage;
    epoch: Epoch;
    bound: boolean;
    bank: Bank;
    eject: boolean;
    routeBank: Bank;
    routeEpoch: Epoch;
  end;

  Command: enum {CmdNone, CmdArm, CmdCommit, CmdRetire};
  Step: enum {PickTraffic, Clock};

var
  bank: array [Bank] of BankRec;
  resident: array [Bank] of Count;
  awaiting: array [Bank] of 0..1;
  slot: array [Slot] of Entry;
  credit: 0..1;

  step: Step;
  arrival: array [Port] of ArrivalValue;
  recover: boolean;
  creditBack: boolean;

-- Registered bank state

function Live(b: Bank): boolean;
begin
  return bank[b].state != Free;
end;

function Matches(b: Bank; e: Epoch): boolean;
begin
  return bank[b].state != Free & bank[b].epoch = e;
end;

function HasMatch(e: Epoch): boolean;
begin
  return Matches(0, e) | Matches(1, e);
end;

function MatchBank(e: Epoch): Bank;
begin
  if Matches(0, e) then
    return 0;
  end;
  return 1;
end;

function HasCurrent(): boolean;
begin
  return bank[0].state = Current | bank[1].state = Current;
end;

function CurrentBank(): Bank;
begin
  if bank[0].state = Current then
    return 0;
  end;
  return 1;
end;

-- Lookup requests of the cycle

-- An escape head is bound in the cycle after its write, to the bank its epoch matches then
function Bound(s: Slot): boolean;
begin
  if slot[s].stage = Fresh & s != Recovery then
    return HasMatch(slot[s].epoch);
  end;
  return slot[s].bound;
end;

function BoundBank(s: Slot): Bank;
begin
  if slot[s].stage = Fresh & s != Recovery then
    return MatchBank(slot[s].epoch);
  end;
  return slot[s].bank;
end;

function Unrouted(s: Slot): boolean;
begin
  return slot[s].stage = Fresh | slot[s].stage = Waiting;
end;

-- One head per port per cycle, the oldest unrouted one
function Asking(s: Slot): boolean;
begin
  if s = Behind then
    return Unrouted(Behind) & !Unrouted(0);
  end;
  return Unrouted(s);
end;

-- Escape lookups read the bound bank, recovery lookups the current bank
function NeedsBank(s: Slot): boolean;
begin
  if s = Recovery then
    return HasCurrent();
  end;
  return Bound(s);
end;

function Target(s: Slot): Bank;
begin
  if s = Recovery then
    return CurrentBank();
  end;
  return BoundBank(s);
end;

function Requests(s: Slot; b: Bank): boolean;
begin
  return Asking(s) & NeedsBank(s) & Target(s) = b;
end;

function WantsNetwork(s: Slot): boolean;
begin
  return s != Behind & slot[s].stage = Routed & !slot[s].eject & credit = 1;
end;

function WantsLocal(s: Slot): boolean;
begin
  return s != Behind & slot[s].stage = Routed & slot[s].eject;
end;

function BoundCount(b: Bank): Count;
var
  n: Count;
begin
  n := 0;
  for s: Slot do
    if slot[s].stage != Empty & slot[s].stage != Fresh & slot[s].bound & slot[s].bank = b then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Round-robin position: the first requester at or after it wins each arbiter
function Wins(s: Slot; first: Slot; asking: array [Slot] of boolean): boolean;
var
  t: Slot;
begin
  if !asking[s] then
    return false;
  end;
  t := first;
  while t != s do
    if asking[t] then
      return false;
    end;
    t := (t + 1) % 4;
  end;
  return true;
end;

function Contention(): boolean;
var
  n: Count;
begin
  for b: Bank do
    n := 0;
    for s: Slot do
      if Requests(s, b) then
        n := n + 1;
      end;
    end;
    if n > 1 then
      return true;
    end;
  end;
  n := 0;
  for s: Slot do
    if WantsNetwork(s) then
      n := n + 1;
    end;
  end;
  if n > 1 then
    return true;
  end;
  n := 0;
  for s: Slot do
    if WantsLocal(s) then
      n := n + 1;
    end;
  end;
  return n > 1;
end;

-- Traffic of the next cycle

ruleset a0: ArrivalValue; a1: ArrivalValue; rec: boolean; back: boolean do
  rule "traffic"
    step = PickTraffic
    & (a0 = NoArrival | slot[Behind].stage = Empty)
    & (a1 = NoArrival | slot[2].stage = Empty)
    & (!rec | slot[Recovery].stage = Empty)
    & (!back | awaiting[0] = 1 | awaiting[1] = 1)
  ==>
  begin
    arrival[0] := a0;
    arrival[1] := a1;
    recover := rec;
    creditBack := back;
    step := Clock;
  end;
end;

-- One clock cycle, with a bank command landing in it

ruleset c: Command; cb: Bank; ce: Epoch; first: Slot do
  rule "clock"
    step = Clock
    & (c = CmdArm | c = CmdRetire | cb = 0) & (c = CmdArm | ce = 0)
    & (first = 0 | Contention())
  ==>
  var
    next: array [Slot] of Entry;
    bankAsking: array [Bank] of array [Slot] of boolean;
    netAsking: array [Slot] of boolean;
    localAsking: array [Slot] of boolean;
    increment: array [Bank] of Count;
    decrement: array [Bank] of Count;
    sent: boolean;
    sentBank: Bank;
    taken: boolean;
    granted: boolean;
    b: Bank;
    other: Bank;
  begin
    for x: Bank do
      increment[x] := 0;
      decrement[x] := 0;
    end;
    sent := false;
    taken := false;
    undefine sentBank;
    for s: Slot do
      for x: Bank do
        bankAsking[x][s] := Requests(s, x);
      end;
      netAsking[s] := WantsNetwork(s);
      localAsking[s] := WantsLocal(s);
    end;

    for s: Slot do
      next[s] := slot[s];
      switch slot[s].stage
      case Empty:
        if s = Recovery & recover then
          next[s].stage := Fresh;
          next[s].bound := false;
        end;

      case Fresh, Waiting:
        -- Bind an escape head and count it in its bank
        if slot[s].stage = Fresh & s != Recovery then
          next[s].bound := Bound(s);
          if Bound(s) then
            next[s].bank := BoundBank(s);
            increment[BoundBank(s)] := increment[BoundBank(s)] + 1;
          end;
        end;
        next[s].stage := Waiting;

        -- Lookup grant, or an ejection answered without a RAM read
        if Asking(s) then
          if !NeedsBank(s) then
            next[s].stage := Looking;
            next[s].eject := true;
          else
            b := Target(s);
            granted := Wins(s, first, bankAsking[b]);
            if granted then
              assert Live(b) "lookup granted to a free bank";
              if s = Recovery then
                assert bank[b].state = Current "recovery read a bank that is not current";
                next[s].bound := true;
                next[s].bank := b;
                increment[b] := increment[b] + 1;
              else
                assert Bound(s) & BoundBank(s) = b "escape head read a bank it is not counted in";
                assert bank[b].epoch = slot[s].epoch "escape head read a bank of another epoch";
              end;
              next[s].stage := Looking;
              next[s].eject := false;
              next[s].routeBank := b;
              next[s].routeEpoch := bank[b].epoch;
            end;
          end;
        end;

      case Looking:
        next[s].stage := Routed;

      case Routed:
        if Wins(s, first, localAsking) | Wins(s, first, netAsking) then
          next[s].stage := Sent;
          taken := taken | !slot[s].eject;
        end;

      case Sent:
        -- Head leaves: stamp from the stored route, count moves to the output
        if slot[s].bound then
          assert Live(slot[s].bank) "packet left by a bank that was retired under it";
          decrement[slot[s].bank] := decrement[slot[s].bank] + 1;
        end;
        if !slot[s].eject then
          assert slot[s].bound & slot[s].routeBank = slot[s].bank
                 "head sent by a route from a bank it is not counted in";
          assert bank[slot[s].routeBank].epoch = slot[s].routeEpoch
                 "head stamped with an epoch other than its bank's";
          if s != Recovery then
            assert slot[s].routeEpoch = slot[s].epoch "escape head stamped with another epoch";
          end;
          sent := true;
          sentBank := slot[s].routeBank;
        end;
        undefine next[s];
        next[s].stage := Empty;
      end;
    end;

    -- Port 0 queue moves up, then the arrivals are written
    if next[0].stage = Empty & next[Behind].stage != Empty then
      next[0] := next[Behind];
      undefine next[Behind];
      next[Behind].stage := Empty;
    end;
    if arrival[0] != NoArrival then
      if next[0].stage = Empty then
        next[0].stage := Fresh;
        next[0].epoch := arrival[0];
      else
        next[Behind].stage := Fresh;
        next[Behind].epoch := arrival[0];
      end;
    end;
    if arrival[1] != NoArrival then
      next[2].stage := Fresh;
      next[2].epoch := arrival[1];
    end;

    -- Bank command, on registered state and this cycle's increments
    switch c
    case CmdArm:
      other := 1 - cb;
      if bank[cb].state = Free & (bank[other].state = Free | bank[other].epoch != ce) then
        bank[cb].state := Loaded;
        bank[cb].epoch := ce;
      end;
    case CmdCommit:
      if bank[0].state = Loaded | bank[1].state = Loaded then
        assert !(bank[0].state = Loaded & bank[1].state = Loaded) "commit with two loaded banks";
        for x: Bank do
          if bank[x].state = Current then
            bank[x].state := Draining;
          elsif bank[x].state = Loaded then
            bank[x].state := Current;
          end;
        end;
      end;
    case CmdRetire:
      if bank[cb].state = Draining & resident[cb] = 0 & awaiting[cb] = 0 & increment[cb] = 0 then
        bank[cb].state := Free;
        undefine bank[cb].epoch;
      end;
    else
    end;

    -- Counters and credit
    for x: Bank do
      resident[x] := resident[x] + increment[x] - decrement[x];
      if creditBack & awaiting[x] = 1 then
        awaiting[x] := 0;
        credit := 1;
      end;
    end;
    if taken then
      credit := 0;
    end;
    if sent then
      awaiting[sentBank] := 1;
    end;

    slot := next;
    step := PickTraffic;
    for p: Port do
      arrival[p] := NoArrival;
    end;
    recover := false;
    creditBack := false;
  end;
end;

startstate
begin
  bank[0].state := Current;
  bank[0].epoch := 0;
  bank[1].state := Free;
  undefine bank[1].epoch;
  for b: Bank do
    resident[b] := 0;
    awaiting[b] := 0;
  end;
  for s: Slot do
    undefine slot[s];
    slot[s].stage := Empty;
  end;
  credit := 1;
  step := PickTraffic;
  for p: Port do
    arrival[p] := NoArrival;
  end;
  recover := false;
  creditBack := false;
end;

-- Properties

invariant "resident counts match the packets bound to each bank"
  forall b: Bank do resident[b] = BoundCount(b) end;

invariant "bound packets hold a live bank of their epoch"
  forall s: Slot do
    (slot[s].stage != Empty & slot[s].stage != Fresh & slot[s].bound)
    -> Live(slot[s].bank) & (s = Recovery | bank[slot[s].bank].epoch = slot[s].epoch)
  end;

invariant "live banks have distinct epochs"
  !(Live(0) & Live(1) & bank[0].epoch = bank[1].epoch);

invariant "port 0 queue has no gap"
  slot[Behind].stage = Empty | slot[0].stage != Empty;

liveness "the router drains"
  step = PickTraffic & forall s: Slot do slot[s].stage = Empty end;
