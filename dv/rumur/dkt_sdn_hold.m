-- restart hold across the four-instance tree: root 0 with children 1 and 2,
-- instance 3 below instance 1; acks and dones share the response class

const
  N: 4;
  CREDITS: 1;

type
  node_t: 0..N-1;
  port_t: 0..1;
  dir_e: enum { UP, DOWN };
  msg_e: enum { M_OTHER, M_HOLD };

  msg_t: record
    kind: msg_e;
    hold: boolean;
  end;

  -- response class of one link direction, credits at the sender
  chan_t: record
    q: array [0..CREDITS-1] of msg_t;
    n: 0..CREDITS;
    credit: 0..CREDITS;
  end;

  inst_t: record
    restart_hold: boolean;
    child_hold: array [port_t] of boolean;
    parent_hold: boolean;
    up_sent: boolean;
    down_sent: array [port_t] of boolean;
  end;

var
  inst: array [node_t] of inst_t;
  chan: array [node_t] of array [dir_e] of chan_t;

  -- ghost: a fence was accepted somewhere while a hold had reached every instance
  late_fence: boolean;

function parent(n: node_t): node_t;
begin
  if n = 3 then return 1; else return 0; end;
end;

function has_child(n: node_t; k: port_t): boolean;
begin
  return n = 0 | n = 1 & k = 0;
end;

function child(n: node_t; k: port_t): node_t;
begin
  if n = 0 then return k + 1; else return 3; end;
end;

function is_root(n: node_t): boolean;
begin
  return n = 0;
end;

function subtree_hold(n: node_t): boolean;
var h: boolean;
begin
  h := inst[n].restart_hold;
  for k: port_t do
    if has_child(n, k) & inst[n].child_hold[k] then h := true; end;
  end;
  return h;
end;

function tree_hold(n: node_t): boolean;
begin
  if is_root(n) then return subtree_hold(n); else return inst[n].parent_hold; end;
end;

function fences_held(n: node_t): boolean;
begin
  return subtree_hold(n) | (!is_root(n) & inst[n].parent_hold);
end;

function any_restart_hold(): boolean;
begin
  return exists m: node_t do inst[m].restart_hold end;
end;

function quiet(): boolean;
begin
  for c: node_t do
    for d: dir_e do
      for i: 0..CREDITS-1 do
        if !is_root(c) & i < chan[c][d].n & chan[c][d].q[i].kind = M_HOLD then return false; end;
      end;
    end;
  end;
  for n: node_t do
    if !is_root(n) & subtree_hold(n) != inst[n].up_sent then return false; end;
    for k: port_t do
      if has_child(n, k) & tree_hold(n) != inst[n].down_sent[k] then return false; end;
    end;
  end;
  return true;
end;

procedure send(c: node_t; d: dir_e; m: msg_t);
begin
  assert chan[c][d].credit > 0 "send without a credit";
  assert chan[c][d].n < CREDITS "receive buffer overflow";
  chan[c][d].q[chan[c][d].n] := m;
  chan[c][d].n := chan[c][d].n + 1;
  chan[c][d].credit := chan[c][d].credit - 1;
end;

-- consumed on arrival, the credit goes home with it
function take(c: node_t; d: dir_e): msg_t;
var m: msg_t;
begin
  m := chan[c][d].q[0];
  for i: 0..CREDITS-1 do
    if i + 1 < chan[c][d].n then chan[c][d].q[i] := chan[c][d].q[i + 1]; end;
  end;
  chan[c][d].n := chan[c][d].n - 1;
  clear chan[c][d].q[chan[c][d].n];
  assert chan[c][d].credit < CREDITS "credit counter overflow";
  chan[c][d].credit := chan[c][d].credit + 1;
  return m;
end;

startstate
begin
  clear inst;
  clear chan;
  late_fence := false;
  for c: node_t do
    if !is_root(c) then
      chan[c][UP].credit := CREDITS;
      chan[c][DOWN].credit := CREDITS;
    end;
  end;
end;

ruleset n: node_t do
  rule "core fence accepted"
    !fences_held(n) & any_restart_hold() & quiet()
  ==>
  begin
    late_fence := true;
  end;

  -- walkers of the deepest leaf and of the other side of the root
  rule "walk reaches its restart limit"
    n >= 2 & !inst[n].restart_hold
  ==>
  begin
    inst[n].restart_hold := true;
  end;

  rule "walk ends"
    inst[n].restart_hold
  ==>
  begin
    inst[n].restart_hold := false;
  end;

  rule "hold change sent up"
    !is_root(n) & subtree_hold(n) != inst[n].up_sent & chan[n][UP].credit > 0
  ==>
  var m: msg_t;
  begin
    m.kind := M_HOLD;
    m.hold := subtree_hold(n);
    send(n, UP, m);
    inst[n].up_sent := m.hold;
  end;

  rule "other response sent up"
    !is_root(n) & subtree_hold(n) = inst[n].up_sent & chan[n][UP].credit > 0
  ==>
  var m: msg_t;
  begin
    m.kind := M_OTHER;
    m.hold := false;
    send(n, UP, m);
  end;

  rule "response from the parent"
    !is_root(n) & chan[n][DOWN].n > 0
  ==>
  var m: msg_t;
  begin
    m := take(n, DOWN);
    if m.kind = M_HOLD then
      assert m.hold != inst[n].parent_hold "hold message without a change";
      inst[n].parent_hold := m.hold;
    end;
  end;
end;

ruleset n: node_t; k: port_t do
  rule "hold change sent down"
    has_child(n, k) & tree_hold(n) != inst[n].down_sent[k] & chan[child(n, k)][DOWN].credit > 0
  ==>
  var m: msg_t;
  begin
    m.kind := M_HOLD;
    m.hold := tree_hold(n);
    send(child(n, k), DOWN, m);
    inst[n].down_sent[k] := m.hold;
  end;

  rule "other response sent down"
    has_child(n, k) & tree_hold(n) = inst[n].down_sent[k] & chan[child(n, k)][DOWN].credit > 0
  ==>
  var m: msg_t;
  begin
    m.kind := M_OTHER;
    m.hold := false;
    send(child(n, k), DOWN, m);
  end;

  rule "response from a child"
    has_child(n, k) & chan[child(n, k)][UP].n > 0
  ==>
  var m: msg_t;
  begin
    m := take(child(n, k), UP);
    if m.kind = M_HOLD then
      assert m.hold != inst[n].child_hold[k] "hold message without a change";
      inst[n].child_hold[k] := m.hold;
    end;
  end;
end;

invariant "credits conserved"
  forall c: node_t do forall d: dir_e do
    is_root(c) | chan[c][d].credit + chan[c][d].n = CREDITS
  end end;

invariant "hold reaches every instance once the links are quiet"
  !quiet() | forall n: node_t do tree_hold(n) = any_restart_hold() end;

invariant "no fence accepted once the hold has reached every instance"
  !late_fence;

liveness "hold views settle"
  quiet();
