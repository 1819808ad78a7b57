-- PFC messages between two link partners
-- rumur options: --threads 2 --deadlock-detection stuck

-- Partner A is the switch port that generates PFC frames (its lossless
-- buffer takes the data), partner B is the peer that obeys them. The other
-- direction is left out because it shares only the transmitters, whose
-- mid-frame delay is modelled on both sides. Time moves in ticks of one
-- quantum at the high speed, and at the low speed a quantum passes every
-- second tick, as with the fractional accumulator. Sizes are in quanta
-- (64 bytes) and scaled down, so 3 quanta stand for the 9,216 B frame and
-- 12 quanta for a pause time of 1,000.

const
  NumPrios: 2;
  PauseTime: 12;
  RefreshSetting: 11;
  MaxFrame: 3;
  PfcFrame: 1;
  LinkDelay: 2;
  LinkSlots: 3;

  -- 1 requests each refresh one maximum frame and one PFC frame ahead of
  -- expiry, 0 uses the refresh setting alone
  UseMargin: 1;
  -- 1 takes the frame contents when the frame starts, 0 when it is requested
  TakeAtStart: 1;

  RefreshMargin: MaxFrame + PfcFrame;
  RefreshLimited: (RefreshSetting < PauseTime - RefreshMargin) ? RefreshSetting : PauseTime - RefreshMargin;
  RefreshTime: (UseMargin = 1) ? RefreshLimited : RefreshSetting;

  -- Headroom budget: our frame in progress, the PFC frame, the link and
  -- response delay at the high speed, and the peer's frame in progress
  Headroom: MaxFrame + PfcFrame + LinkDelay + MaxFrame;
  UsedMax: Headroom + 2 * MaxFrame + PauseTime;

type
  Prio: 0..NumPrios-1;
  Quanta: 0..PauseTime;
  FrameLen: 1..MaxFrame;
  Slot: 0..LinkSlots-1;
  SlotCount: 0..LinkSlots;
  Age: 0..LinkDelay;
  Vector: array [Prio] of boolean;
  TxKind: enum { TxIdle, TxData, TxPfc };

  PfcMsg: record
    xoff: Vector;
    age: Age;
  end;

var
  -- link speed and accumulator phase at the low speed
  high_speed: boolean;
  phase: 0..1;

  -- partner A: generator and lossless buffer
  a_xoff: Vector;
  a_request: boolean;
  a_latched: Vector;
  a_tx: TxKind;
  a_remain: FrameLen;
  a_content: Vector;
  a_refresh: Quanta;
  a_used: array [Prio] of 0..UsedMax;

  -- PFC frames on the wire from A to B
  link: array [Slot] of PfcMsg;
  link_count: SlotCount;

  -- partner B: pause timers and data transmitter
  b_pause: array [Prio] of Quanta;
  b_busy: boolean;
  b_prio: Prio;
  b_remain: FrameLen;

function AnyXoff(): boolean;
begin
  for p: Prio do
    if a_xoff[p] then
      return true;
    end;
  end;
  return false;
end;

-- Request a frame and, in the latched variant, capture its contents now
procedure RequestFrame();
begin
  if TakeAtStart = 0 & !a_request then
    a_latched := a_xoff;
  end;
  a_request := true;
end;

procedure SendToLink(content: Vector);
begin
  if link_count = LinkSlots then
    error "PFC frame finds the link model full";
  end;
  link[link_count].xoff := content;
  link[link_count].age := 0;
  link_count := link_count + 1;
end;

procedure PopLink();
begin
  for i: Slot do
    if i < link_count - 1 then
      link[i] := link[i + 1];
    end;
  end;
  link_count := link_count - 1;
  undefine link[link_count];
end;

-- One quantum of link time on both partners
procedure QuantumStep();
begin
  -- Advance our transmitter
  if a_tx != TxIdle then
    if a_remain = 1 then
      if a_tx = TxPfc then
        SendToLink(a_content);
        undefine a_content;
      end;
      a_tx := TxIdle;
      undefine a_remain;
    else
      a_remain := a_remain - 1;
    end;
  end;

  -- Count the refresh interval
  if !isundefined(a_refresh) then
    if a_refresh <= 1 then
      undefine a_refresh;
      if AnyXoff() then
        RequestFrame();
      end;
    else
      a_refresh := a_refresh - 1;
    end;
  end;

  -- Receive one quantum of peer data into headroom
  if b_busy then
    if a_xoff[b_prio] then
      if a_used[b_prio] = UsedMax then
        error "headroom count out of model range";
      end;
      a_used[b_prio] := a_used[b_prio] + 1;
    end;
    if b_remain = 1 then
      b_busy := false;
      undefine b_prio;
      undefine b_remain;
    else
      b_remain := b_remain - 1;
    end;
  end;

  -- Run the peer pause timers
  for p: Prio do
    if b_pause[p] > 0 then
      b_pause[p] := b_pause[p] - 1;
    end;
  end;
end;

function DeliveryDue(): boolean;
begin
  return link_count > 0 & link[0].age = LinkDelay;
end;

startstate "link up"
begin
  high_speed := true;
  undefine phase;
  for p: Prio do
    a_xoff[p] := false;
    b_pause[p] := 0;
    undefine a_used[p];
  end;
  a_request := false;
  undefine a_latched;
  a_tx := TxIdle;
  undefine a_remain;
  undefine a_content;
  undefine a_refresh;
  undefine link;
  link_count := 0;
  b_busy := false;
  undefine b_prio;
  undefine b_remain;
end;

-- Admission decisions on A
ruleset p: Prio do
  rule "A goes XOFF"
    !a_xoff[p]
  ==>
  begin
    a_xoff[p] := true;
    a_used[p] := 0;
    RequestFrame();
  end;

  rule "A goes XON"
    a_xoff[p]
  ==>
  begin
    a_xoff[p] := false;
    undefine a_used[p];
    RequestFrame();
  end;
end;

-- A inserts its PFC frame between data frames
rule "A starts PFC frame"
  a_tx = TxIdle & a_request
==>
begin
  a_tx := TxPfc;
  a_remain := PfcFrame;
  if TakeAtStart = 1 then
    a_content := a_xoff;
  else
    a_content := a_latched;
    undefine a_latched;
  end;
  a_request := false;
  if AnyXoff() then
    a_refresh := RefreshTime;
  else
    undefine a_refresh;
  end;
end;

ruleset len: FrameLen do
  rule "A starts data frame"
    a_tx = TxIdle & !a_request & (len = 1 | len = MaxFrame)
  ==>
  begin
    a_tx := TxData;
    a_remain := len;
  end;
end;

-- B loads its timers from a PFC frame that has arrived
rule "B takes PFC frame"
  DeliveryDue()
==>
begin
  for p: Prio do
    b_pause[p] := link[0].xoff[p] ? PauseTime : 0;
  end;
  PopLink();
end;

-- B starts a data frame of an unpaused priority
ruleset p: Prio; len: FrameLen do
  rule "B starts data frame"
    !b_busy & b_pause[p] = 0 & (len = 1 | len = MaxFrame)
  ==>
  begin
    b_busy := true;
    b_prio := p;
    b_remain := len;
  end;
end;

-- Speed change, which applies to both partners at once
rule "speed change"
  true
==>
begin
  high_speed := !high_speed;
  if high_speed then
    undefine phase;
  else
    phase := 0;
  end;
end;

-- A tick waits for every event that is due, so that a message which no rule
-- can take leaves the model stuck
rule "tick"
  !DeliveryDue() & !(a_tx = TxIdle & a_request)
==>
begin
  if high_speed then
    QuantumStep();
  elsif phase = 1 then
    QuantumStep();
    phase := 0;
  else
    phase := 1;
  end;

  for i: Slot do
    if i < link_count then
      if link[i].age < LinkDelay then
        link[i].age := link[i].age + 1;
      end;
    end;
  end;
end;

invariant "lossless headroom never overflows"
  forall p: Prio do
    a_xoff[p] -> a_used[p] <= Headroom
  end;

invariant "no stale XOFF once A is XON and quiet"
  forall p: Prio do
    (!a_xoff[p] & !a_request & a_tx != TxPfc & link_count = 0) -> b_pause[p] = 0
  end;

invariant "refresh runs while a priority is XOFF and no frame waits"
  (AnyXoff() & !a_request & a_tx != TxPfc) -> !isundefined(a_refresh);

liveness "the peer can always resume every priority"
  forall p: Prio do
    b_pause[p] = 0
  end;
