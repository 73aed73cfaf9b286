// a fence from its handshake at its origin to the acceptance of its response
class tb_held_fence;
  int origin;
  int core;
  core_req_t req;
  longint handshake;
  bit judged;

  function new(int node, int fence_core, core_req_t fence_req, longint cycle);
    origin = node;
    core = fence_core;
    req = fence_req;
    handshake = cycle;
    judged = 1'b0;
  endfunction
endclass

// Old answers after retirement, from the core ports of the four instances alone. When a fence
// response becomes valid at its origin, no translation response that the fence covers may still
// wait on a port of an applying instance if it has been held there since before the fence took
// effect.
class tb_tree_held_check;
  virtual tb_dut_if vifs[NUM_INSTANCES];

  // Set by a test whose tables hold no global leaf, so that an ASID fence covers every
  // translation of its ASID. The ports do not show the G bit.
  bit no_globals;

  // requests by instance, core and id, taken from the handshakes
  bit open[NUM_INSTANCES][NUM_CORES][NUM_REQ_IDS];
  core_req_t requests[NUM_INSTANCES][NUM_CORES][NUM_REQ_IDS];

  // port state, the first valid cycle of the response on each port
  longint first_valid[NUM_INSTANCES][NUM_CORES];
  bit was_valid[NUM_INSTANCES][NUM_CORES];
  bit was_taken[NUM_INSTANCES][NUM_CORES];

  tb_held_fence fences[$];

  // counts
  longint judged_local;
  longint judged_broadcast;
  longint drained_origin;
  longint drained_remote;
  longint violations;

  function new(virtual tb_dut_if duts[NUM_INSTANCES]);
    vifs = duts;
    no_globals = 1'b0;
    judged_local = 0;
    judged_broadcast = 0;
    drained_origin = 0;
    drained_remote = 0;
    violations = 0;
    clear();
  endfunction

  function void clear();
    foreach (open[i, c, id]) open[i][c][id] = 1'b0;
    foreach (first_valid[i, c]) begin
      first_valid[i][c] = -1;
      was_valid[i][c]   = 1'b0;
      was_taken[i][c]   = 1'b0;
    end
    fences.delete();
  endfunction

  // The origin's own apply takes effect at the close of its handshake cycle plus two, or later
  // when it is parked, so a response held from that cycle to the answer was held at it. An apply
  // elsewhere takes effect after the handshake and before the answer, in a cycle the ports do not
  // show, so there the response must have been held from the handshake cycle itself.
  function longint window_end(tb_held_fence fence, int node);
    return node == fence.origin ? fence.handshake + 2 : fence.handshake;
  endfunction

  function bit applies(tb_held_fence fence, int node);
    return fence.req.broadcast || node == fence.origin;
  endfunction

  function void sample (longint cycle);
    // every port's first valid cycle is known before any fence answer of this cycle is judged
    foreach (first_valid[i, c])
    if (vifs[i].core_resp_valid[c] && (!was_valid[i][c] || was_taken[i][c]))
      first_valid[i][c] = cycle;

    foreach (first_valid[i, c])
    if (vifs[i].core_resp_valid[c] && first_valid[i][c] == cycle) begin
      core_resp_t resp = vifs[i].core_resp[c];
      if (open[i][c][resp.id] && requests[i][c][resp.id].op != OP_TRANSLATE)
        judge(i, c, int'(resp.id), cycle);
    end

    // acceptances ahead of handshakes, because an id is free again in the cycle of its acceptance
    foreach (first_valid[i, c])
    if (vifs[i].core_resp_valid[c] && vifs[i].core_resp_ready[c]) taken(i, c, cycle);
    foreach (first_valid[i, c])
    if (vifs[i].core_req_valid[c] && vifs[i].core_req_ready[c]) handshake(i, c, cycle);

    foreach (first_valid[i, c]) begin
      was_valid[i][c] = vifs[i].core_resp_valid[c];
      was_taken[i][c] = vifs[i].core_resp_valid[c] && vifs[i].core_resp_ready[c];
    end
  endfunction

  function tb_held_fence find(int node, int core, int id);
    foreach (fences[f])
    if (fences[f].origin == node && fences[f].core == core && int'(fences[f].req.id) == id)
      return fences[f];
    return null;
  endfunction

  function void judge(int node, int core, int id, longint cycle);
    tb_held_fence fence = find(node, core, id);
    if (fence == null || fence.judged) return;
    fence.judged = 1'b1;
    if (fence.req.broadcast) judged_broadcast++;
    else judged_local++;
    foreach (first_valid[i, c]) begin
      core_resp_t resp = vifs[i].core_resp[c];
      if (!applies(fence, i) || !vifs[i].core_resp_valid[c] || !open[i][c][resp.id]) continue;
      if (first_valid[i][c] > window_end(fence, i)) continue;
      if (!covers_response(fence.req, requests[i][c][resp.id], resp, no_globals)) continue;
      violations++;
      tb_log::error($sformatf(
                    "held response: instance %0d core %0d %s fence id %0d handshaken in cycle %0d answered in cycle %0d while instance %0d core %0d holds covered translation id %0d valid since cycle %0d: %s",
                    node,
                    core,
                    fence.req.broadcast ? "broadcast" : "local",
                    id,
                    fence.handshake,
                    cycle,
                    i,
                    c,
                    resp.id,
                    first_valid[i][c],
                    describe_request(
                        requests[i][c][resp.id]
                    )
                    ));
    end
  endfunction

  function void taken(int node, int core, longint cycle);
    core_resp_t resp = vifs[node].core_resp[core];
    core_req_t  req = requests[node][core][resp.id];
    if (!open[node][core][resp.id]) return;
    open[node][core][resp.id] = 1'b0;
    if (req.op != OP_TRANSLATE) begin
      foreach (fences[f])
      if (fences[f].origin == node && fences[f].core == core && fences[f].req.id == resp.id) begin
        fences.delete(f);
        break;
      end
      return;
    end

    // covered responses held across a window and accepted before the answer
    foreach (fences[f]) begin
      tb_held_fence fence = fences[f];
      longint last = window_end(fence, node);
      if (fence.judged || !applies(fence, node) || first_valid[node][core] > last || cycle <= last)
        continue;
      if (!covers_response(fence.req, req, resp, no_globals)) continue;
      if (node == fence.origin) drained_origin++;
      else drained_remote++;
    end
  endfunction

  function void handshake(int node, int core, longint cycle);
    core_req_t req = vifs[node].core_req[core];
    open[node][core][req.id] = 1'b1;
    requests[node][core][req.id] = req;
    if (req.op != OP_TRANSLATE) begin
      tb_held_fence fence = new(node, core, req, cycle);
      fences.push_back(fence);
    end
  endfunction

  function string summary();
    return $sformatf(
        "held response check: %0d local and %0d broadcast fence answers judged, %0d covered responses held across the take-effect at the origin and %0d across the handshake elsewhere accepted before the answer, %0d violations",
        judged_local,
        judged_broadcast,
        drained_origin,
        drained_remote,
        violations
    );
  endfunction
endclass
