-- Config phase of a training or retrain, one "cycle" rule per clock, sets lost on the way

const
  Latency: 2;
  FlagCount: 4;
  LossBudget: 1;
  SkewLimit: 2;
  A: 0;
  B: 1;

type
  Side: 0..1;
  Stage: 0..Latency-1;
  Phase: enum {Test, Config, Active};
  -- What an end puts on its lanes in one cycle
  Word: enum {TestSet, ConfigSet, FlagSet, LinkFlit};

  EndRec: record
    phase: Phase;
    flag: boolean;          -- a good config set from the partner seen in this phase
    partnerFlag: boolean;   -- a good config set with the flag seen
    flagsSent: 0..FlagCount;
  end;

var
  side: array [Side] of EndRec;
  -- line[e][0] is sent by e this cycle, line[e][Latency-1] arrives at the partner next
  line: array [Side] of array [Stage] of Word;
  losses: 0..LossBudget;
  skew: 0..SkewLimit;   -- cycles since the first end entered Active
  firstActive: boolean;

function Sending(e: Side): Word;
begin
  switch side[e].phase
  case Test:
    return TestSet;
  case Config:
    if side[e].flag then
      return FlagSet;
    end;
    return ConfigSet;
  else
    return LinkFlit;
  end;
end;

function ReadyForActive(e: Side): boolean;
begin
  return side[e].phase = Config & side[e].partnerFlag & side[e].flagsSent = FlagCount;
end;

startstate
begin
  for e: Side do
    side[e].phase := Test;
    side[e].flag := false;
    side[e].partnerFlag := false;
    side[e].flagsSent := 0;
    for k: Stage do
      line[e][k] := TestSet;
    end;
  end;
  losses := LossBudget;
  skew := 0;
  firstActive := false;
end;

-- One clock. Each end in the test phase may finish it, and each arriving word
-- may fail its check, within the loss budget.

ruleset startA: boolean; startB: boolean; lossA: boolean; lossB: boolean do
  rule "cycle"
    (!startA | side[A].phase = Test) & (!startB | side[B].phase = Test)
    & (!lossA & !lossB | (lossA != lossB & losses > 0))
  ==>
  var
    arriving: array [Side] of Word;
    lost: array [Side] of boolean;
  begin
    lost[A] := lossA;
    lost[B] := lossB;
    if lossA | lossB then
      losses := losses - 1;
    end;

    -- Send from the registered state, count own flagged sets
    for e: Side do
      arriving[1 - e] := line[e][Latency - 1];
      for k: Stage do
        if Latency - 1 - k > 0 then
          line[e][Latency - 1 - k] := line[e][Latency - 2 - k];
        end;
      end;
      line[e][0] := Sending(e);
      if line[e][0] = FlagSet & side[e].flagsSent < FlagCount then
        side[e].flagsSent := side[e].flagsSent + 1;
      end;
    end;

    -- Receive
    for e: Side do
      if side[e].phase = Config & !lost[e] then
        if arriving[e] = ConfigSet | arriving[e] = FlagSet then
          side[e].flag := true;
        end;
        if arriving[e] = FlagSet then
          side[e].partnerFlag := true;
        end;
      end;
    end;

    -- Active after the partner's flag and FlagCount own flagged sets
    if firstActive then
      skew := skew + 1;
    end;
    for e: Side do
      if ReadyForActive(e) then
        side[e].phase := Active;
      end;
    end;
    if side[A].phase = Active & side[B].phase = Active then
      firstActive := false;
      skew := 0;
    elsif side[A].phase = Active | side[B].phase = Active then
      firstActive := true;
    end;

    -- Leave the test phase
    if startA then
      side[A].phase := Config;
    end;
    if startB then
      side[B].phase := Config;
    end;
  end;
end;

-- Properties

invariant "our flag reaches the partner"
  forall e: Side do
    (side[e].phase = Active & side[1 - e].phase != Active)
    -> side[1 - e].partnerFlag | exists k: Stage do line[e][k] = FlagSet end
  end;

invariant "link_up skew"
  !firstActive | skew < SkewLimit;

liveness "both ends active"
  side[A].phase = Active & side[B].phase = Active;
