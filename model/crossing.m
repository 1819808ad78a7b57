-- Crossing block pipeline of the queue manager
-- rumur options: --threads 2

-- Two ingress ports enqueue into one queue of one egress port, each through
-- its own sub-list and descriptor pool. One firing of the rule is one clock
-- cycle, and the rule parameters are the inputs of that cycle. The pool read
-- arbiter is free to refuse any read in any cycle, which stands for every
-- pattern of conflicts with other egress ports, and the window head may
-- wait at the gate for any number of cycles, as it does for its cells.
-- Stamps are kept as ranks of the live stamps, which keeps their order and
-- ties and nothing else. Arrivals and pauses can stop in any state, after
-- which every input lets frames flow, so a queue that hangs shows as a long
-- run of cycles without a start.

const
  NumIngress: 2;
  PoolSize: 4;
  -- the second ingress port uses only this many of its descriptors
  SecondPool: 1;
  WindowSize: 3;
  SeqMod: 8;
  NumMasks: 4;
  NumStamps: NumIngress * PoolSize + 2;

  -- 1 drops a re-served copy at the gate unless its entry is the oldest of
  -- the return store, 0 starts or returns any copy that reaches the gate
  OldestOnly: 1;
  -- 1 adds pauses at the gate and the return store, 0 starts every frame
  -- that reaches the gate
  UseGate: 1;
  -- 1 counts a queue as holding a frame from the sub-list counts and holds
  -- its pop while a head, or with a pick pending a successor, waits for its
  -- link, 0 pops only onto known heads and skips heads that wait
  PopHold: 1;

  -- Once arrivals and pauses stop, at most this many cycles in a row may
  -- pass without a start while frames are left
  SettleLimit: 4;

type
  Ingress: 0..NumIngress-1;
  Index: 0..PoolSize-1;
  Count: 0..PoolSize;
  Seq: 0..SeqMod-1;
  Stamp: 0..NumStamps-1;
  Slot: 0..WindowSize-1;
  SlotCount: 0..WindowSize;
  Ready: 0..2*NumIngress;
  Total: 0..NumIngress*PoolSize;
  InFlight: 0..WindowSize+2;

  CacheState: enum { Known, Pending };

  Cached: record
    state: CacheState;
    index: Index;
    stamp: Stamp;
  end;

  SubList: record
    count: Count;
    head: Cached;
    succ: Cached;
    pretail: Index;
    tail: Index;
  end;

  Link: record
    index: Index;
    stamp: Stamp;
  end;

  Pool: record
    free: array [Index] of boolean;
    desc: array [Index] of Seq;
    next: array [Index] of Link;
  end;

  PoolRead: record
    port: Ingress;
    index: Index;
    refill: boolean;
  end;

  ReadData: record
    port: Ingress;
    seq: Seq;
    refill: boolean;
    link: Link;
  end;

  SettleCount: 0..SettleLimit;

  Frame: record
    port: Ingress;
    seq: Seq;
    served: boolean;
  end;

  Entry: record
    port: Ingress;
    seq: Seq;
  end;

var
  -- crossing block and pools
  sub: array [Ingress] of SubList;
  pool: array [Ingress] of Pool;
  enq_seq: array [Ingress] of Seq;

  -- pop pipeline
  pick_valid: boolean;
  rr_last: Ingress;
  reads: array [Slot] of PoolRead;
  read_count: SlotCount;
  data_valid: boolean;
  data: ReadData;

  -- egress window, gate and return store
  window: array [Slot] of Frame;
  window_count: SlotCount;
  store: array [Slot] of Entry;
  store_count: SlotCount;
  serve_next: SlotCount;
  paused: boolean;

  -- order checks
  pop_seq: array [Ingress] of Seq;
  start_seq: array [Ingress] of Seq;

  -- settle check
  settling: boolean;
  settle_cycles: SettleCount;

-- Helpers

function head_ready(i: Ingress): boolean;
begin
  return sub[i].count > 0 & sub[i].head.state = Known;
end;

function ready_frames(): Ready;
var n: Ready;
begin
  n := 0;
  for i: Ingress do
    if head_ready(i) then
      n := n + 1;
      if sub[i].count >= 2 & sub[i].succ.state = Known then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function in_flight(): InFlight;
begin
  return (pick_valid ? 1 : 0) + read_count + (data_valid ? 1 : 0);
end;

function has_free(i: Ingress): boolean;
begin
  return exists x: Index do pool[i].free[x] & (i = 0 | x < SecondPool) endexists;
end;

function queued_frames(): Total;
var n: Total;
begin
  n := 0;
  for i: Ingress do
    n := n + sub[i].count;
  endfor;
  return n;
end;

-- Hold the pop while a head the next pick needs waits for its link
function pop_held(): boolean;
begin
  return exists i: Ingress do
    (sub[i].count >= 1 & sub[i].head.state = Pending)
    | (pick_valid & sub[i].count >= 2 & sub[i].succ.state = Pending)
  endexists;
end;

-- Decide whether the scheduler may pop the queue this cycle
function can_pop(): boolean;
begin
  if PopHold = 1 then
    return queued_frames() > (pick_valid ? 1 : 0) & !pop_held();
  else
    return ready_frames() >= 2 | (ready_frames() = 1 & !pick_valid);
  endif;
end;

-- The scheduler input matters only when the window has room and the queue
-- has a frame to pop or serve
function act_matters(): boolean;
begin
  if window_count + in_flight() >= WindowSize then
    return false;
  elsif store_count > 0 then
    return serve_next < store_count;
  else
    return can_pop();
  endif;
end;

function all_empty(): boolean;
begin
  return read_count = 0 & !data_valid & !pick_valid & window_count = 0 & store_count = 0
    & forall i: Ingress do sub[i].count = 0 endforall;
end;

function alive(i: Ingress): Seq;
begin
  return (enq_seq[i] + SeqMod - start_seq[i]) % SeqMod;
end;

procedure clear_cached(var c: Cached);
begin
  undefine c;
end;

procedure set_known(var c: Cached; index: Index; stamp: Stamp);
begin
  c.state := Known;
  c.index := index;
  c.stamp := stamp;
end;

procedure set_pending(var c: Cached);
begin
  undefine c;
  c.state := Pending;
end;

procedure copy_cached(var dst: Cached; src: Cached);
begin
  if src.state = Known then
    set_known(dst, src.index, src.stamp);
  else
    set_pending(dst);
  endif;
end;

-- Pop the head of a sub-list and queue its pool read
procedure pop_head(i: Ingress);
begin
  assert head_ready(i) "pop of a sub-list without a known head";
  assert read_count < WindowSize "pool read queue overflow";

  reads[read_count].port := i;
  reads[read_count].index := sub[i].head.index;
  reads[read_count].refill := sub[i].count >= 3;
  read_count := read_count + 1;

  if sub[i].count = 1 then
    clear_cached(sub[i].head);
    undefine sub[i].tail;
  elsif sub[i].count = 2 then
    copy_cached(sub[i].head, sub[i].succ);
    clear_cached(sub[i].succ);
    undefine sub[i].pretail;
  else
    copy_cached(sub[i].head, sub[i].succ);
    set_pending(sub[i].succ);
  endif;
  sub[i].count := sub[i].count - 1;
end;

-- Write a returned link into the first cached slot that waits for it
procedure refill(i: Ingress; l: Link);
begin
  if sub[i].count >= 1 & sub[i].head.state = Pending then
    set_known(sub[i].head, l.index, l.stamp);
  else
    assert sub[i].count >= 2 & sub[i].succ.state = Pending "link returned with no pending slot";
    set_known(sub[i].succ, l.index, l.stamp);
  endif;
end;

-- Append a new frame; the pop of this cycle has already been applied
procedure append(i: Ingress; n: Index; stamp: Stamp);
begin
  assert sub[i].count < PoolSize "sub-list longer than the pool";
  if sub[i].count = 0 then
    set_known(sub[i].head, n, stamp);
  elsif sub[i].count = 1 then
    set_known(sub[i].succ, n, stamp);
    sub[i].pretail := sub[i].tail;
  else
    assert !pool[i].free[sub[i].pretail] "link written into a free descriptor";
    pool[i].next[sub[i].pretail].index := n;
    pool[i].next[sub[i].pretail].stamp := stamp;
    sub[i].pretail := sub[i].tail;
  endif;
  sub[i].tail := n;
  sub[i].count := sub[i].count + 1;
end;

-- Map the live stamps onto 0, 1, 2 ... in order
procedure renumber();
var used: array [Stamp] of boolean;
var rank: array [Stamp] of Stamp;
var n: Stamp;
var shift: Seq;
begin
  for s: Stamp do
    used[s] := false;
  endfor;
  for i: Ingress do
    if sub[i].count >= 1 & sub[i].head.state = Known then
      used[sub[i].head.stamp] := true;
    endif;
    if sub[i].count >= 2 & sub[i].succ.state = Known then
      used[sub[i].succ.stamp] := true;
    endif;
    for x: Index do
      if !pool[i].free[x] & !isundefined(pool[i].next[x].stamp) then
        used[pool[i].next[x].stamp] := true;
      endif;
    endfor;
  endfor;
  if data_valid & data.refill then
    used[data.link.stamp] := true;
  endif;

  n := 0;
  for s: Stamp do
    if used[s] then
      rank[s] := n;
      if n < NumStamps - 1 then
        n := n + 1;
      endif;
    else
      undefine rank[s];
    endif;
  endfor;

  for i: Ingress do
    if sub[i].count >= 1 & sub[i].head.state = Known then
      sub[i].head.stamp := rank[sub[i].head.stamp];
    endif;
    if sub[i].count >= 2 & sub[i].succ.state = Known then
      sub[i].succ.stamp := rank[sub[i].succ.stamp];
    endif;
    for x: Index do
      if !pool[i].free[x] & !isundefined(pool[i].next[x].stamp) then
        pool[i].next[x].stamp := rank[pool[i].next[x].stamp];
      endif;
    endfor;
  endfor;
  if data_valid & data.refill then
    data.link.stamp := rank[data.link.stamp];
  endif;

  -- Count sequence numbers from the next frame to start
  for i: Ingress do
    shift := start_seq[i];
    for x: Index do
      if !pool[i].free[x] then
        pool[i].desc[x] := (pool[i].desc[x] + SeqMod - shift) % SeqMod;
      endif;
    endfor;
    if data_valid & data.port = i then
      data.seq := (data.seq + SeqMod - shift) % SeqMod;
    endif;
    for k: Slot do
      if k < window_count & window[k].port = i then
        window[k].seq := (window[k].seq + SeqMod - shift) % SeqMod;
      endif;
      if k < store_count & store[k].port = i then
        store[k].seq := (store[k].seq + SeqMod - shift) % SeqMod;
      endif;
    endfor;
    enq_seq[i] := (enq_seq[i] + SeqMod - shift) % SeqMod;
    pop_seq[i] := (pop_seq[i] + SeqMod - shift) % SeqMod;
    start_seq[i] := 0;
  endfor;
end;

function newest_stamp(): Stamp;
var m: Stamp;
var any: boolean;
begin
  m := 0;
  any := false;
  for i: Ingress do
    if sub[i].count >= 1 & sub[i].head.state = Known then
      any := true;
      if sub[i].head.stamp > m then m := sub[i].head.stamp; endif;
    endif;
    if sub[i].count >= 2 & sub[i].succ.state = Known then
      any := true;
      if sub[i].succ.stamp > m then m := sub[i].succ.stamp; endif;
    endif;
    for x: Index do
      if !pool[i].free[x] & !isundefined(pool[i].next[x].stamp) then
        any := true;
        if pool[i].next[x].stamp > m then m := pool[i].next[x].stamp; endif;
      endif;
    endfor;
  endfor;
  if data_valid & data.refill then
    any := true;
    if data.link.stamp > m then m := data.link.stamp; endif;
  endif;
  return any ? m + 1 : 0;
end;

-- Whether a frame with this stamp waits in the sub-list, known or still in
-- a link read
function holds_stamp(i: Ingress; s: Stamp): boolean;
begin
  return (sub[i].count >= 1 & sub[i].head.state = Known & sub[i].head.stamp = s)
    | (sub[i].count >= 2 & sub[i].succ.state = Known & sub[i].succ.stamp = s)
    | (exists x: Index do
         !pool[i].free[x] & !isundefined(pool[i].next[x].stamp) & pool[i].next[x].stamp = s
       endexists)
    | (data_valid & data.port = i & data.refill & data.link.stamp = s);
end;

function oldest_stamp(): Stamp;
begin
  for s: Stamp do
    if exists i: Ingress do holds_stamp(i, s) endexists then
      return s;
    endif;
  endfor;
  error "pick with no frame in the queue";
end;

-- First ingress port after the last winner that holds a frame of this stamp
function tie_winner(s: Stamp): Ingress;
begin
  for k: Ingress do
    for i: Ingress do
      if (rr_last + 1 + k) % NumIngress = i & holds_stamp(i, s) then
        return i;
      endif;
    endfor;
  endfor;
  error "no ingress port holds the oldest stamp";
end;

-- Remove a store entry and keep the serve pointer on the same frame
procedure store_remove(k: Slot);
begin
  for j: Slot do
    if j >= k & j + 1 < store_count then
      store[j] := store[j + 1];
    endif;
  endfor;
  undefine store[store_count - 1];
  store_count := store_count - 1;
  if serve_next > k then
    serve_next := serve_next - 1;
  endif;
end;

procedure window_shift();
begin
  for j: Slot do
    if j + 1 < window_count then
      window[j] := window[j + 1];
    endif;
  endfor;
  undefine window[window_count - 1];
  window_count := window_count - 1;
end;

procedure window_push(port: Ingress; seq: Seq; served: boolean);
begin
  assert window_count < WindowSize "window overflow";
  window[window_count].port := port;
  window[window_count].seq := seq;
  window[window_count].served := served;
  window_count := window_count + 1;
end;

procedure start_frame(port: Ingress; seq: Seq);
begin
  assert seq = start_seq[port] "frame started out of order";
  start_seq[port] := (start_seq[port] + 1) % SeqMod;
end;

-- Start state

startstate "reset"
  for i: Ingress do
    sub[i].count := 0;
    undefine sub[i].head;
    undefine sub[i].succ;
    undefine sub[i].pretail;
    undefine sub[i].tail;
    for x: Index do
      pool[i].free[x] := true;
      undefine pool[i].desc[x];
      undefine pool[i].next[x];
    endfor;
    enq_seq[i] := 0;
    pop_seq[i] := 0;
    start_seq[i] := 0;
  endfor;
  pick_valid := false;
  rr_last := NumIngress - 1;
  undefine reads;
  read_count := 0;
  data_valid := false;
  undefine data;
  undefine window;
  window_count := 0;
  undefine store;
  store_count := 0;
  serve_next := 0;
  paused := false;
  settling := false;
  undefine settle_cycles;
endstartstate;

-- One clock cycle

ruleset enq_mask: 0..NumMasks - 1; act: boolean; grant: boolean; pause: boolean; buffered: boolean do
rule "cycle"
  (UseGate = 1 | (!pause & buffered))
  -- Leave out inputs that cannot change the next state
  & (buffered | window_count > 0)
  & (grant | read_count > 0)
  & (act | act_matters())
  & (!pause | window_count > 0 | data_valid | store_count > 0)
  & (enq_mask % 2 = 0 | has_free(0))
  & (enq_mask < 2 | has_free(1))
  -- Hold nothing back once settling
  & (!settling | (enq_mask = 0 & act & grant & !pause & buffered))
==>
var pop_ok: boolean;
var oldest: Stamp;
var room: boolean;
var ret_pending: boolean;
var winner: Ingress;
var found: boolean;
var take: boolean;
var got: boolean;
var got_data: ReadData;
var freed: PoolRead;
var old_valid: boolean;
var old_data: ReadData;
var stamp: Stamp;
var n: Index;
var have_free: boolean;
var enq_now: boolean;
var head: Frame;
var pos: SlotCount;
var started: boolean;
begin
  -- Sample registered state
  pop_ok := can_pop();
  room := window_count + in_flight() < WindowSize;
  ret_pending := store_count > 0;
  stamp := newest_stamp();
  old_valid := data_valid;
  old_data := data;
  started := false;

  -- Gate at the window head once its cells are buffered
  if window_count > 0 & buffered then
    head := window[0];
    window_shift();
    if head.served & OldestOnly = 1
       & !(store_count > 0 & store[0].port = head.port & store[0].seq = head.seq) then
      -- Stale copy, dropped while its entry stays
    elsif head.served then
      pos := 0;
      for k: Slot do
        if k < store_count & store[k].port = head.port & store[k].seq = head.seq then
          pos := k;
        endif;
      endfor;
      assert store_count > 0 & store[pos].port = head.port & store[pos].seq = head.seq "served copy without its entry";
      if paused then
        serve_next := 0;
      else
        start_frame(head.port, head.seq);
        started := true;
        store_remove(pos);
      endif;
    elsif paused | store_count > 0 then
      assert store_count < WindowSize "return store overflow";
      store[store_count].port := head.port;
      store[store_count].seq := head.seq;
      store_count := store_count + 1;
    else
      start_frame(head.port, head.seq);
      started := true;
    endif;
  endif;

  -- Pool read grant, old RAM contents
  got := false;
  if read_count > 0 & grant then
    freed := reads[0];
    got := true;
    assert !pool[freed.port].free[freed.index] "read of a free descriptor";
    got_data.port := freed.port;
    got_data.seq := pool[freed.port].desc[freed.index];
    got_data.refill := freed.refill;
    if freed.refill then
      assert !isundefined(pool[freed.port].next[freed.index].index) "link read before it was written";
      got_data.link := pool[freed.port].next[freed.index];
    else
      undefine got_data.link;
    endif;
    for j: Slot do
      if j + 1 < read_count then
        reads[j] := reads[j + 1];
      endif;
    endfor;
    undefine reads[read_count - 1];
    read_count := read_count - 1;
  endif;

  -- Pop response into the window
  if old_valid then
    assert old_data.seq = pop_seq[old_data.port] "popped descriptor is not the next frame of its ingress";
    pop_seq[old_data.port] := (pop_seq[old_data.port] + 1) % SeqMod;
    window_push(old_data.port, old_data.seq, false);
  endif;

  -- Stamp pick and pop
  if pick_valid then
    found := false;
    winner := 0;
    for k: Ingress do
      -- Visit ports in round-robin order after the last winner
      take := false;
      for i: Ingress do
        if (rr_last + 1 + k) % NumIngress = i & head_ready(i) then
          if !found then
            take := true;
          elsif sub[i].head.stamp < sub[winner].head.stamp then
            take := true;
          endif;
          if take then
            winner := i;
            found := true;
          endif;
        endif;
      endfor;
    endfor;
    assert found "pop accepted with no ready head";

    -- Check the pick against every frame waiting in the queue
    if PopHold = 1 then
      assert forall i: Ingress do sub[i].count = 0 | sub[i].head.state = Known endforall
        "head still waits for its link at the pick";
    endif;
    oldest := oldest_stamp();
    assert sub[winner].head.stamp = oldest "popped frame is younger than a frame of its queue";
    assert tie_winner(oldest) = winner "equal stamps not taken in round-robin order";

    pop_head(winner);
    rr_last := winner;
  endif;

  -- Link refill after the pop of this cycle
  if old_valid & old_data.refill then
    refill(old_data.port, old_data.link);
  endif;

  -- Enqueues, one per ingress port
  for i: Ingress do
    enq_now := (i = 0 & enq_mask % 2 = 1) | (i = 1 & enq_mask >= 2);
    have_free := false;
    n := 0;
    for x: Index do
      if pool[i].free[x] & !have_free & (i = 0 | x < SecondPool) then
        have_free := true;
        n := x;
      endif;
    endfor;
    if enq_now & have_free then
      pool[i].free[n] := false;
      pool[i].desc[n] := enq_seq[i];
      enq_seq[i] := (enq_seq[i] + 1) % SeqMod;
      append(i, n, stamp);
    endif;
  endfor;

  -- Scheduler decision for the next cycle
  pick_valid := false;
  if act & room then
    if ret_pending then
      if serve_next < store_count then
        window_push(store[serve_next].port, store[serve_next].seq, true);
        serve_next := serve_next + 1;
      endif;
    elsif pop_ok then
      pick_valid := true;
    endif;
  endif;

  -- Register the pool read and free its descriptor
  data_valid := got;
  if got then
    data := got_data;
    pool[freed.port].free[freed.index] := true;
    undefine pool[freed.port].desc[freed.index];
    undefine pool[freed.port].next[freed.index];
  else
    undefine data;
  endif;

  -- Keep a pause only while a frame is in the window, because only the frame
  -- at the gate sees it
  paused := pause & window_count > 0;
  renumber();

  -- Count cycles in a row without a start while settling
  if settling then
    if all_empty() then
      settling := false;
      undefine settle_cycles;
    elsif started then
      settle_cycles := 0;
    else
      assert settle_cycles < SettleLimit "no frame starts once arrivals and pauses stop";
      settle_cycles := settle_cycles + 1;
    endif;
  endif;
end;
end;

rule "arrivals and pauses stop"
  !settling
==>
begin
  settling := true;
  settle_cycles := 0;
end;

-- Checks

function places(i: Ingress): Seq;
var n: Seq;
begin
  n := sub[i].count;
  if data_valid & data.port = i then n := n + 1; endif;
  for k: Slot do
    if k < read_count & reads[k].port = i then n := n + 1; endif;
    if k < window_count & window[k].port = i & !window[k].served then n := n + 1; endif;
    if k < store_count & store[k].port = i then n := n + 1; endif;
  endfor;
  return n;
end;

function descs_held(i: Ingress): Count;
var n: Count;
begin
  n := 0;
  for x: Index do
    if !pool[i].free[x] then n := n + 1; endif;
  endfor;
  return n;
end;

function descs_owed(i: Ingress): Count;
var n: Count;
begin
  n := sub[i].count;
  for k: Slot do
    if k < read_count & reads[k].port = i then n := n + 1; endif;
  endfor;
  return n;
end;

function pending_slots(i: Ingress): Ready;
begin
  return (sub[i].count >= 1 & sub[i].head.state = Pending ? 1 : 0)
    + (sub[i].count >= 2 & sub[i].succ.state = Pending ? 1 : 0);
end;

function links_in_flight(i: Ingress): InFlight;
var n: InFlight;
begin
  n := (data_valid & data.port = i & data.refill) ? 1 : 0;
  for k: Slot do
    if k < read_count & reads[k].port = i & reads[k].refill then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "every frame is in exactly one place"
  forall i: Ingress do alive(i) = places(i) endforall;

invariant "descriptors in use are in a sub-list or wait for their read"
  forall i: Ingress do descs_held(i) = descs_owed(i) endforall;

invariant "every pending slot has a link read in flight"
  forall i: Ingress do pending_slots(i) = links_in_flight(i) endforall;

invariant "a re-served copy has its entry in the store"
  forall k: Slot do
    k < window_count & window[k].served
      -> exists j: Slot do
           j < store_count & store[j].port = window[k].port & store[j].seq = window[k].seq
         endexists
  endforall;
