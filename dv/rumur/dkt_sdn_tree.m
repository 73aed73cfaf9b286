-- three instances of the shootdown tree, each with its core, the apply buffer,
-- the apply table and the drain queue of its fence unit, and one slice that holds
-- a response; the restart hold is in dkt_sdn_hold.m

const
  N: 3;
  TAGS: 1;
  CREDITS: 1;
  TRACK: 2;
  APPLY_DEPTH: 1;

  -- false: a tree apply is granted as it is taken, so it never waits in the link buffer
  APPLY_BUFFER: false;
  DRAIN_DEPTH: 2;
  CHAIN: false;

  -- instances whose core issues broadcast fences
  ISSUE_ROOT: true;
  ISSUE_LEAF: 2;

  -- the only slice that holds responses, the others answer every drain at once
  RESP_NODE: 1;

type
  node_t: 0..N-1;
  port_t: 0..1;
  tag_t: 0..TAGS-1;
  fid_t: 0..N*TAGS-1;
  track_t: 0..TRACK-1;
  track_count_t: 0..TRACK;
  dir_e: enum { UP, DOWN };
  class_e: enum { C_REQ, C_RSP };
  msg_e: enum { M_REQUEST, M_APPLY, M_ACK, M_DONE };

  msg_t: record
    kind: msg_e;
    origin: node_t;
    tag: tag_t;
  end;

  -- wire and receive buffer in one queue, credits at the sender
  chan_t: record
    q: array [0..CREDITS-1] of msg_t;
    n: 0..CREDITS;
    credit: 0..CREDITS;
    back: 0..CREDITS;
  end;

  track_rec_t: record
    origin: node_t;
    tag: tag_t;
    own: boolean;
    local_done: boolean;
  end;

  drain_rec_t: record
    own: boolean;
    tag: tag_t;
    slot: track_t;
    blocked: boolean;
  end;

  inst_t: record
    -- own broadcast fences
    busy: array [tag_t] of boolean;
    own_complete: array [tag_t] of boolean;
    upq: array [0..TAGS-1] of tag_t;
    upq_n: 0..TAGS;

    -- tree applies waiting for the fence grant
    applyq: array [0..APPLY_DEPTH-1] of track_t;
    applyq_n: 0..APPLY_DEPTH;

    -- apply table, counts run from the head
    track: array [track_t] of track_rec_t;
    head: track_t;
    count: track_count_t;
    n_ack: track_count_t;
    n_done: track_count_t;
    child_ack: array [port_t] of track_count_t;
    child_done: array [port_t] of track_count_t;

    -- drain requests in order, one slice
    drains: array [0..DRAIN_DEPTH-1] of drain_rec_t;
    drains_n: 0..DRAIN_DEPTH;

    -- response on the core port, stale marks the fences applied while it waited
    resp_valid: boolean;
    stale: array [fid_t] of boolean;
  end;

var
  inst: array [node_t] of inst_t;
  chan: array [node_t] of array [dir_e] of array [class_e] of chan_t;

  -- ghosts
  answered: array [fid_t] of boolean;
  applied: array [node_t] of array [fid_t] of boolean;

function fid(o: node_t; t: tag_t): fid_t;
begin
  return o * TAGS + t;
end;

function is_root(n: node_t): boolean;
begin
  return n = 0;
end;

function parent(n: node_t): node_t;
begin
  if CHAIN then return n - 1; else return 0; end;
end;

-- down port of the parent that leads to n
function port_of(n: node_t): port_t;
begin
  if CHAIN then return 0; else return n - 1; end;
end;

function has_child(n: node_t; k: port_t): boolean;
begin
  if CHAIN then
    return k = 0 & n < N - 1;
  else
    return n = 0 & k + 1 < N;
  end;
end;

function child(n: node_t; k: port_t): node_t;
begin
  if CHAIN then return n + 1; else return k + 1; end;
end;

function track_at(n: node_t; offset: track_count_t): track_t;
begin
  return (inst[n].head + offset) % TRACK;
end;

function local_complete(n: node_t; offset: track_count_t): boolean;
var r: track_rec_t;
begin
  r := inst[n].track[track_at(n, offset)];
  if r.own then return inst[n].own_complete[r.tag]; else return r.local_done; end;
end;

function all_idle(): boolean;
begin
  for n: node_t do
    if inst[n].count != 0 | inst[n].upq_n != 0 | inst[n].drains_n != 0 then return false; end;
    for t: tag_t do
      if inst[n].busy[t] then return false; end;
    end;
  end;
  return true;
end;

-- link procedures
procedure send(c: node_t; d: dir_e; cl: class_e; m: msg_t);
begin
  assert chan[c][d][cl].credit > 0 "send without a credit";
  assert chan[c][d][cl].n < CREDITS "receive buffer overflow";
  chan[c][d][cl].q[chan[c][d][cl].n] := m;
  chan[c][d][cl].n := chan[c][d][cl].n + 1;
  chan[c][d][cl].credit := chan[c][d][cl].credit - 1;
end;

procedure pop(c: node_t; d: dir_e; cl: class_e);
begin
  for i: 0..CREDITS-1 do
    if i + 1 < chan[c][d][cl].n then
      chan[c][d][cl].q[i] := chan[c][d][cl].q[i + 1];
    end;
  end;
  chan[c][d][cl].n := chan[c][d][cl].n - 1;
  clear chan[c][d][cl].q[chan[c][d][cl].n];
  -- a response credit goes home with the consumption, a request credit may lag
  if cl = C_RSP then
    assert chan[c][d][cl].credit < CREDITS "credit counter overflow";
    chan[c][d][cl].credit := chan[c][d][cl].credit + 1;
  else
    assert chan[c][d][cl].back < CREDITS "credit return overflow";
    chan[c][d][cl].back := chan[c][d][cl].back + 1;
  end;
end;

function can_send(c: node_t; d: dir_e; cl: class_e): boolean;
begin
  return chan[c][d][cl].credit > 0;
end;

function children_can_send(n: node_t; cl: class_e): boolean;
begin
  for k: port_t do
    if has_child(n, k) & !can_send(child(n, k), DOWN, cl) then return false; end;
  end;
  return true;
end;

-- fence takes effect at node n, drain raised on the same edge
procedure take_effect(n: node_t; f: fid_t; own: boolean; t: tag_t; slot: track_t);
var d: drain_rec_t;
begin
  assert !applied[n][f] "fence applied twice in one instance";
  assert inst[n].drains_n < DRAIN_DEPTH "drain queue overflow";
  applied[n][f] := true;
  if inst[n].resp_valid then inst[n].stale[f] := true; end;
  d.own := own;
  d.tag := t;
  d.slot := slot;
  d.blocked := inst[n].resp_valid;
  inst[n].drains[inst[n].drains_n] := d;
  inst[n].drains_n := inst[n].drains_n + 1;
end;

procedure answer(n: node_t; t: tag_t);
begin
  assert inst[n].busy[t] "done for a fence that is not outstanding";
  assert inst[n].own_complete[t] "done before the origin's own apply completed";
  for m: node_t do
    assert applied[m][fid(n, t)] "fence answered before every instance applied it";
  end;
  inst[n].busy[t] := false;
  inst[n].own_complete[t] := false;
  answered[fid(n, t)] := true;
end;

-- the apply stage, at the root for an ordered request and elsewhere for an apply
procedure accept_apply(n: node_t; o: node_t; t: tag_t);
var slot: track_t;
var m: msg_t;
begin
  slot := track_at(n, inst[n].count);
  inst[n].track[slot].origin := o;
  inst[n].track[slot].tag := t;
  inst[n].track[slot].own := o = n;
  inst[n].track[slot].local_done := false;
  inst[n].count := inst[n].count + 1;
  if o = n then
    assert inst[n].busy[t] "own apply without an own fence outstanding";
  elsif APPLY_BUFFER then
    inst[n].applyq[inst[n].applyq_n] := slot;
    inst[n].applyq_n := inst[n].applyq_n + 1;
  else
    take_effect(n, fid(o, t), false, 0, slot);
  end;
  m.kind := M_APPLY;
  m.origin := o;
  m.tag := t;
  for k: port_t do
    if has_child(n, k) then send(child(n, k), DOWN, C_REQ, m); end;
  end;
end;

function apply_room(n: node_t; o: node_t): boolean;
begin
  return inst[n].count < TRACK & children_can_send(n, C_REQ)
         & (o = n | APPLY_BUFFER & inst[n].applyq_n < APPLY_DEPTH
            | !APPLY_BUFFER & inst[n].drains_n < DRAIN_DEPTH);
end;

procedure track_pop(n: node_t);
begin
  clear inst[n].track[inst[n].head];
  inst[n].head := (inst[n].head + 1) % TRACK;
  inst[n].count := inst[n].count - 1;
  inst[n].n_ack := inst[n].n_ack - 1;
  if !is_root(n) then inst[n].n_done := inst[n].n_done - 1; end;
  for k: port_t do
    if has_child(n, k) then
      inst[n].child_ack[k] := inst[n].child_ack[k] - 1;
      inst[n].child_done[k] := inst[n].child_done[k] - 1;
    end;
  end;
end;

startstate
begin
  clear inst;
  clear chan;
  clear answered;
  clear applied;
  for c: node_t do
    for d: dir_e do
      for cl: class_e do
        if !is_root(c) then chan[c][d][cl].credit := CREDITS; end;
      end;
    end;
  end;
end;

-- core side
ruleset n: node_t; t: tag_t do
  rule "core issues a broadcast fence"
    (n = ISSUE_LEAF | ISSUE_ROOT & is_root(n)) & !inst[n].busy[t]
    & inst[n].drains_n < DRAIN_DEPTH
  ==>
  begin
    inst[n].busy[t] := true;
    inst[n].own_complete[t] := false;
    answered[fid(n, t)] := false;
    for m: node_t do applied[m][fid(n, t)] := false; end;
    take_effect(n, fid(n, t), true, t, 0);
    inst[n].upq[inst[n].upq_n] := t;
    inst[n].upq_n := inst[n].upq_n + 1;
  end;
end;

ruleset n: node_t do
  rule "slice forms a response"
    n = RESP_NODE & !inst[n].resp_valid
  ==>
  begin
    inst[n].resp_valid := true;
    for f: fid_t do inst[n].stale[f] := false; end;
  end;

  rule "core accepts the response"
    inst[n].resp_valid
  ==>
  begin
    inst[n].resp_valid := false;
    clear inst[n].stale;
    for i: 0..DRAIN_DEPTH-1 do
      if i < inst[n].drains_n then inst[n].drains[i].blocked := false; end;
    end;
  end;

  rule "slice answers the oldest drain"
    inst[n].drains_n > 0 & !inst[n].drains[0].blocked
  ==>
  var d: drain_rec_t;
  begin
    d := inst[n].drains[0];
    for i: 0..DRAIN_DEPTH-1 do
      if i + 1 < inst[n].drains_n then inst[n].drains[i] := inst[n].drains[i + 1]; end;
    end;
    inst[n].drains_n := inst[n].drains_n - 1;
    clear inst[n].drains[inst[n].drains_n];
    if d.own then
      inst[n].own_complete[d.tag] := true;
    else
      inst[n].track[d.slot].local_done := true;
    end;
  end;

  rule "tree apply granted"
    inst[n].applyq_n > 0 & inst[n].drains_n < DRAIN_DEPTH
  ==>
  var slot: track_t;
  begin
    slot := inst[n].applyq[0];
    for i: 0..APPLY_DEPTH-1 do
      if i + 1 < inst[n].applyq_n then inst[n].applyq[i] := inst[n].applyq[i + 1]; end;
    end;
    inst[n].applyq_n := inst[n].applyq_n - 1;
    clear inst[n].applyq[inst[n].applyq_n];
    take_effect(n, fid(inst[n].track[slot].origin, inst[n].track[slot].tag), false, 0, slot);
  end;

  -- requests toward the root
  rule "own request sent up"
    !is_root(n) & inst[n].upq_n > 0 & can_send(n, UP, C_REQ)
  ==>
  var m: msg_t;
  begin
    m.kind := M_REQUEST;
    m.origin := n;
    m.tag := inst[n].upq[0];
    send(n, UP, C_REQ, m);
    for i: 0..TAGS-1 do
      if i + 1 < inst[n].upq_n then inst[n].upq[i] := inst[n].upq[i + 1]; end;
    end;
    inst[n].upq_n := inst[n].upq_n - 1;
    clear inst[n].upq[inst[n].upq_n];
  end;

  rule "root orders its own request"
    is_root(n) & inst[n].upq_n > 0 & apply_room(n, n)
  ==>
  var t: tag_t;
  begin
    t := inst[n].upq[0];
    for i: 0..TAGS-1 do
      if i + 1 < inst[n].upq_n then inst[n].upq[i] := inst[n].upq[i + 1]; end;
    end;
    inst[n].upq_n := inst[n].upq_n - 1;
    clear inst[n].upq[inst[n].upq_n];
    accept_apply(n, n, t);
  end;

  -- applies from the parent
  rule "apply accepted from the parent"
    !is_root(n) & chan[n][DOWN][C_REQ].n > 0
    & apply_room(n, chan[n][DOWN][C_REQ].q[0].origin)
  ==>
  var m: msg_t;
  begin
    m := chan[n][DOWN][C_REQ].q[0];
    assert m.kind = M_APPLY "unexpected request-class message from the parent";
    pop(n, DOWN, C_REQ);
    accept_apply(n, m.origin, m.tag);
  end;

  -- acks, in track order
  rule "ack sent up"
    !is_root(n) & inst[n].n_ack < inst[n].count & local_complete(n, inst[n].n_ack)
    & (forall k: port_t do !has_child(n, k) | inst[n].child_ack[k] > inst[n].n_ack end)
    & can_send(n, UP, C_RSP)
  ==>
  var m: msg_t;
  var r: track_rec_t;
  begin
    r := inst[n].track[track_at(n, inst[n].n_ack)];
    m.kind := M_ACK;
    m.origin := r.origin;
    m.tag := r.tag;
    send(n, UP, C_RSP, m);
    inst[n].n_ack := inst[n].n_ack + 1;
  end;

  rule "root completes a broadcast"
    is_root(n) & inst[n].n_ack < inst[n].count & local_complete(n, inst[n].n_ack)
    & (forall k: port_t do !has_child(n, k) | inst[n].child_ack[k] > inst[n].n_ack end)
  ==>
  var r: track_rec_t;
  begin
    r := inst[n].track[track_at(n, inst[n].n_ack)];
    inst[n].n_ack := inst[n].n_ack + 1;
    if r.own then answer(n, r.tag); end;
  end;

  rule "track entry retired"
    inst[n].count > 0 & (is_root(n) & inst[n].n_ack > 0 | !is_root(n) & inst[n].n_done > 0)
    & (forall k: port_t do !has_child(n, k) | inst[n].child_done[k] > 0 end)
  ==>
  begin
    track_pop(n);
  end;

  -- response class from the parent, consumed on arrival
  rule "response from the parent"
    !is_root(n) & chan[n][DOWN][C_RSP].n > 0
  ==>
  var m: msg_t;
  var r: track_rec_t;
  begin
    m := chan[n][DOWN][C_RSP].q[0];
    pop(n, DOWN, C_RSP);
    if m.kind = M_DONE then
      assert inst[n].n_done < inst[n].n_ack "done without an acked apply";
      r := inst[n].track[track_at(n, inst[n].n_done)];
      assert r.origin = m.origin & r.tag = m.tag "done out of track order";
      inst[n].n_done := inst[n].n_done + 1;
      if r.own then answer(n, r.tag); end;
    else
      error "unexpected response-class message from the parent";
    end;
  end;

end;

ruleset n: node_t; k: port_t do
  rule "request forwarded up from a child"
    !is_root(n) & has_child(n, k) & chan[child(n, k)][UP][C_REQ].n > 0 & can_send(n, UP, C_REQ)
  ==>
  var m: msg_t;
  begin
    m := chan[child(n, k)][UP][C_REQ].q[0];
    assert m.kind = M_REQUEST "unexpected request-class message from a child";
    pop(child(n, k), UP, C_REQ);
    send(n, UP, C_REQ, m);
  end;

  rule "root orders a child request"
    is_root(n) & has_child(n, k) & chan[child(n, k)][UP][C_REQ].n > 0
    & apply_room(n, chan[child(n, k)][UP][C_REQ].q[0].origin)
  ==>
  var m: msg_t;
  begin
    m := chan[child(n, k)][UP][C_REQ].q[0];
    assert m.kind = M_REQUEST "unexpected request-class message from a child";
    pop(child(n, k), UP, C_REQ);
    accept_apply(n, m.origin, m.tag);
  end;

  rule "response from a child"
    has_child(n, k) & chan[child(n, k)][UP][C_RSP].n > 0
  ==>
  var m: msg_t;
  var r: track_rec_t;
  begin
    m := chan[child(n, k)][UP][C_RSP].q[0];
    pop(child(n, k), UP, C_RSP);
    if m.kind = M_ACK then
      assert inst[n].child_ack[k] < inst[n].count "ack without an outstanding apply";
      r := inst[n].track[track_at(n, inst[n].child_ack[k])];
      assert r.origin = m.origin & r.tag = m.tag "ack out of track order";
      inst[n].child_ack[k] := inst[n].child_ack[k] + 1;
    else
      error "unexpected response-class message from a child";
    end;
  end;

  rule "done sent to a child"
    has_child(n, k) & can_send(child(n, k), DOWN, C_RSP)
    & inst[n].child_done[k] < (is_root(n) ? inst[n].n_ack : inst[n].n_done)
  ==>
  var m: msg_t;
  var r: track_rec_t;
  begin
    r := inst[n].track[track_at(n, inst[n].child_done[k])];
    m.kind := M_DONE;
    m.origin := r.origin;
    m.tag := r.tag;
    send(child(n, k), DOWN, C_RSP, m);
    inst[n].child_done[k] := inst[n].child_done[k] + 1;
  end;
end;

-- credit return
ruleset c: node_t; d: dir_e; cl: class_e do
  rule "credit returned"
    chan[c][d][cl].back > 0
  ==>
  begin
    assert chan[c][d][cl].credit < CREDITS "credit counter overflow";
    chan[c][d][cl].back := chan[c][d][cl].back - 1;
    chan[c][d][cl].credit := chan[c][d][cl].credit + 1;
  end;
end;

invariant "credits conserved"
  forall c: node_t do forall d: dir_e do forall cl: class_e do
    is_root(c) | chan[c][d][cl].credit + chan[c][d][cl].n + chan[c][d][cl].back = CREDITS
  end end end;

invariant "no stale response after its fence is answered"
  forall n: node_t do forall f: fid_t do
    !(inst[n].resp_valid & inst[n].stale[f] & answered[f])
  end end;

invariant "track counts ordered"
  forall n: node_t do
    inst[n].n_ack <= inst[n].count
    & (is_root(n) | inst[n].n_done <= inst[n].n_ack)
    & forall k: port_t do
        !has_child(n, k)
        | (inst[n].child_ack[k] <= inst[n].count
           & inst[n].child_done[k] <= (is_root(n) ? inst[n].n_ack : inst[n].n_done))
      end
  end;

liveness "every broadcast fence is answered"
  forall n: node_t do forall t: tag_t do !inst[n].busy[t] end end;

liveness "the tree drains"
  all_idle();
