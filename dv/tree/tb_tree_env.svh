class tb_tree_fence;
  tb_item item;
  int origin;
  bit broadcast;
  bit accepted;
  bit answered;
  longint completion;

  function new(tb_item fence, int node);
    item = fence;
    origin = node;
    broadcast = fence.req.broadcast;
    accepted = 1'b0;
    answered = 1'b0;
    completion = -1;
  endfunction

endclass

// a fence as it takes effect in one instance, in the fields of a flit
class tb_fence_event;
  longint cycle;
  sdn_flit_t flit;

  function new(longint when, sdn_flit_t fields);
    cycle = when;
    flit  = fields;
  endfunction
endclass

function automatic sdn_flit_t fence_fields(core_req_t req);
  sdn_flit_t flit = '0;
  flit.msg = SDN_MSG_REQUEST;
  flit.op = req.op;
  flit.virt = req.virt;
  flit.rs1_x0 = req.rs1_x0;
  flit.rs2_x0 = req.rs2_x0;
  flit.vmid = req.hgatp.id[VMID_W-1:0];
  flit.rs2 = req.rs2;
  flit.page = fence_page(req);
  return flit;
endfunction

// Address forms and the global bit are not compared, so the count of fences that cover a
// translation is never smaller than the true count.
function automatic bit fence_covers(sdn_flit_t fence, core_req_t req);
  logic [VMID_W-1:0] vmid = req.hgatp.id[VMID_W-1:0];
  bit asid_match = fence.rs2_x0 || fence.rs2 == req.satp.id;
  if (req.op != OP_TRANSLATE) return 1'b0;
  if (!req.virt) return fence.op == OP_SFENCE_VMA && !fence.virt && asid_match;
  case (fence.op)
    OP_HFENCE_GVMA: return fence.rs2_x0 || fence.rs2[VMID_W-1:0] == vmid;
    OP_HFENCE_VVMA: return fence.vmid == vmid && asid_match;
    OP_SFENCE_VMA: return fence.virt && fence.vmid == vmid && asid_match;
    default: return 1'b0;
  endcase
endfunction

// One direction of a link that delays flits. Each flit waits its class's fixed delay plus a
// random part, and never passes an earlier flit of its own class. With the classes apart, a flit
// may pass flits of the other class, otherwise it waits for every earlier flit. At most one flit
// leaves in a cycle, the one due first, so a flit can wait a few cycles past its delay.
class tb_flit_line;
  int fixed[SDN_CLASSES];
  int spread[SDN_CLASSES];
  bit classes_apart;
  tb_random rng;
  sdn_flit_t flits[SDN_CLASSES][$];
  longint sent[SDN_CLASSES][$];
  longint due[SDN_CLASSES][$];
  longint passed[SDN_CLASSES];

  function new(longint unsigned seed);
    rng = new(seed);
    foreach (fixed[c]) begin
      fixed[c]  = 0;
      spread[c] = 0;
      passed[c] = 0;
    end
    classes_apart = 1'b0;
  endfunction

  function bit empty();
    foreach (flits[q]) if (flits[q].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function void clear();
    foreach (flits[q]) begin
      flits[q].delete();
      sent[q].delete();
      due[q].delete();
    end
  endfunction

  function void push(longint cycle, sdn_flit_t flit);
    int flit_class = is_request_class(flit.msg) ? CLASS_REQUEST : CLASS_RESPONSE;
    int lane = classes_apart ? flit_class : 0;
    longint when = cycle + longint'(fixed[flit_class]) + longint'(rng.below(
        spread[flit_class] + 1
    ));
    if (due[lane].size() != 0 && due[lane][$] > when) when = due[lane][$];
    flits[lane].push_back(flit);
    sent[lane].push_back(cycle);
    due[lane].push_back(when);
  endfunction

  function bit take(longint cycle, output sdn_flit_t flit);
    int pick = -1;
    flit = '0;
    foreach (due[q])
    if (due[q].size() != 0 && due[q][0] <= cycle)
      if (pick < 0 || due[q][0] < due[pick][0] || (due[q][0] == due[pick][0] && rng.percent(50)))
        pick = q;
    if (pick < 0) return 1'b0;
    foreach (sent[q])
    if (q != pick && sent[q].size() != 0 && sent[q][0] < sent[pick][0]) passed[pick]++;
    flit = flits[pick].pop_front();
    void'(sent[pick].pop_front());
    void'(due[pick].pop_front());
    return 1'b1;
  endfunction
endclass

class tb_tree_env;
  tb_env envs[NUM_INSTANCES];
  virtual tb_link_if links[NUM_LINKS];
  tb_link_monitor monitors[NUM_LINKS][2];
  tb_flit_line lines[NUM_LINKS][2];
  tb_tree_protocol protocol;
  tb_tree_held_check held;
  tb_random rng;
  longint cycle;
  tb_tree_fence fences[$];
  tb_tree_fence finished[$];
  longint reset_count;
  tb_fence_event effects[NUM_INSTANCES][$];
  longint late_count[NUM_INSTANCES];
  tb_item late_items[NUM_INSTANCES][$];
  tb_item slow_items[NUM_INSTANCES][$];
  bit trace_links;
  bit trace_fences;
  int trace_reads;

  // link outputs as they left the last clock edge
  bit held_rst_n;
  bit links_after_reset;
  logic held_down_valid[NUM_LINKS];
  sdn_flit_t held_down_flit[NUM_LINKS];
  logic [SDN_CLASSES-1:0] held_down_credit_rx[NUM_LINKS];
  logic held_up_valid[NUM_LINKS];
  sdn_flit_t held_up_flit[NUM_LINKS];
  logic [SDN_CLASSES-1:0] held_up_credit_rx[NUM_LINKS];

  function new(virtual tb_dut_if duts[NUM_INSTANCES], virtual tb_link_if link_ifs[NUM_LINKS],
               longint unsigned seed);
    rng = new(seed);
    foreach (envs[i]) begin
      envs[i] = new(duts[i], seed * 64'd1_000_003 + longint'(i));
      envs[i].sb.instance_index = i;
    end
    links = link_ifs;
    foreach (monitors[l]) begin
      lines[l][0] = new(seed * 64'd1_000_033 + longint'(2 * l));
      lines[l][1] = new(seed * 64'd1_000_033 + longint'(2 * l + 1));
      monitors[l][0] = new(
          $sformatf("link %0d down (instance %0d to %0d)", l, LINK_PARENT[l], LINK_CHILD[l]), 1'b0);
      monitors[l][1] = new(
          $sformatf("link %0d up (instance %0d to %0d)", l, LINK_CHILD[l], LINK_PARENT[l]), 1'b1);
    end
    protocol = new();
    held = new(duts);
    cycle = 0;
    reset_count = 0;
    links_after_reset = 1'b1;
    foreach (late_count[i]) late_count[i] = 0;

    // the tree checks the response bound itself, with the growth for covering fences
    foreach (envs[i]) envs[i].bound_checks = 1'b0;

    // applies from the tree can keep an instance busy with no request of its own in flight
    foreach (envs[i]) envs[i].latency_checks = 1'b0;

    // +trace_reads takes a mask of instances
    trace_links  = $test$plusargs("trace_links");
    trace_fences = $test$plusargs("trace_fences");
    if (!$value$plusargs("trace_reads=%d", trace_reads)) trace_reads = 0;
  endfunction

  task run();
    forever begin
      @(posedge envs[0].vif.clk);
      cycle++;
      foreach (envs[i]) envs[i].cycle = cycle;
      #(DRIVE_DELAY);
      hold_link_outputs();
      foreach (envs[i]) envs[i].drive();
      drive_lines();
      #(SAMPLE_DELAY - 3);
      foreach (envs[i]) envs[i].flip_ready_inputs();
      #1;
      foreach (envs[i]) envs[i].check_ready_paths();
      #1;
      foreach (envs[i]) envs[i].check_request_paths();
      check_link_outputs();
      #1;
      sample_instances();
      sample_links();
      track_fences();
    end
  endtask

  function bit in_reset();
    return !envs[0].vif.rst_n;
  endfunction

  // Fence answers of every instance reach the model ahead of the translations answered in the
  // same cycle anywhere in the tree, because a broadcast binds all four from its answer cycle.
  function void sample_instances();
    bit fence_first[NUM_INSTANCES][NUM_CORES];
    if (in_reset()) begin
      foreach (envs[i]) envs[i].sample();
      held.clear();
      return;
    end
    held.sample(cycle);
    foreach (envs[i]) envs[i].check_ports();
    foreach (envs[i]) foreach (envs[i].cores[c]) note_handshake(i, c);
    foreach (envs[i]) foreach (envs[i].cores[c]) envs[i].sample_accept(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) fence_first[i][c] = envs[i].fence_response(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) if (fence_first[i][c]) envs[i].sample_response(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) if (!fence_first[i][c]) envs[i].sample_response(c);
    foreach (envs[i]) begin
      tb_env instance_env = envs[i];
      if (trace_reads[i]) trace_memory(i);
      instance_env.axi.sample(cycle, instance_env.vif.axi_ar_valid, instance_env.vif.axi_ar,
                              instance_env.vif.axi_r_ready);
      if (!instance_env.idle() && cycle - instance_env.last_progress > instance_env.hang_cycles &&
          !instance_env.hung) begin
        instance_env.hung = 1'b1;
        tb_log::error($sformatf(
                      "instance %0d: no request accepted or answered for %0d cycles",
                      i,
                      instance_env.hang_cycles
                      ));
        instance_env.report_outstanding();
      end
      check_bounds(i);
    end
  endfunction

  function void note_handshake(int node, int core);
    tb_item item = envs[node].cores[core].current;
    tb_fence_event effect;
    if (item == null || !envs[node].vif.core_req_ready[core] || item.req.op == OP_TRANSLATE) return;
    effect = new(cycle, fence_fields(item.req));
    effects[node].push_back(effect);
    if (trace_fences)
      tb_log::info($sformatf(
                   "cycle %0d instance %0d core %0d fence handshake id %0d %s: %s",
                   cycle,
                   node,
                   core,
                   item.req.id,
                   item.name,
                   describe_request(
                       item.req
                   )
                   ));
  endfunction

  function void trace_memory(int node);
    tb_env instance_env = envs[node];
    if (instance_env.vif.axi_ar_valid && instance_env.axi.ar_ready)
      tb_log::info($sformatf(
                   "cycle %0d instance %0d read id %0d addr %h",
                   cycle,
                   node,
                   instance_env.vif.axi_ar.id,
                   instance_env.vif.axi_ar.addr
                   ));
    if (instance_env.vif.axi_r_valid && instance_env.vif.axi_r_ready)
      tb_log::info($sformatf(
                   "cycle %0d instance %0d data id %0d resp %0d",
                   cycle,
                   node,
                   instance_env.vif.axi_r.id,
                   instance_env.vif.axi_r.resp
                   ));
  endfunction

  // fences that took effect in the instance from first to last and cover the request
  function int covering_fences(int node, core_req_t req, longint first, longint last);
    int count = 0;
    foreach (effects[node][e])
    if (effects[node][e].cycle >= first && effects[node][e].cycle <= last && fence_covers(
            effects[node][e].flit, req
        ))
      count++;
    return count;
  endfunction

  function longint last_covering(int node, core_req_t req, longint first, longint last);
    longint found = -1;
    foreach (effects[node][e])
    if (effects[node][e].cycle >= first && effects[node][e].cycle <= last && fence_covers(
            effects[node][e].flit, req
        ))
      found = effects[node][e].cycle;
    return found;
  endfunction

  // the bound of the interface, one walk longer for every covering fence while it is in flight
  function longint grown_bound(int node, tb_item item);
    longint walk = 24 * (longint'(envs[node].axi.response_bound()) + 8);
    if (item.req.op != OP_TRANSLATE) return envs[node].response_bound();
    return envs[node].response_bound() + walk * longint'(covering_fences(
        node, item.req, item.accept_cycle, cycle
    ));
  endfunction

  function bit slow_listed(int node, tb_item item);
    foreach (slow_items[node][k]) if (slow_items[node][k] == item) return 1'b1;
    return 1'b0;
  endfunction

  function void check_bounds(int node);
    tb_env instance_env = envs[node];
    foreach (instance_env.cores[c])
    foreach (instance_env.cores[c].outstanding[id]) begin
      tb_item item = instance_env.cores[c].outstanding[id];
      longint waited;
      longint bound;
      if (item == null || item.late_reported) continue;
      waited = cycle - item.accept_cycle - (instance_env.stall_cycles - item.stall_mark);
      if (waited <= instance_env.response_bound()) continue;
      if (!slow_listed(node, item)) slow_items[node].push_back(item);
      bound = grown_bound(node, item);
      if (waited <= bound) continue;
      item.late_reported = 1'b1;
      late_count[node]++;
      late_items[node].push_back(item);
      tb_log::error($sformatf(
                    "instance %0d core %0d %s id %0d: no response %0d cycles after acceptance in cycle %0d, %0d covering fences since: %s",
                    node,
                    c,
                    item.name,
                    item.req.id,
                    bound,
                    item.accept_cycle,
                    covering_fences(
                        node, item.req, item.accept_cycle, cycle
                    ),
                    describe_request(
                        item.req
                    )
                    ));
    end
  endfunction

  function void track_fences();
    tb_tree_fence open[$];
    if (in_reset()) return;
    foreach (fences[f]) begin
      tb_tree_fence fence = fences[f];
      if (!fence.accepted && fence.item.accept_cycle >= 0) begin
        fence.accepted = 1'b1;
        if (fence.broadcast) protocol.fence_accepted(fence.origin, fence.item);
      end
      if (fence.accepted && !fence.answered && fence.item.answered) begin
        fence.answered   = 1'b1;
        fence.completion = fence.item.valid_cycle - fence.item.accept_cycle;
        if (fence.broadcast) protocol.fence_answered(fence.origin, fence.item);
        if (trace_fences)
          tb_log::info($sformatf(
                       "cycle %0d instance %0d fence answered, valid in cycle %0d: %s",
                       cycle,
                       fence.origin,
                       fence.item.valid_cycle,
                       fence.item.name
                       ));
        finished.push_back(fence);
      end
      if (!fence.answered) open.push_back(fence);
    end
    fences = open;
  endfunction

  // the flits of the lines that are on, at the receivers
  function void drive_lines();
    foreach (lines[l]) begin
      sdn_flit_t flit;
      if (in_reset()) begin
        lines[l][0].clear();
        lines[l][1].clear();
      end
      links[l].down_line_valid = lines[l][0].take(cycle, flit);
      links[l].down_line_flit  = flit;
      links[l].up_line_valid   = lines[l][1].take(cycle, flit);
      links[l].up_line_flit    = flit;
    end
  endfunction

  // Flit and credit outputs are registered, so the core and memory inputs driven after the edge
  // must not move them within the cycle.
  function void hold_link_outputs();
    held_rst_n = envs[0].vif.rst_n;
    foreach (links[l]) begin
      held_down_valid[l]     = links[l].down_valid;
      held_down_flit[l]      = links[l].down_flit;
      held_down_credit_rx[l] = links[l].down_credit_rx;
      held_up_valid[l]       = links[l].up_valid;
      held_up_flit[l]        = links[l].up_flit;
      held_up_credit_rx[l]   = links[l].up_credit_rx;
    end
  endfunction

  function void check_link_outputs();
    if (!held_rst_n || in_reset()) return;
    foreach (links[l])
    if (links[l].down_valid != held_down_valid[l] || links[l].up_valid != held_up_valid[l] ||
        (held_down_valid[l] && links[l].down_flit != held_down_flit[l]) ||
        (held_up_valid[l] && links[l].up_flit != held_up_flit[l]) ||
        links[l].down_credit_rx != held_down_credit_rx[l] ||
        links[l].up_credit_rx != held_up_credit_rx[l])
      tb_log::error($sformatf("link %0d: flit or credit output changed within cycle %0d", l, cycle
                    ));
  endfunction

  function void sample_links();
    if (in_reset() || links_after_reset) begin
      foreach (links[l])
      if (links[l].down_valid || links[l].up_valid || links[l].down_credit_rx != '0 ||
          links[l].up_credit_rx != '0)
        tb_log::error($sformatf(
                      "link %0d: valid or credit output high %s",
                      l,
                      in_reset() ? "in reset" : "in the first cycle after reset"
                      ));
      links_after_reset = in_reset();
    end
    if (in_reset()) begin
      foreach (monitors[l]) begin
        monitors[l][0].reset();
        monitors[l][1].reset();
        lines[l][0].clear();
        lines[l][1].clear();
      end
      protocol.reset();
      return;
    end
    foreach (links[l]) begin
      monitors[l][0].sample(cycle, links[l].down_valid, links[l].down_flit, links[l].down_valid_rx,
                            links[l].down_flit_rx, links[l].down_credit_rx,
                            links[l].down_credit_tx);
      monitors[l][1].sample(cycle, links[l].up_valid, links[l].up_flit, links[l].up_valid_rx,
                            links[l].up_flit_rx, links[l].up_credit_rx, links[l].up_credit_tx);
      if (links[l].down_valid) begin
        if (links[l].down_line_on) lines[l][0].push(cycle, links[l].down_flit);
        note_apply(l, links[l].down_flit, 1'b0);
        protocol.flit(l, 1'b0, links[l].down_flit, cycle);
      end
      if (links[l].up_valid) begin
        if (links[l].up_line_on) lines[l][1].push(cycle, links[l].up_flit);
        protocol.flit(l, 1'b1, links[l].up_flit, cycle);
      end
      if (links[l].down_valid_rx) begin
        note_apply(l, links[l].down_flit_rx, 1'b1);
        protocol.arrival(l, 1'b0, links[l].down_flit_rx, cycle);
      end
      if (links[l].up_valid_rx) protocol.arrival(l, 1'b1, links[l].up_flit_rx, cycle);
      if (trace_links && links[l].down_valid)
        tb_log::info($sformatf(
                     "cycle %0d link %0d down %s", cycle, l, describe_flit(links[l].down_flit)));
      if (trace_links && links[l].up_valid)
        tb_log::info($sformatf("cycle %0d link %0d up %s", cycle, l, describe_flit(links[l].up_flit)
                     ));
      if (trace_links && links[l].down_line_on && links[l].down_valid_rx)
        tb_log::info(
            $sformatf(
            "cycle %0d link %0d down arrived %s", cycle, l, describe_flit(links[l].down_flit_rx)));
      if (trace_links && links[l].up_line_on && links[l].up_valid_rx)
        tb_log::info(
            $sformatf(
            "cycle %0d link %0d up arrived %s", cycle, l, describe_flit(links[l].up_flit_rx)));
    end
  endfunction

  // An apply takes effect in the child when it arrives there, and in the root when the root
  // sends it on its first port. The origin counts its own apply without applying it again.
  function void note_apply(int link, sdn_flit_t flit, bit arrived);
    int child = LINK_CHILD[link];
    int parent = LINK_PARENT[link];
    tb_fence_event effect;
    if (flit.msg != SDN_MSG_APPLY) return;
    effect = new(cycle, flit);
    if (arrived && int'(flit.origin) != child) effects[child].push_back(effect);
    if (!arrived && parent == ROOT_INSTANCE && LINK_PORT[link] == 0 && int'(flit.origin) != parent)
      effects[parent].push_back(effect);
  endfunction

  // test interface
  // a fence covers the table changes made before its handshake
  function tb_tree_fence fence(int node, int core, core_req_t req, string name);
    tb_item item = new(req, name);
    tb_tree_fence made = new(item, node);
    envs[node].cores[core].queue.push_back(item);
    fences.push_back(made);
    return made;
  endfunction

  // requests not yet accepted are dropped, as a core in reset drops them
  function void drop_unsent(int node);
    tb_tree_fence kept[$];
    foreach (envs[node].cores[c]) begin
      envs[node].cores[c].queue.delete();
      envs[node].cores[c].current = null;
    end
    foreach (fences[f])
    if (fences[f].origin != node || fences[f].item.accept_cycle >= 0) kept.push_back(fences[f]);
    fences = kept;
  endfunction

  // false once a fence is answered or dropped by a reset
  function bit tracks(tb_tree_fence candidate);
    foreach (fences[f]) if (fences[f] == candidate) return 1'b1;
    return 1'b0;
  endfunction

  function tb_item send(int node, int core, core_req_t req, string name);
    tb_item item = new(req, name);
    envs[node].cores[core].queue.push_back(item);
    return item;
  endfunction

  function bit idle();
    foreach (envs[i]) if (!envs[i].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function bit hung();
    foreach (envs[i]) if (envs[i].hung) return 1'b1;
    return 1'b0;
  endfunction

  function bit links_quiet();
    foreach (monitors[l]) if (!monitors[l][0].quiet() || !monitors[l][1].quiet()) return 1'b0;
    return 1'b1;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge envs[0].vif.clk);
  endtask

  // A hold falls a few cycles after the last request it covers is answered, so a test that ends
  // at that answer gives the fall, and the credits of its flits, time to cross the tree before
  // the final check.
  task settle_holds(int limit);
    for (int c = 0; c < limit && (protocol.any_hold() || !links_quiet()) && !hung(); c++) begin
      @(posedge envs[0].vif.clk);
    end
  endtask

  task wait_idle(longint limit, string what);
    longint start = cycle;
    while ((!idle() || !links_quiet()) && !hung()) begin
      @(posedge envs[0].vif.clk);
      if (cycle - start > limit) begin
        envs[0].hung = 1'b1;
        tb_log::error($sformatf("%s: traffic not drained after %0d cycles", what, limit));
        foreach (envs[i]) begin
          tb_log::info($sformatf("instance %0d:", i));
          envs[i].report_outstanding();
        end
        foreach (monitors[l]) begin
          tb_log::info(monitors[l][0].summary());
          tb_log::info(monitors[l][1].summary());
        end
      end
    end
  endtask

  // every node shares the reset, asserted inside a cycle and released after an edge
  task assert_reset(int offset);
    @(posedge envs[0].vif.clk);
    repeat (offset) #1;
    foreach (envs[i]) envs[i].vif.rst_n = 1'b0;
    reset_count++;
    foreach (envs[i]) envs[i].reset_count++;
    forget_fences();
  endtask

  task release_reset();
    @(posedge envs[0].vif.clk);
    #(DRIVE_DELAY + 1);
    foreach (envs[i]) envs[i].vif.rst_n = 1'b1;
  endtask

  task reset_tree(int cycles, int offset);
    assert_reset(offset);
    repeat (cycles - 1) @(posedge envs[0].vif.clk);
    release_reset();
  endtask

  // the fences a reset caught are dropped with their requests
  function void forget_fences();
    tb_tree_fence kept[$];
    foreach (fences[f]) if (fences[f].item.accept_cycle < 0) kept.push_back(fences[f]);
    fences = kept;
  endfunction

  function void set_rates(int valid_percent, int ready_percent);
    foreach (envs[i]) envs[i].set_rates(valid_percent, ready_percent);
  endfunction

  function void set_memory(int latency_min, int latency_max);
    foreach (envs[i]) begin
      envs[i].axi.latency_min = latency_min;
      envs[i].axi.latency_max = latency_max;
    end
  endfunction

  function void set_credit_delay(int link, int down_delay, int up_delay);
    if (down_delay > LINK_MAX_DELAY || up_delay > LINK_MAX_DELAY) begin
      tb_log::error($sformatf("test setup: credit delay beyond %0d", LINK_MAX_DELAY));
      return;
    end
    links[link].down_delay = down_delay;
    links[link].up_delay   = up_delay;
  endfunction

  // Flits of each class wait delay to delay + spread cycles, at least one while the line is on.
  // The line is changed only while it is empty, because a change could reorder the flits in it.
  function void set_flit_delay(int link, bit upward, int request_delay, int request_spread,
                               int response_delay, int response_spread, bit classes_apart);
    tb_flit_line line = lines[link][upward];
    bit on = request_delay + request_spread + response_delay + response_spread != 0;
    if (!line.empty()) begin
      tb_log::error($sformatf(
                    "test setup: flit delay of link %0d changed with flits on the way", link));
      return;
    end
    if (request_delay + request_spread > LINK_MAX_DELAY ||
        response_delay + response_spread > LINK_MAX_DELAY ||
        (on && (request_delay < 1 || response_delay < 1))) begin
      tb_log::error($sformatf(
                    "test setup: flit delay of link %0d outside 1 to %0d", link, LINK_MAX_DELAY));
      return;
    end
    line.fixed[CLASS_REQUEST] = request_delay;
    line.spread[CLASS_REQUEST] = request_spread;
    line.fixed[CLASS_RESPONSE] = response_delay;
    line.spread[CLASS_RESPONSE] = response_spread;
    line.classes_apart = classes_apart;
    if (upward) links[link].up_line_on = on;
    else links[link].down_line_on = on;
  endfunction

  function void final_check();
    protocol.final_check();
    foreach (monitors[l]) begin
      if (!monitors[l][0].quiet() || !monitors[l][1].quiet())
        tb_log::error($sformatf("link %0d: credits not all returned at the end", l));
    end
  endfunction

  function void report();
    foreach (envs[i]) begin
      tb_log::info($sformatf("instance %0d:", i));
      envs[i].sb.report();
      tb_log::info($sformatf(
                   "%0d memory reads, %0d requests past the bound before growth, %0d past the grown bound",
                   envs[i].axi.reads,
                   slow_items[i].size(),
                   late_count[i]
                   ));
      foreach (slow_items[i][k]) begin
        tb_item item = slow_items[i][k];
        longint answer = item.valid_cycle < 0 ? cycle : item.valid_cycle;
        tb_log::info($sformatf(
                     "  %s core %0d %s accepted in cycle %0d, valid in cycle %0d, %0d covering fences in flight, the last in cycle %0d",
                     item.late_reported ? "late:" : "slow:",
                     item.core,
                     item.name,
                     item.accept_cycle,
                     item.valid_cycle,
                     covering_fences(
                         i, item.req, item.accept_cycle, answer
                     ),
                     last_covering(
                         i, item.req, item.accept_cycle, answer
                     )
                     ));
      end
    end
    foreach (monitors[l]) begin
      tb_log::info(monitors[l][0].summary());
      tb_log::info(monitors[l][1].summary());
    end
    tb_log::info(held.summary());
    tb_log::info($sformatf(
                 "%0d cycles, %0d broadcast fences answered", cycle, protocol.answered_count));
  endfunction
endclass
