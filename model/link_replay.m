-- Link replay at message level: data from end A to end B, acknowledgments, NAKs and credits back

const
  Credits: 2;
  SeqSpace: 4;
  NakMax: 1;
  ReplayLimit: 1;
  DropBudget: 1;
  ForwardDepth: 1;
  BackDepth: 1;
  CheckLiveness: true;
  Half: SeqSpace / 2;
  A: 0;
  B: 1;

type
  Seq: 0..SeqSpace-1;
  Slot: 0..Half-1;
  Payload: 0..2*SeqSpace-1;
  CreditCount: 0..Credits;
  NakCount: 1..NakMax;
  ForwardCount: 0..ForwardDepth;
  ForwardPlace: 0..ForwardDepth-1;
  BackCount: 0..BackDepth;
  BackPlace: 0..BackDepth-1;
  Side: 0..1;

  LinkState: enum {Down, Active, Retrain};
  EndRec: record
    state: LinkState;
    config: boolean;   -- partner's config set seen in this training or retrain
  end;

  -- Link flit from A: data carries the router flit, idle carries only tx_send
  ForwardFlit: record
    data: boolean;
    seq: Seq;
    payload: Payload;
  end;

  -- Link flit from B: B sends no data, so only its ack, NAK and credit fields matter
  BackFlit: record
    ack: Seq;
    nak: boolean;
    nakFirst: Seq;
    nakCount: NakCount;
    credit: CreditCount;
  end;

  TxRec: record
    ack: Seq;
    send: Seq;
    next: Seq;
    used: array [Slot] of boolean;
    buf: array [Slot] of Payload;
    mark: array [Slot] of boolean;
    timer: 0..ReplayLimit;
    creditSeen: CreditCount;
    partnerExpect: Seq;
  end;

  RxRec: record
    expect: Seq;
    top: Seq;
    deliver: Seq;
    present: array [Slot] of boolean;
    hold: array [Slot] of Payload;
    nak: boolean;
    nakFirst: Seq;
    nakCount: NakCount;
    credit: CreditCount;
  end;

var
  link: array [Side] of EndRec;
  tx: TxRec;
  rx: RxRec;

  -- Router A sends, router B receives; payloads count modulo twice the sequence space
  sendCredits: CreditCount;
  sendPayload: Payload;
  recvHeld: CreditCount;
  recvExpect: Payload;

  fwd: array [ForwardPlace] of ForwardFlit;
  fwdCount: ForwardCount;
  back: array [BackPlace] of BackFlit;
  backCount: BackCount;

  budget: 0..DropBudget;

-- Sequence arithmetic

function Dist(lo: Seq; hi: Seq): Seq;
begin
  return (hi + SeqSpace - lo) % SeqSpace;
end;

function Succ(s: Seq): Seq;
begin
  return (s + 1) % SeqSpace;
end;

function Min(a: Seq; b: Seq): Seq;
begin
  if a < b then
    return a;
  end;
  return b;
end;

function LinkUp(e: Side): boolean;
begin
  return link[e].state = Active | link[e].state = Retrain;
end;

function IncomingEmpty(e: Side): boolean;
begin
  if e = A then
    return backCount = 0;
  end;
  return fwdCount = 0;
end;

-- Channels

procedure PushForward(data: boolean; s: Seq; p: Payload);
begin
  fwd[fwdCount].data := data;
  fwd[fwdCount].seq := s;
  if data then
    fwd[fwdCount].payload := p;
  end;
  fwdCount := fwdCount + 1;
end;

procedure PopForward();
begin
  for k: ForwardPlace do
    if k + 1 < fwdCount then
      fwd[k] := fwd[k + 1];
    end;
  end;
  fwdCount := fwdCount - 1;
  undefine fwd[fwdCount];
end;

procedure PopBack();
begin
  for k: BackPlace do
    if k + 1 < backCount then
      back[k] := back[k + 1];
    end;
  end;
  backCount := backCount - 1;
  undefine back[backCount];
end;

-- link_reset of one end

procedure ResetTx();
begin
  tx.ack := 0;
  tx.send := 0;
  tx.next := 0;
  for k: Slot do
    tx.used[k] := false;
    undefine tx.buf[k];
    tx.mark[k] := false;
  end;
  tx.timer := 0;
  tx.creditSeen := 0;
  undefine tx.partnerExpect;
  sendCredits := 0;
  sendPayload := 0;
end;

procedure ResetRx();
begin
  rx.expect := 0;
  rx.top := 0;
  rx.deliver := 0;
  for k: Slot do
    rx.present[k] := false;
    undefine rx.hold[k];
  end;
  rx.nak := false;
  undefine rx.nakFirst;
  undefine rx.nakCount;
  rx.credit := 0;
  recvExpect := 0;
end;

-- A partner still in training sees our down sets or new test sets and starts
-- its config phase again
procedure GoDown(e: Side);
begin
  link[e].state := Down;
  link[e].config := false;
  if link[1 - e].state = Down then
    link[1 - e].config := false;
  end;
  if e = A then
    ResetTx();
  else
    ResetRx();
  end;
end;

-- Transmitter

procedure Free(s: Seq);
begin
  assert tx.used[s % Half] "freeing an empty replay slot";
  tx.used[s % Half] := false;
  undefine tx.buf[s % Half];
  tx.mark[s % Half] := false;
end;

-- An ack beyond tx_send comes after a resume from an expect that the partner
-- reported before it took more flits. It must be taken, because the credits in
-- the same flit already return those flits to the router.
procedure TakeAck(a: Seq);
begin
  assert Dist(tx.ack, a) <= Dist(tx.ack, tx.next) "ack outside [tx_ack, tx_next]";
  if a != tx.ack then
    if Dist(tx.ack, a) > Dist(tx.ack, tx.send) then
      tx.send := a;
    end;
    while tx.ack != a do
      Free(tx.ack);
      tx.ack := Succ(tx.ack);
    end;
    tx.timer := 0;
  end;
end;

procedure TakeNak(first: Seq; count: NakCount);
var
  s: Seq;
begin
  for k: 0..NakMax-1 do
    if k < count then
      s := (first + k) % SeqSpace;
      if Dist(tx.ack, s) < Dist(tx.ack, tx.send) then
        tx.mark[s % Half] := true;
      end;
    end;
  end;
end;

procedure TakeCredit(count: CreditCount);
var
  paid: CreditCount;
begin
  paid := (count + Credits + 1 - tx.creditSeen) % (Credits + 1);
  assert sendCredits + paid <= Credits "credit paid twice";
  sendCredits := sendCredits + paid;
  tx.creditSeen := count;
end;

-- Partner's expect from its config sets
procedure Resume(e: Seq);
begin
  assert Dist(tx.ack, e) <= Dist(tx.ack, tx.next) "partner expect outside [tx_ack, tx_next]";
  while tx.ack != e do
    Free(tx.ack);
    tx.ack := Succ(tx.ack);
  end;
  tx.send := e;
  for k: Slot do
    tx.mark[k] := false;
  end;
  tx.timer := 0;
end;

function Marked(): boolean;
begin
  return exists k: Slot do tx.mark[k] end;
end;

function OldestMarked(): Seq;
var
  s: Seq;
begin
  s := tx.ack;
  while !tx.mark[s % Half] do
    s := Succ(s);
  end;
  return s;
end;

procedure SendStored(s: Seq);
begin
  assert Dist(tx.ack, s) < Dist(tx.ack, tx.next) & tx.used[s % Half] "replay of a freed entry";
  PushForward(true, s, tx.buf[s % Half]);
end;

-- Receiver

procedure RequestNak(first: Seq; count: Seq);
begin
  rx.nak := true;
  rx.nakFirst := first;
  rx.nakCount := Min(count, NakMax);
end;

procedure Advance();
begin
  while rx.expect != rx.top & rx.present[rx.expect % Half] do
    rx.expect := Succ(rx.expect);
  end;
end;

procedure TakeData(s: Seq; p: Payload);
begin
  if Dist(rx.expect, s) >= Half | rx.present[s % Half] then
    return;
  end;
  rx.present[s % Half] := true;
  rx.hold[s % Half] := p;
  if Dist(rx.top, s) < Half then
    if s != rx.top then
      RequestNak(rx.top, Dist(rx.top, s));
    end;
    rx.top := Succ(s);
  end;
  Advance();
end;

procedure TakeIdle(n: Seq);
begin
  if Dist(rx.top, n) >= 1 & Dist(rx.top, n) < Half then
    RequestNak(rx.top, Dist(rx.top, n));
    rx.top := n;
  end;
end;

-- Initial state: both ends down after reset, channels empty

startstate
begin
  for e: Side do
    link[e].state := Down;
    link[e].config := false;
  end;
  ResetTx();
  ResetRx();
  recvHeld := 0;
  fwdCount := 0;
  backCount := 0;
  for k: ForwardPlace do
    undefine fwd[k];
  end;
  for k: BackPlace do
    undefine back[k];
  end;
  budget := DropBudget;
end;

-- Router A

rule "router A sends a flit"
  LinkUp(A) & sendCredits > 0
==>
begin
  assert !tx.used[tx.next % Half] "replay buffer slot overwritten";
  tx.used[tx.next % Half] := true;
  tx.buf[tx.next % Half] := sendPayload;
  tx.next := Succ(tx.next);
  sendCredits := sendCredits - 1;
  sendPayload := (sendPayload + 1) % (2 * SeqSpace);
end;

-- Transmitter A, one link flit per rule

rule "A sends a link flit"
  link[A].state = Active & fwdCount < ForwardDepth
==>
var
  s: Seq;
begin
  if Marked() then
    s := OldestMarked();
    SendStored(s);
    tx.mark[s % Half] := false;
  elsif tx.send != tx.next then
    SendStored(tx.send);
    tx.send := Succ(tx.send);
  else
    PushForward(false, tx.send, 0);
  end;
end;

rule "replay timer expires"
  link[A].state = Active & tx.ack != tx.send
==>
begin
  if tx.timer < ReplayLimit then
    tx.mark[tx.ack % Half] := true;
    tx.timer := tx.timer + 1;
  else
    tx.timer := 0;
    link[A].state := Retrain;
    link[A].config := false;
  end;
end;

-- Channel A to B

rule "flit to B fails its CRC"
  fwdCount > 0
==>
begin
  PopForward();
end;

rule "flit reaches B"
  fwdCount > 0
==>
begin
  if link[B].state = Active then
    if fwd[0].data then
      TakeData(fwd[0].seq, fwd[0].payload);
    else
      TakeIdle(fwd[0].seq);
    end;
  end;
  PopForward();
end;

-- Receiver B

rule "B passes a flit to its router"
  LinkUp(B) & rx.deliver != rx.expect
==>
begin
  assert rx.present[rx.deliver % Half] "hold slot below rx_expect is empty";
  assert recvHeld < Credits "router input buffer overflow";
  assert rx.hold[rx.deliver % Half] = recvExpect "router gets a flit out of order or twice";
  recvHeld := recvHeld + 1;
  recvExpect := (recvExpect + 1) % (2 * SeqSpace);
  rx.present[rx.deliver % Half] := false;
  undefine rx.hold[rx.deliver % Half];
  rx.deliver := Succ(rx.deliver);
end;

rule "NAK repeat"
  link[B].state = Active & rx.expect != rx.top
==>
var
  s: Seq;
begin
  s := Succ(rx.expect);
  while s != rx.top & !rx.present[s % Half] do
    s := Succ(s);
  end;
  RequestNak(rx.expect, Dist(rx.expect, s));
end;

-- A credit pulse counts only while link_up is high. Slots freed while it is low
-- are advertised at the next rise.
rule "router B frees a slot"
  recvHeld > 0
==>
begin
  recvHeld := recvHeld - 1;
  if LinkUp(B) then
    rx.credit := (rx.credit + 1) % (Credits + 1);
  end;
end;

rule "B sends a link flit"
  link[B].state = Active & backCount < BackDepth
==>
begin
  back[backCount].ack := rx.expect;
  back[backCount].nak := rx.nak;
  if rx.nak then
    back[backCount].nakFirst := rx.nakFirst;
    back[backCount].nakCount := rx.nakCount;
  end;
  back[backCount].credit := rx.credit;
  backCount := backCount + 1;
  rx.nak := false;
  undefine rx.nakFirst;
  undefine rx.nakCount;
end;

-- Channel B to A

rule "flit to A fails its CRC"
  backCount > 0
==>
begin
  PopBack();
end;

rule "flit reaches A"
  backCount > 0
==>
begin
  if link[A].state = Active then
    TakeAck(back[0].ack);
    if back[0].nak then
      TakeNak(back[0].nakFirst, back[0].nakCount);
    end;
    TakeCredit(back[0].credit);
  end;
  PopBack();
end;

-- Link states. Training sets follow every link flit an end sent before, so an
-- end sees the partner's config sets only once its incoming channel is empty.

ruleset e: Side do
  rule "retrain starts"
    link[e].state = Active
  ==>
  begin
    link[e].state := Retrain;
    link[e].config := false;
  end;

  rule "config set from the partner"
    (link[e].state = Down | link[e].state = Retrain)
    & link[1 - e].state = link[e].state
    & !link[e].config & IncomingEmpty(e)
  ==>
  begin
    link[e].config := true;
    if e = A then
      tx.partnerExpect := rx.expect;
    end;
  end;

  rule "enters Active"
    (link[e].state = Down | link[e].state = Retrain)
    & link[e].config & link[1 - e].config
    & (link[1 - e].state = link[e].state | link[1 - e].state = Active)
  ==>
  begin
    if link[e].state = Retrain then
      if e = A then
        Resume(tx.partnerExpect);
      end;
    else
      if e = A then
        assert tx.ack = 0 & tx.next = 0 "first training with replay state";
        Resume(0);
      else
        -- The router advertises its free slots after the rise
        rx.credit := (rx.credit + Credits - recvHeld) % (Credits + 1);
      end;
    end;
    link[e].state := Active;
    if e = A then
      undefine tx.partnerExpect;
    end;
  end;

  rule "drop or reset of one end"
    budget > 0 & (link[e].state != Down | link[e].config)
  ==>
  begin
    budget := budget - 1;
    GoDown(e);
  end;

  -- Training sets with the retrain bit clear, down sets, or every lane silent
  rule "partner is down"
    LinkUp(e) & link[1 - e].state = Down
    & (link[e].state = Retrain | !link[1 - e].config)
  ==>
  begin
    GoDown(e);
  end;
end;

-- Properties

invariant "transmit numbers in window order"
  Dist(tx.ack, tx.send) <= Dist(tx.ack, tx.next);

invariant "window bound"
  Dist(tx.ack, tx.next) <= Credits
  & forall k: Slot do tx.used[k] = (Dist(tx.ack, k) % Half < Dist(tx.ack, tx.next)) end;

invariant "receive numbers in order"
  Dist(rx.deliver, rx.expect) <= Dist(rx.deliver, rx.top)
  & Dist(rx.deliver, rx.top) <= Credits;

-- Runs too large for the liveness pass switch it off and keep the deadlock check
liveness "every flit is delivered and every credit returns"
  !CheckLiveness
  | (link[A].state = Active & link[B].state = Active
     & sendCredits = Credits & tx.ack = tx.next);
