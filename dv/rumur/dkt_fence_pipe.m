-- one rule firing is one clock edge
-- the page lives in set 0, set 1 is never filled and only lengthens the sweep

const
  AGE_LIMIT: 1;
  PROBE_DEPTH: 2;

type
  set_t: 0..1;
  epoch_t: 0..3;
  age_t: 0..AGE_LIMIT;
  kind_t: enum { F_CTX, F_ADDR };
  walk_t: enum { W_IDLE, W_WALK, W_DONE };
  bank_t: enum { B_NONE, B_PROBE, B_FILL, B_LOOKUP, B_SCRUB };
  fence_in_t: enum { N_NONE, N_CTX, N_ADDR };
  event_t: enum { E_NONE, E_LOOKUP, E_WALK, E_READ };

  -- stage 0 is idle, 1 l1 compare, 2 miss slot, 3 bank arbitration, 4 sram data,
  -- 5 tag and epoch compare, 6 result in the slice, 7 response and l1 refill
  stage_t: 0..7;

  -- killed is a ghost bit, set when a covering fence takes effect
  sram_t: record
    valid: boolean;
    epoch: epoch_t;
    killed: boolean;
  end;

  flop_t: record
    valid: boolean;
    killed: boolean;
  end;

  lookup_t: record
    stage: stage_t;
    age: age_t;
    no_fill: boolean;
    stale_at_handshake: boolean;
    data: sram_t;
  end;

  walker_t: record
    state: walk_t;
    epoch: epoch_t;
    poisoned: boolean;
    killed: boolean;
  end;

  fill_t: record
    valid: boolean;
    epoch: epoch_t;
    drop: boolean;
    killed: boolean;
    age: age_t;
  end;

  fence_t: record
    valid: boolean;
    kind: kind_t;
    next: epoch_t;
  end;

  park_t: record
    valid: boolean;
    ready: boolean;
  end;

  scrub_t: record
    set: set_t;
    compare: boolean;
    data: sram_t;
    done: boolean;
  end;

  state_t: record
    cur: epoch_t;
    floor: epoch_t;
    snap: epoch_t;
    used: boolean;
    l2: array [set_t] of sram_t;
    l1: flop_t;
    lookup: lookup_t;
    walker: walker_t;
    fill: fill_t;
    probes: 0..PROBE_DEPTH;
    held: fence_t;
    cam: fence_t;
    load: fence_t;
    park: park_t;
    scrub: scrub_t;
  end;

var
  s: state_t;

function inc(e: epoch_t): epoch_t;
begin
  return (e + 1) % 4;
end;

function distance(from: epoch_t; upto: epoch_t): epoch_t;
begin
  return (upto + 4 - from) % 4;
end;

function urgent(): boolean;
begin
  return distance(s.floor, s.cur) >= 2 | s.park.valid;
end;

-- an address fence takes a probe queue credit at its handshake
function probe_credit(): boolean;
var taken: 0..PROBE_DEPTH + 2;
begin
  taken := s.probes;
  if s.cam.valid & s.cam.kind = F_ADDR then taken := taken + 1; end;
  if s.load.valid & s.load.kind = F_ADDR then taken := taken + 1; end;
  return taken < PROBE_DEPTH;
end;

procedure clear_fence(var f: fence_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_sram(var e: sram_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_lookup(var l: lookup_t);
begin
  undefine l;
  l.stage := 0;
end;

-- one clock edge with the inputs of this cycle
procedure step(fin: fence_in_t; ev: event_t);
var n: state_t;
var bank: bank_t;
var granted: boolean;
var advance: boolean;
begin
  n := s;

  -- bank arbitration
  bank := B_NONE;
  if s.fill.valid & s.fill.age = AGE_LIMIT then
    bank := B_FILL;
  elsif s.lookup.stage = 3 & s.lookup.age = AGE_LIMIT then
    bank := B_LOOKUP;
  elsif s.probes > 0 then
    bank := B_PROBE;
  elsif s.fill.valid then
    bank := B_FILL;
  elsif !s.scrub.compare & urgent() then
    bank := B_SCRUB;
  elsif s.lookup.stage = 3 then
    bank := B_LOOKUP;
  elsif !s.scrub.compare then
    bank := B_SCRUB;
  end;

  if s.fill.valid & bank != B_FILL & s.fill.age < AGE_LIMIT then
    n.fill.age := s.fill.age + 1;
  end;
  if s.lookup.stage = 3 & bank != B_LOOKUP & s.lookup.age < AGE_LIMIT then
    n.lookup.age := s.lookup.age + 1;
  end;

  -- scrub compare, a fill into the same set on this edge wins
  if s.scrub.compare then
    if s.scrub.data.valid & s.scrub.data.epoch != s.cur then
      clear_sram(n.l2[s.scrub.set]);
    end;
    undefine n.scrub.data;
    n.scrub.compare := false;
    if s.scrub.set = 1 then
      n.floor := s.snap;
      n.snap := s.cur;
      n.scrub.set := 0;
      n.scrub.done := true;
    else
      n.scrub.set := 1;
      n.scrub.done := false;
    end;
  else
    n.scrub.done := false;
  end;

  -- bank operation
  switch bank
  case B_PROBE:
    clear_sram(n.l2[0]);
    n.probes := s.probes - 1;
  case B_FILL:
    if s.fill.epoch = s.cur & !s.fill.drop then
      assert !s.fill.killed "fill from before a covering fence written live";
      n.l2[0].valid := true;
      n.l2[0].epoch := s.fill.epoch;
      n.l2[0].killed := false;
      if s.lookup.stage >= 1 & s.lookup.stage <= 3 then
        n.lookup.stale_at_handshake := false;
      end;
    end;
    undefine n.fill;
    n.fill.valid := false;
  case B_LOOKUP:
    n.lookup.stage := 4;
    n.lookup.data := s.l2[0];
    undefine n.lookup.age;
  case B_SCRUB:
    n.scrub.compare := true;
    n.scrub.data := s.l2[s.scrub.set];
  end;

  -- lookup pipeline
  switch s.lookup.stage
  case 1:
    if s.l1.valid then
      clear_lookup(n.lookup);
    else
      n.lookup.stage := 2;
    end;
  case 2:
    n.lookup.stage := 3;
    n.lookup.age := 0;
  case 4:
    n.lookup.stage := 5;
  case 5:
    if s.lookup.data.valid & s.lookup.data.epoch = s.cur then
      assert !s.lookup.stale_at_handshake "lookup after a fence hit a killed entry";
      n.lookup.stage := 6;
    else
      clear_lookup(n.lookup);
    end;
  case 6:
    n.lookup.stage := 7;
  case 7:
    if !s.lookup.no_fill & s.lookup.data.epoch = s.cur & !s.l1.valid then
      n.l1.valid := true;
      n.l1.killed := s.lookup.data.killed;
    end;
    clear_lookup(n.lookup);
  else
  end;

  -- walker commit, the fill carries the epoch recorded at walk start
  if s.walker.state = W_DONE then
    if s.walker.poisoned then
      undefine n.walker;
      n.walker.state := W_IDLE;
    elsif !s.fill.valid | bank = B_FILL then
      n.fill.valid := true;
      n.fill.epoch := s.walker.epoch;
      n.fill.drop := false;
      n.fill.killed := s.walker.killed;
      n.fill.age := 0;
      if s.walker.epoch = s.cur then n.used := true; end;
      undefine n.walker;
      n.walker.state := W_IDLE;
    end;
  end;

  -- fence load edge, a clear wins over a refill on the same edge
  -- the used bit is taken from this cycle and includes a commit on this edge
  if s.load.valid then
    advance := s.load.kind = F_CTX & n.used;
    if advance & s.load.next = s.floor then
      assert inc(s.cur) = s.floor "fence stalled without reaching its floor";
      n.park.valid := true;
      n.park.ready := false;
    else
      if advance then
        n.cur := s.load.next;
        n.used := false;
        assert !(n.l2[0].valid & n.l2[0].epoch = n.cur)
          "epoch advanced onto a value held by a valid entry";
      end;
      if s.load.kind = F_ADDR then
        assert n.probes < PROBE_DEPTH "probe queue overflow";
        n.probes := n.probes + 1;
        if n.fill.valid then n.fill.drop := true; end;
      end;

      n.l1.valid := false;
      undefine n.l1.killed;
      if n.walker.state != W_IDLE then
        n.walker.poisoned := true;
        n.walker.killed := true;
      end;
      if n.lookup.stage >= 1 then
        n.lookup.no_fill := true;
        if n.lookup.stage >= 4 then n.lookup.data.killed := true; end;
      end;
      if n.l2[0].valid then n.l2[0].killed := true; end;
      if n.fill.valid then n.fill.killed := true; end;
    end;
  end;

  -- cam search and next value
  if s.cam.valid then
    n.load := s.cam;
    if s.cam.kind = F_CTX then n.load.next := inc(s.cur); end;
  else
    clear_fence(n.load);
  end;

  -- fence grant, a parked fence goes first once a sweep has ended
  if s.park.valid & s.scrub.done then n.park.ready := true; end;
  clear_fence(n.cam);
  granted := false;
  if s.park.valid & s.park.ready then
    granted := true;
    n.cam.valid := true;
    n.cam.kind := F_CTX;
    undefine n.park;
    n.park.valid := false;
  elsif s.held.valid & (s.held.kind = F_CTX | probe_credit()) then
    granted := true;
    n.cam := s.held;
    clear_fence(n.held);
  end;

  -- a new fence is handshaken at once when the grant is free
  if fin != N_NONE then
    if granted | fin = N_ADDR & !probe_credit() then
      n.held.valid := true;
      n.held.kind := (fin = N_CTX) ? F_CTX : F_ADDR;
    else
      n.cam.valid := true;
      n.cam.kind := (fin = N_CTX) ? F_CTX : F_ADDR;
    end;
  end;

  -- walker reads, a poisoned walk restarts when its outstanding read returns
  if s.walker.state = W_WALK & ev = E_READ then
    if s.walker.poisoned then
      n.walker.epoch := s.cur;
      n.walker.poisoned := false;
      n.walker.killed := false;
    else
      n.walker.state := W_DONE;
    end;
  end;

  -- lookups and walks
  switch ev
  case E_LOOKUP:
    n.lookup.stage := 1;
    n.lookup.no_fill := false;
    n.lookup.stale_at_handshake := n.l2[0].valid & n.l2[0].killed;
    undefine n.lookup.age;
    undefine n.lookup.data;
  case E_WALK:
    n.walker.state := W_WALK;
    n.walker.epoch := s.cur;
    n.walker.poisoned := false;
    n.walker.killed := false;
  else
  end;

  s := n;
end;

startstate
begin
  undefine s;
  s.cur := 0;
  s.floor := 0;
  s.snap := 0;
  s.used := false;
  for i: set_t do s.l2[i].valid := false; end;
  s.l1.valid := false;
  s.lookup.stage := 0;
  s.walker.state := W_IDLE;
  s.fill.valid := false;
  s.probes := 0;
  s.held.valid := false;
  s.cam.valid := false;
  s.load.valid := false;
  s.park.valid := false;
  s.scrub.set := 0;
  s.scrub.compare := false;
  s.scrub.done := false;
end;

ruleset fin: fence_in_t; ev: event_t do
  rule "clock"
    (fin = N_NONE | !s.held.valid)
    & (ev != E_LOOKUP | s.lookup.stage = 0)
    & (ev != E_WALK | s.walker.state = W_IDLE)
    & (ev != E_READ | s.walker.state = W_WALK)
  ==>
  begin
    step(fin, ev);
  end;
end;

invariant "no killed entry in the l1 slice"
  s.l1.valid -> !s.l1.killed;

invariant "sram epochs inside the window"
  forall i: set_t do
    s.l2[i].valid -> distance(s.l2[i].epoch, s.cur) <= distance(s.floor, s.cur)
  end;

liveness "held fence is handshaken" !s.held.valid;
liveness "stalled fence completes" !s.park.valid;
