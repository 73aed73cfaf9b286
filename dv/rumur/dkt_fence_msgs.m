-- the root holds the datapath, the child only its core and its end of the link
-- every fence is on one guest vmid and every request is for page 1
-- a big translation spans pages 0 and 1

const
  RESTART_LIMIT: 1;
  RELAUNCH_LIMIT: 1;
  SLACK: 1;

type
  slot_t: 0..0;
  size_t: enum { SMALL, BIG };
  ver_t: enum { V_CUR, V_STALE, V_FREED };
  kind_t: enum { K_CTX, K_ADDR0, K_ADDR1 };
  origin_t: enum { ROOT, CHILD };
  stage_t: enum { S_FREE, S_LOOKUP, S_PEND, S_WALK, S_RES };
  walk_t: enum { W_IDLE, W_READ1, W_READ2, W_DONE };
  restart_t: 0..RESTART_LIMIT + SLACK + 1;
  relaunch_t: 0..RELAUNCH_LIMIT + SLACK + 1;

  -- killed is a ghost bit, set when a covering fence takes effect after the tables were read
  xlat_t: record
    ver: ver_t;
    size: size_t;
    killed: boolean;
    cur: boolean;
  end;

  entry_t: record
    valid: boolean;
    ver: ver_t;
    killed: boolean;
  end;

  slot_rec_t: record
    stage: stage_t;
    requests: 0..2;
    no_fill: boolean;
    redo: boolean;
    late: boolean;
    relaunches: relaunch_t;
    x: xlat_t;
  end;

  walker_t: record
    state: walk_t;
    poisoned: boolean;
    cur: boolean;
    restarts: restart_t;
    x: xlat_t;
  end;

  fill_t: record
    valid: boolean;
    drop: boolean;
    x: xlat_t;
  end;

  port_t: record
    valid: boolean;
    hold: boolean;
    x: xlat_t;
  end;

  order_rec_t: record
    origin: origin_t;
    kind: kind_t;
    applied: boolean;
    sent: boolean;
    acked: boolean;
  end;

  msg_t: record
    valid: boolean;
    origin: origin_t;
    kind: kind_t;
    seq: boolean;
  end;

var
  -- page tables
  table_big: boolean;
  table_changed: boolean;

  -- root datapath
  used: boolean;
  l1: array [size_t] of entry_t;
  l2: array [size_t] of entry_t;
  slot: array [slot_t] of slot_rec_t;
  walker: walker_t;
  fill: fill_t;
  port: port_t;

  -- cores
  fence_wait: array [origin_t] of boolean;
  fence_frees: array [origin_t] of boolean;

  -- tree
  order: array [0..1] of order_rec_t;
  order_count: 0..2;
  down_seq: boolean;
  child_seq: boolean;
  up_req: msg_t;
  up_rsp: boolean;
  down_req: msg_t;
  down_rsp: boolean;

function covers(k: kind_t; size: size_t): boolean;
begin
  return k != K_ADDR0 | size = BIG;
end;

function old_size(): size_t;
begin
  if table_big then return BIG; else return SMALL; end;
end;

function hold_fences(): boolean;
begin
  if walker.state != W_IDLE & walker.restarts >= RESTART_LIMIT then
    return true;
  end;
  for s: slot_t do
    if slot[s].stage != S_FREE & slot[s].relaunches >= RELAUNCH_LIMIT then
      return true;
    end;
  end;
  return false;
end;

function root_requests(): 0..4;
var n: 0..4;
begin
  n := 0;
  for s: slot_t do
    if slot[s].stage != S_FREE then n := n + slot[s].requests; end;
  end;
  return n;
end;

function l1_hit(): boolean;
begin
  return l1[SMALL].valid | l1[BIG].valid;
end;

function mergeable(s: slot_t): boolean;
begin
  return slot[s].stage != S_FREE & slot[s].requests = 1 & !slot[s].no_fill;
end;

-- payload that a request merging into this slot now would be answered with
function merged_killed(s: slot_t): boolean;
begin
  if slot[s].stage = S_RES then
    return slot[s].x.killed;
  end;
  if slot[s].stage = S_WALK & walker.state = W_DONE then
    return walker.x.killed;
  end;
  return false;
end;

function read_tables(): xlat_t;
var x: xlat_t;
begin
  x.ver := V_CUR;
  x.size := old_size();
  x.killed := false;
  x.cur := true;
  return x;
end;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.ver;
  undefine e.killed;
end;

procedure clear_port(var p: port_t);
begin
  p.valid := false;
  undefine p.hold;
  undefine p.x;
end;

procedure free_slot(var sl: slot_rec_t);
begin
  undefine sl;
  sl.stage := S_FREE;
end;

procedure start_slot(var sl: slot_rec_t);
begin
  sl.stage := S_LOOKUP;
  sl.no_fill := false;
  sl.redo := false;
  sl.late := false;
  undefine sl.x;
end;

procedure relaunch(var sl: slot_rec_t);
begin
  start_slot(sl);
  if sl.relaunches < RELAUNCH_LIMIT + SLACK + 1 then
    sl.relaunches := sl.relaunches + 1;
  end;
end;

procedure present(var sl: slot_rec_t; var p: port_t);
begin
  assert !(sl.requests = 1 & sl.late) "request accepted after a fence answered from before it";
  p.valid := true;
  p.hold := false;
  p.x := sl.x;
  undefine p.x.killed;
  undefine p.x.cur;
  if sl.requests = 2 then
    sl.requests := 1;
  else
    free_slot(sl);
  end;
end;

procedure age(var x: xlat_t; from: ver_t; into: ver_t);
begin
  if x.ver = from then x.ver := into; end;
end;

procedure age_entry(var e: entry_t; from: ver_t; into: ver_t);
begin
  if e.valid & e.ver = from then e.ver := into; end;
end;

procedure age_tables(from: ver_t; into: ver_t);
begin
  for z: size_t do
    age_entry(l1[z], from, into);
    age_entry(l2[z], from, into);
  end;
  for s: slot_t do
    if slot[s].stage = S_RES then age(slot[s].x, from, into); end;
  end;
  if walker.state = W_READ2 | walker.state = W_DONE then age(walker.x, from, into); end;
  if fill.valid then age(fill.x, from, into); end;
  if port.valid then age(port.x, from, into); end;
end;

-- fence effect in the root, taken as one step
procedure root_fence(k: kind_t; broadcast: boolean);
begin
  -- epoch advance or probe
  if k = K_CTX then
    if used then
      used := false;
      for z: size_t do clear_entry(l2[z]); end;
      walker.cur := false;
      for s: slot_t do
        if slot[s].stage = S_RES then slot[s].x.cur := false; end;
      end;
      if fill.valid then fill.x.cur := false; end;
    end;
    for z: size_t do clear_entry(l1[z]); end;
  else
    for z: size_t do
      if covers(k, z) then
        clear_entry(l1[z]);
        clear_entry(l2[z]);
      end;
    end;
  end;

  -- an entry left live by a skipped advance is flagged for the invariant
  for z: size_t do
    if l2[z].valid & covers(k, z) then l2[z].killed := true; end;
  end;

  -- walker poison, matched at level size until the leaf is read
  if walker.state = W_READ1 | walker.state = W_READ2 then
    walker.poisoned := true;
    if walker.state = W_READ2 then walker.x.killed := true; end;
  elsif walker.state = W_DONE & covers(k, walker.x.size) then
    walker.poisoned := true;
    walker.x.killed := true;
  end;

  -- commit in flight
  if fill.valid & covers(k, fill.x.size) then
    fill.x.killed := true;
    if k != K_CTX then fill.drop := true; end;
  end;

  -- miss slots
  for s: slot_t do
    if slot[s].stage != S_FREE then
      slot[s].no_fill := true;
      if broadcast then slot[s].redo := true; end;
      if slot[s].stage = S_RES & covers(k, slot[s].x.size) then
        slot[s].x.killed := true;
      end;
    end;
  end;

  -- response already on the core port
  if broadcast & port.valid & covers(k, port.x.size) then
    port.hold := true;
  end;
end;

procedure retire(o: origin_t);
begin
  assert fence_wait[o] "fence done without a fence outstanding";
  fence_wait[o] := false;
  if fence_frees[o] then
    age_tables(V_STALE, V_FREED);
    table_changed := false;
  end;
  undefine fence_frees[o];
end;

procedure restart_walk();
begin
  walker.state := W_READ1;
  walker.poisoned := false;
  walker.cur := true;
  if walker.restarts < RESTART_LIMIT + SLACK + 1 then
    walker.restarts := walker.restarts + 1;
  end;
  undefine walker.x;
end;

procedure start_walk();
begin
  walker.state := W_READ1;
  walker.poisoned := false;
  walker.cur := true;
  walker.restarts := 0;
  undefine walker.x;
end;

-- software rewrites the tables before the fence and frees the old pages at its retire
procedure issue_broadcast(o: origin_t; k: kind_t);
begin
  fence_wait[o] := true;
  fence_frees[o] := !table_changed & covers(k, old_size());
  if fence_frees[o] then
    age_tables(V_CUR, V_STALE);
    table_changed := true;
  end;
  if o = ROOT then
    root_fence(k, true);
    order[order_count].origin := ROOT;
    undefine order[order_count].kind;
    order[order_count].applied := true;
    order[order_count].sent := false;
    order[order_count].acked := false;
    order_count := order_count + 1;
  else
    assert !up_req.valid "request class credit missing";
    up_req.valid := true;
    up_req.origin := CHILD;
    up_req.kind := k;
  end;
end;

ruleset big: boolean do startstate
begin
  table_big := big;
  table_changed := false;
  used := false;
  for z: size_t do
    clear_entry(l1[z]);
    clear_entry(l2[z]);
  end;
  for s: slot_t do free_slot(slot[s]); end;
  undefine walker;
  walker.state := W_IDLE;
  undefine fill;
  fill.valid := false;
  clear_port(port);
  for o: origin_t do
    fence_wait[o] := false;
    undefine fence_frees[o];
  end;
  undefine order;
  order_count := 0;
  down_seq := false;
  child_seq := false;
  undefine up_req;
  up_req.valid := false;
  down_req := up_req;
  up_rsp := false;
  down_rsp := false;
end; end;

-- root core requests

rule "l1 hit"
  root_requests() < 2 & !port.valid & l1_hit()
==>
var z: size_t;
begin
  if l1[SMALL].valid then z := SMALL; else z := BIG; end;
  port.valid := true;
  port.hold := false;
  port.x.ver := l1[z].ver;
  port.x.size := z;
end;

ruleset s: slot_t do

  rule "secondary miss"
    root_requests() < 2 & !l1_hit() & mergeable(s)
  ==>
  begin
    slot[s].requests := 2;
    slot[s].late := merged_killed(s);
  end;

  rule "primary miss"
    root_requests() < 2 & !l1_hit() & slot[s].stage = S_FREE
    & !exists t: slot_t do mergeable(t) end
  ==>
  begin
    start_slot(slot[s]);
    slot[s].requests := 1;
    slot[s].relaunches := 0;
  end;

  ruleset z: size_t do
    rule "l2 hit"
      slot[s].stage = S_LOOKUP & l2[z].valid
    ==>
    begin
      slot[s].stage := S_RES;
      slot[s].x.ver := l2[z].ver;
      slot[s].x.size := z;
      slot[s].x.killed := l2[z].killed;
      slot[s].x.cur := true;
    end;
  end;

  rule "l2 miss"
    slot[s].stage = S_LOOKUP & !l2[SMALL].valid & !l2[BIG].valid
  ==>
  begin
    if walker.state = W_IDLE then
      slot[s].stage := S_WALK;
      start_walk();
    elsif !walker.poisoned then
      slot[s].stage := S_WALK;
    else
      slot[s].stage := S_PEND;
    end;
  end;

  rule "relaunch"
    slot[s].stage = S_RES & slot[s].redo
  ==>
  begin
    relaunch(slot[s]);
  end;

  rule "present"
    slot[s].stage = S_RES & !slot[s].redo & !port.valid
  ==>
  var x: xlat_t;
  var no_fill: boolean;
  begin
    x := slot[s].x;
    no_fill := slot[s].no_fill;
    present(slot[s], port);

    -- l1 refill
    if !no_fill & x.cur & !l1_hit() then
      l1[x.size].valid := true;
      l1[x.size].ver := x.ver;
      l1[x.size].killed := x.killed;
    end;
  end;

end;

rule "root core accepts response"
  port.valid
==>
begin
  assert port.x.ver != V_FREED "core took a translation freed by a retired fence";
  clear_port(port);
end;

-- root walker

rule "walk from pending"
  walker.state = W_IDLE & exists s: slot_t do slot[s].stage = S_PEND end
==>
begin
  for s: slot_t do
    if slot[s].stage = S_PEND then slot[s].stage := S_WALK; end;
  end;
  start_walk();
end;

rule "pte read 1"
  walker.state = W_READ1
==>
begin
  if walker.poisoned then
    restart_walk();
  else
    walker.state := W_READ2;
    walker.x := read_tables();
  end;
end;

-- the leaf is read through the table page found by read 1
rule "pte read 2"
  walker.state = W_READ2
==>
begin
  if walker.poisoned then
    restart_walk();
  else
    walker.state := W_DONE;
  end;
end;

rule "commit"
  walker.state = W_DONE & (walker.poisoned | !fill.valid)
==>
begin
  walker.x.cur := walker.cur;
  for s: slot_t do
    if slot[s].stage = S_WALK then
      slot[s].stage := S_RES;
      slot[s].x := walker.x;
    end;
  end;

  if !walker.poisoned then
    fill.valid := true;
    fill.drop := false;
    fill.x := walker.x;
    if walker.cur then used := true; end;
  end;

  undefine walker;
  walker.state := W_IDLE;
end;

rule "l2 fill"
  fill.valid
==>
begin
  if fill.x.cur & !fill.drop then
    assert !fill.x.killed "fill written after a covering fence took effect";
    l2[fill.x.size].valid := true;
    l2[fill.x.size].ver := fill.x.ver;
    l2[fill.x.size].killed := false;
  end;
  undefine fill;
  fill.valid := false;
end;

-- fences

ruleset k: kind_t do

  rule "root local fence"
    !fence_wait[ROOT] & !hold_fences()
  ==>
  begin
    root_fence(k, false);
  end;

  rule "root broadcast fence"
    !fence_wait[ROOT] & !hold_fences() & order_count < 2
  ==>
  begin
    issue_broadcast(ROOT, k);
  end;

  rule "child broadcast fence"
    !fence_wait[CHILD] & !hold_fences()
  ==>
  begin
    issue_broadcast(CHILD, k);
  end;

end;

-- tree link

rule "root orders request"
  up_req.valid
==>
begin
  assert order_count < 2 "root order queue overflow";
  order[order_count].origin := up_req.origin;
  order[order_count].kind := up_req.kind;
  order[order_count].applied := false;
  order[order_count].sent := false;
  order[order_count].acked := false;
  order_count := order_count + 1;
  undefine up_req;
  up_req.valid := false;
end;

ruleset n: 0..1 do

  rule "root applies"
    n < order_count & !order[n].applied & (n = 0 | order[0].applied)
  ==>
  begin
    root_fence(order[n].kind, true);
    order[n].applied := true;
    undefine order[n].kind;
  end;

  rule "root sends apply"
    n < order_count & !order[n].sent & (n = 0 | order[0].sent) & !down_req.valid
  ==>
  begin
    down_req.valid := true;
    down_req.origin := order[n].origin;
    down_req.seq := down_seq;
    down_seq := !down_seq;
    order[n].sent := true;
  end;

end;

rule "child takes apply"
  down_req.valid & !up_rsp
==>
begin
  assert down_req.seq = child_seq "apply out of root order";
  child_seq := !child_seq;
  up_rsp := true;
  undefine down_req;
  down_req.valid := false;
end;

rule "root takes ack"
  up_rsp
==>
var found: boolean;
begin
  found := false;
  for n: 0..1 do
    if !found & n < order_count then
      if order[n].sent & !order[n].acked then
        order[n].acked := true;
        found := true;
      end;
    end;
  end;
  assert found "ack without an apply outstanding";
  up_rsp := false;
end;

rule "root completes"
  order_count > 0 & order[0].applied & order[0].acked
  & !(port.valid & port.hold)
  & (order[0].origin = ROOT | !down_rsp)
==>
begin
  if order[0].origin = ROOT then
    retire(ROOT);
  else
    down_rsp := true;
  end;
  order[0] := order[1];
  undefine order[1];
  order_count := order_count - 1;
end;

rule "child takes done"
  down_rsp
==>
begin
  retire(CHILD);
  down_rsp := false;
end;

-- properties

invariant "no live entry from before a covering fence"
  forall z: size_t do
    (l1[z].valid -> !l1[z].killed & l1[z].ver != V_FREED)
    & (l2[z].valid -> !l2[z].killed & l2[z].ver != V_FREED)
  end;

invariant "walk restarts bounded"
  walker.state != W_IDLE -> walker.restarts <= RESTART_LIMIT + SLACK;

invariant "relaunches bounded"
  forall s: slot_t do slot[s].stage != S_FREE -> slot[s].relaunches <= RELAUNCH_LIMIT + SLACK end;

ruleset o: origin_t do
  liveness "fence retires" !fence_wait[o];
end;

liveness "port drains" !port.valid;

ruleset s: slot_t do
  liveness "miss answered" slot[s].stage = S_FREE;
end;
