// a translation sent by the stall test, with the page it asked for
class tb_stall_request;
  int node;
  int space;
  tb_item item;

  function new(int instance_index, int space_index, tb_item request);
    node  = instance_index;
    space = space_index;
    item  = request;
  endfunction
endclass

// the table change made for one broadcast fence
class tb_stall_change;
  tb_tree_fence fence;
  int version;
  bit kills_context;
  int space;
  longint unsigned va;
  bit steered;
  bit offer_held;
  int held_core;
  longint held_from;
  tb_stall_request probes[$];
  tb_bcast seen;
  longint sought;

  function new(tb_tree_fence made, int changed, bit context_fence, int space_index,
               longint unsigned address);
    fence = made;
    version = changed;
    kills_context = context_fence;
    space = space_index;
    va = address;
    steered = 1'b0;
    offer_held = 1'b0;
    held_core = -1;
    held_from = -1;
    seen = null;
    sought = -1;
  endfunction
endclass

// broadcast fences of every form while cores hold core_resp_ready_i low, at the origin and in
// other instances, with translations on every instance and slow credits on the links
class tb_bcast_stall_test extends tb_tree_stress_test;
  localparam int LOW_MIN = 100;
  localparam int LOW_MAX = 1500;
  localparam int TOGGLE_MIN = 20;
  localparam int TOGGLE_MAX = 400;
  localparam int HIGH_MIN = 20;
  localparam int HIGH_MAX = 300;
  localparam int LONG_EXTRA = 1000;

  localparam int PROBE_CORE = 5;
  localparam int ORIGIN_CLOSE_FIRST = 2;
  localparam int ORIGIN_CLOSE_LAST = 4;
  localparam int REMOTE_CLOSE_LAST = 8;
  localparam int PROBE_IDS_OUTSIDE = 8;
  localparam int PROBE_IDS_REMOTE = 12;
  localparam int PROBE_IDS_STEER = 3;
  localparam int PROBE_QUICK = 8;

  localparam int MODE_LOW = 0;
  localparam int MODE_TOGGLE = 1;
  localparam int MODE_HIGH = 2;

  int phase_cycles;
  bit stalling[NUM_INSTANCES][NUM_CORES];
  int stall_mode[NUM_INSTANCES][NUM_CORES];
  longint stall_until[NUM_INSTANCES][NUM_CORES];
  bit toggle_level[NUM_INSTANCES][NUM_CORES];

  tb_stall_request watched[$];
  tb_stall_change changes[$];
  tb_stall_change steered[NUM_INSTANCES];
  bit steering;

  // cover counts
  int bcast_forms_seen[NUM_FORMS];
  longint aimed_fences;
  longint old_answers;
  longint held_across;
  longint origin_held;
  longint remote_stalled;
  longint release_checked;
  longint watched_until;
  longint origin_close;
  longint remote_close;

  // measured figures
  longint release_answer_max;
  longint origin_old_offset_max;
  longint remote_old_offset_max;
  longint local_completion_max;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 1000000;
    fences = 1000000;
    phase_cycles = 3000;
    foreach (bcast_forms_seen[f]) bcast_forms_seen[f] = 0;
    aimed_fences = 0;
    old_answers = 0;
    held_across = 0;
    origin_held = 0;
    remote_stalled = 0;
    release_checked = 0;
    watched_until = 0;
    origin_close = 0;
    remote_close = 0;
    release_answer_max = 0;
    origin_old_offset_max = -1000;
    remote_old_offset_max = -1000;
    local_completion_max = 0;
    foreach (steered[i]) steered[i] = null;
    steering = 1'b0;
    foreach (stalling[i, c]) begin
      stalling[i][c] = 1'b0;
      stall_mode[i][c] = MODE_HIGH;
      stall_until[i][c] = 0;
      toggle_level[i][c] = 1'b0;
    end
  endfunction

  virtual function void configure();
    void'($value$plusargs("phase_cycles=%d", phase_cycles));
  endfunction

  // few pages, so that held responses and remaps often meet on one page
  virtual function void build();
    build_world(2, 2, 2, 8);
  endfunction

  // stall pattern
  function void start_stall(int node, int core);
    stalling[node][core] = 1'b1;
    stall_mode[node][core] = MODE_HIGH;
    stall_until[node][core] = tree.cycle;
  endfunction

  function void stop_stalls(int ready_percent);
    foreach (stalling[i, c]) begin
      stalling[i][c] = 1'b0;
      tree.envs[i].cores[c].ready_percent = ready_percent;
    end
  endfunction

  function void step_stalls();
    foreach (stalling[i, c]) begin
      if (!stalling[i][c]) continue;
      if (tree.cycle >= stall_until[i][c]) begin
        int pick = rng.below(10);
        if (stall_mode[i][c] != MODE_LOW && pick < 5) begin
          stall_mode[i][c]  = MODE_LOW;
          stall_until[i][c] = tree.cycle + longint'(rng.range(LOW_MIN, LOW_MAX));
        end else if (pick < 8) begin
          stall_mode[i][c]  = MODE_TOGGLE;
          stall_until[i][c] = tree.cycle + longint'(rng.range(TOGGLE_MIN, TOGGLE_MAX));
        end else begin
          stall_mode[i][c]  = MODE_HIGH;
          stall_until[i][c] = tree.cycle + longint'(rng.range(HIGH_MIN, HIGH_MAX));
        end
      end
      toggle_level[i][c] = !toggle_level[i][c];
      case (stall_mode[i][c])
        MODE_LOW: tree.envs[i].cores[c].ready_percent = 0;
        MODE_TOGGLE: tree.envs[i].cores[c].ready_percent = toggle_level[i][c] ? 100 : 0;
        default: tree.envs[i].cores[c].ready_percent = 100;
      endcase
    end
  endfunction

  function bit instance_low(int node);
    foreach (stalling[node][c])
    if (stalling[node][c] && stall_mode[node][c] == MODE_LOW) return 1'b1;
    return 1'b0;
  endfunction

  // Core 5 of every instance mostly looks up the page of the newest open change, its own
  // instance's first, so that lookups are handshaken all around the handshake, apply and ack
  // of its fence. Around a steered context fence it looks up only that page.
  function void translate(int node, int core);
    int space = random_space(rng.percent(70));
    longint unsigned va = random_page(space) + longint'(rng.below(512) * 8);
    int pick = rng.below(10);
    tb_item item;
    tb_stall_request entry;
    tb_stall_change aim = core == PROBE_CORE ? steer_target(node) : null;
    if (core == PROBE_CORE && !probe_room(node, aim)) return;
    if (aim != null) begin
      space = aim.space;
      va = (aim.va & ~64'hfff) + longint'(rng.below(512) * 8);
      pick = 0;
    end else if (core == PROBE_CORE && changes.size() > 0 && rng.percent(80)) begin
      tb_stall_change target = changes[$];
      foreach (changes[k]) if (changes[k].fence.origin == node) target = changes[k];
      space = target.space;
      va = (target.va & ~64'hfff) + longint'(rng.below(512) * 8);
      pick = 0;
    end
    item = tree.send(
        node,
        core,
        request(
            space, va, pick < 6 ? ACC_LOAD : (pick < 9 ? ACC_STORE : ACC_EXEC)
        ),
        $sformatf(
            "request %0d", sent)
    );
    entry = new(node, space, item);
    watched.push_back(entry);
    if (aim != null) aim.probes.push_back(entry);
    sent++;
  endfunction

  // a translation response that waits on its port with ready low
  function tb_stall_request held_request();
    tb_stall_request held[$];
    foreach (watched[k])
    if (watched[k].item.valid_cycle >= 0 && !watched[k].item.answered) held.push_back(watched[k]);
    if (held.size() == 0) return null;
    return held[rng.below(held.size())];
  endfunction

  // Half the fences aim at the page of a response held on some port, so that the rule on old
  // answers after retirement is met often. The remap follows the rules of the stress tests.
  function void stall_fence(int node, int core, bit broadcast);
    tb_stall_request aimed = rng.percent(50) ? held_request() : null;
    int form;
    int space;
    longint unsigned va;
    int vm;
    longint unsigned leaf;
    string name;
    tb_tree_fence fence;
    int first_version = dkt_dpi_version();
    bit remapped = 1'b0;

    if (aimed != null) begin
      bit guest = 1'b0;
      foreach (guest_spaces[s]) if (guest_spaces[s] == aimed.space) guest = 1'b1;
      form  = guest ? 4 + rng.below(NUM_FORMS - 4) : rng.below(4);
      space = aimed.space;
      va    = aimed.item.req.rs1;
      aimed_fences++;
    end else begin
      form  = rng.below(NUM_FORMS);
      space = random_space(guest_form(form));
      va    = random_page(space);
    end
    vm = guest_form(form) ? g_of[space] : space;
    leaf = covered_leaf(form, space, va);
    name = $sformatf(
        "fence %0d %s %s from instance %0d core %0d%s",
        fenced,
        broadcast ? "broadcast" : "local",
        form_name(
            form
        ),
        node,
        core,
        aimed != null ? " on a held page" : ""
    );
    fenced++;
    if (broadcast && leaf != NO_ADDRESS && !busy_leaves.exists(leaf) && !vm_busy(vm)) begin
      remap(form, space, va, name);
      remapped = 1'b1;
    end
    fence = tree.fence(node, core, fence_request(form, space, va, broadcast), name);
    if (broadcast) bcast_forms_seen[form]++;
    if (!remapped) return;
    busy_leaves[leaf] = leaf;
    leaf_fences.push_back(fence);
    fence_leaves.push_back(leaf);
    vm_fences.push_back(fence);
    fence_vms.push_back(vm);
    if (dkt_dpi_version() != first_version + 1)
      tb_log::error($sformatf(
                    "test setup: %s made %0d table changes, one expected",
                    name,
                    dkt_dpi_version() - first_version
                    ));
    else if (dkt_dpi_covers(pack_request(fence.item.req), leaf, dkt_dpi_peek(leaf)) == 0)
      tb_log::error({"test setup: the model finds the change of ", name, " outside its fence"});
    else begin
      tb_stall_change change = new(fence, dkt_dpi_version(), context_form(form), space, va);
      changes.push_back(change);
      if (steering && change.kills_context && steered[node] == null) begin
        change.steered = 1'b1;
        change.offer_held = 1'b1;
        change.held_core = core;
        change.held_from = tree.cycle;
        steered[node] = change;
        tree.envs[node].cores[core].valid_percent = 0;
      end
    end
  endfunction

  // checks on answers from before a change
  function tb_bcast link_fence(tb_tree_fence fence);
    foreach (tree.protocol.fences[f])
    if (tree.protocol.fences[f].item == fence.item) return tree.protocol.fences[f];
    return null;
  endfunction

  // the cycle by which the instance has applied the fence, below the root its ack and at the
  // root its first done
  function longint applied_by(tb_bcast seen, int node);
    longint first = -1;
    if (node != ROOT_INSTANCE) return seen.ack_cycle[link_above(node)];
    foreach (LINK_PARENT[l])
    if (LINK_PARENT[l] == ROOT_INSTANCE && seen.done_cycle[l] >= 0 &&
        (first < 0 || seen.done_cycle[l] < first))
      first = seen.done_cycle[l];
    return first;
  endfunction

  function longint apply_arrival(tb_bcast seen, int node);
    if (node != ROOT_INSTANCE) return seen.apply_cycle[link_above(node)];
    return seen.apply_cycle[link_toward(ROOT_INSTANCE, LINK_CHILD[0])];
  endfunction

  // The response is old for a change when it equals the translation of the tables just before
  // the change and differs from the one just after. While the fence of a change is open no other
  // change of its VM is made, so the two views differ by that change alone.
  function void check_answer(tb_stall_request entry);
    tb_item item = entry.item;
    foreach (changes[k]) begin
      tb_stall_change change = changes[k];
      tb_tree_fence fence = change.fence;
      tb_bcast seen;
      core_resp_t old_view;
      core_resp_t new_view;
      int refs;
      bit old;
      longint offset;
      longint mark;
      longint arrival;
      if (fence.item.answered && item.answer_cycle > fence.item.answer_cycle) continue;
      old_view = model_response(item.req, change.version - 1, refs);
      new_view = model_response(item.req, change.version, refs);
      if (old_view == new_view) continue;
      old = item.resp == old_view;

      // old answers after retirement
      if (old) begin
        old_answers++;
        if (fence.item.accept_cycle >= 0 && item.answer_cycle > fence.item.accept_cycle)
          held_across++;
        if (fence.item.valid_cycle >= 0 && item.answer_cycle >= fence.item.valid_cycle)
          tb_log::error($sformatf(
                        "instance %0d core %0d %s: answer from before the change of %s accepted in cycle %0d, the fence was answered in cycle %0d (valid on instance %0d core %0d)",
                        entry.node,
                        item.core,
                        item.name,
                        fence.item.name,
                        item.answer_cycle,
                        fence.item.valid_cycle,
                        fence.origin,
                        fence.item.core
                        ));
      end
      if (!change.kills_context || fence.item.accept_cycle < 0) continue;

      // take-effect at the origin
      if (entry.node == fence.origin) begin
        offset = item.accept_cycle - fence.item.accept_cycle;
        if (offset >= longint'(ORIGIN_CLOSE_FIRST) && offset <= longint'(ORIGIN_CLOSE_LAST))
          origin_close++;
        if (!old) continue;
        if (offset > origin_old_offset_max) origin_old_offset_max = offset;
        if (offset >= 2)
          tb_log::error($sformatf(
                        "instance %0d core %0d %s: handshaken %0d cycles after %s, answered from the tables before its change",
                        entry.node,
                        item.core,
                        item.name,
                        offset,
                        fence.item.name
                        ));
        continue;
      end

      // take-effect of the apply elsewhere, bounded by the ack or done of the instance
      seen = link_fence(fence);
      if (seen == null) continue;
      mark = applied_by(seen, entry.node);
      arrival = apply_arrival(seen, entry.node);
      if (mark >= 0 && item.accept_cycle > mark &&
          item.accept_cycle <= mark + longint'(REMOTE_CLOSE_LAST))
        remote_close++;
      if (!old) continue;
      if (arrival >= 0 && item.accept_cycle - arrival > remote_old_offset_max)
        remote_old_offset_max = item.accept_cycle - arrival;
      if (mark >= 0 && item.accept_cycle > mark)
        tb_log::error($sformatf(
                      "instance %0d core %0d %s: handshaken in cycle %0d, after the instance sent the %s of %s in cycle %0d, answered from the tables before its change",
                      entry.node,
                      item.core,
                      item.name,
                      item.accept_cycle,
                      entry.node == ROOT_INSTANCE ? "done" : "ack",
                      fence.item.name,
                      mark
                      ));
    end
  endfunction

  function void check_answers();
    tb_stall_request kept[$];
    tb_stall_change  open[$];
    foreach (watched[k])
    if (watched[k].item.answered) check_answer(watched[k]);
    else kept.push_back(watched[k]);
    watched = kept;

    // a change whose fence answer has been accepted is bound by the model from then on
    foreach (changes[k])
    if (!changes[k].fence.item.answered || changes[k].fence.item.answer_cycle + 2 >= tree.cycle)
      open.push_back(changes[k]);
    changes = open;
  endfunction

  function void watch_fences();
    longint now = tree.cycle;
    foreach (tree.fences[f]) begin
      tb_tree_fence fence = tree.fences[f];
      bit other_low = 1'b0;
      if (!fence.broadcast || fence.item.accept_cycle <= watched_until ||
          fence.item.accept_cycle > now)
        continue;
      foreach (tree.envs[i]) if (i != fence.origin && instance_low(i)) other_low = 1'b1;
      if (other_low) remote_stalled++;
    end
    watched_until = now;
  endfunction

  // steering of the probe cores

  // the ack or done of a steered fence's apply in another instance, once sent
  function longint remote_mark(tb_stall_change change, int node);
    if (change.seen == null && change.sought != tree.cycle) begin
      change.sought = tree.cycle;
      for (int f = tree.protocol.fences.size() - 1; f >= 0 && change.seen == null; f--)
      if (tree.protocol.fences[f].item == change.fence.item) change.seen = tree.protocol.fences[f];
    end
    if (change.seen == null) return -1;
    return applied_by(change.seen, node);
  endfunction

  function bit remote_open(tb_stall_change change, int node);
    longint mark = remote_mark(change, node);
    return mark < 0 || tree.cycle <= mark + longint'(REMOTE_CLOSE_LAST);
  endfunction

  // An origin looks up the page of its own steered change from the fence's offer until a few
  // cycles after its handshake. Another instance looks up the page of a steered fence already
  // handshaken elsewhere until a few cycles after it has applied it.
  function tb_stall_change steer_target(int node);
    if (steered[node] != null) return steered[node];
    for (int k = changes.size() - 1; k >= 0; k--)
    if (changes[k].steered && changes[k].fence.origin != node &&
        changes[k].fence.item.accept_cycle >= 0 && !changes[k].fence.item.answered &&
        remote_open(
            changes[k], node
        ))
      return changes[k];
    return null;
  endfunction

  // Lookups of a killed page were seen to walk for up to a thousand cycles, so the probe core
  // uses only some of its request ids outside the lookups close to a steered fence, and fewer
  // close to an apply than close to the fence at its origin. Before the handshake of its own
  // steered fence it keeps at most PROBE_IDS_STEER in use, because the instance looks up every
  // reached translation again and new lookups were seen to wait behind them.
  function bit probe_room(int node, tb_stall_change aim);
    tb_core_agent probe = tree.envs[node].cores[PROBE_CORE];
    int used = probe.in_flight() + probe.queue.size() + (probe.current != null ? 1 : 0);
    int limit = PROBE_IDS_OUTSIDE;
    if (aim != null && aim.fence.origin == node)
      limit = aim.fence.item.accept_cycle >= 0 ? NUM_REQ_IDS : PROBE_IDS_STEER;
    else if (aim != null && aim.fence.origin != node && remote_mark(aim, node) >= 0)
      limit = PROBE_IDS_REMOTE;
    return used < limit;
  endfunction

  // A steered fence is offered once the probe core has drained to its few lookups and a lookup
  // of the page has hit, so that the lookups around the handshake hit until the take-effect.
  // It waits at most the longest low stretch.
  function void offer_steered();
    foreach (steered[i]) begin
      tb_stall_change change = steered[i];
      tb_core_agent probe = tree.envs[i].cores[PROBE_CORE];
      bit warm = 1'b0;
      if (change == null || !change.offer_held) continue;
      foreach (change.probes[p])
      if (change.probes[p].item.answered)
        warm = change.probes[p].item.answer_cycle - change.probes[p].item.accept_cycle <=
            longint'(PROBE_QUICK);
      if (!steering || (warm && probe.in_flight() < PROBE_IDS_STEER) ||
          tree.cycle - change.held_from >= longint'(LOW_MAX)) begin
        change.offer_held = 1'b0;
        tree.envs[i].cores[change.held_core].valid_percent = 100;
      end
    end
  endfunction

  function void end_steering();
    foreach (steered[i])
    if (steered[i] != null && steered[i].fence.item.accept_cycle >= 0 &&
        tree.cycle > steered[i].fence.item.accept_cycle + longint'(REMOTE_CLOSE_LAST))
      steered[i] = null;
  endfunction

  // lookups close to the take-effect of a steered fence, at its origin or after an apply, that
  // are not answered yet
  function bit close_open(tb_stall_change change);
    int origin = change.fence.origin;
    longint fence_accept = change.fence.item.accept_cycle;
    if (tree.cycle <= fence_accept + longint'(ORIGIN_CLOSE_LAST)) return 1'b1;
    foreach (tree.envs[i]) if (i != origin && remote_open(change, i)) return 1'b1;
    foreach (change.probes[p]) begin
      tb_item item = change.probes[p].item;
      longint mark;
      if (item.answered || item.accept_cycle < 0) continue;
      if (change.probes[p].node == origin) begin
        if (item.accept_cycle >= fence_accept + longint'(ORIGIN_CLOSE_FIRST) &&
            item.accept_cycle <= fence_accept + longint'(ORIGIN_CLOSE_LAST))
          return 1'b1;
        continue;
      end
      mark = remote_mark(change, change.probes[p].node);
      if (item.accept_cycle > mark && item.accept_cycle <= mark + longint'(REMOTE_CLOSE_LAST))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lookups handshaken after a context fence takes effect miss and walk again, often for
  // hundreds of cycles. A stalling core therefore holds ready low after it broadcast a steered
  // fence until the lookups close to its take-effect are answered, for at most the longest low
  // stretch, so that the fence's answer comes after them.
  function void hold_answers();
    foreach (changes[k]) begin
      tb_stall_change change = changes[k];
      tb_item fence = change.fence.item;
      if (!change.steered || fence.accept_cycle < 0 || fence.answered ||
          !stalling[change.fence.origin][fence.core] ||
          tree.cycle - fence.accept_cycle > longint'(LOW_MAX))
        continue;
      if (close_open(change)) tree.envs[change.fence.origin].cores[fence.core].ready_percent = 0;
    end
  endfunction

  task step();
    step_stalls();
    hold_answers();
    release_leaves();
    watch_tags();
    watch_fences();
    @(posedge tree.envs[0].vif.clk);
    check_answers();
    offer_steered();
    end_steering();
  endtask

  // Every request open at the release is answered within the response bound of the release,
  // grown for translations by their covering fences, once no core holds a response back.
  task release_all(string name, ref tb_tree_fence started[$]);
    longint released;
    longint phase_last = 0;
    tb_stall_request open[$];
    tb_tree_fence waiting[$];
    steering = 1'b0;
    offer_steered();
    stop_stalls(100);
    foreach (tree.envs[i]) tree.envs[i].set_rates(100, 100);
    released = tree.cycle;
    foreach (watched[k]) if (!watched[k].item.answered) open.push_back(watched[k]);
    foreach (tree.fences[f]) if (tree.fences[f].accepted) waiting.push_back(tree.fences[f]);
    while (!(tree.idle() && tree.links_quiet()) && !tree.hung() &&
           tree.cycle - released < 4 * env.response_bound() + 20000)
      step();
    drain_tree(name);
    foreach (open[k]) begin
      tb_item item = open[k].item;
      longint after = item.valid_cycle - released;
      if (item.valid_cycle < 0) continue;
      release_checked++;
      if (after > tree.grown_bound(open[k].node, item))
        tb_log::error($sformatf(
                      "%s: instance %0d core %0d %s answered %0d cycles after every core took responses again, bound %0d",
                      name,
                      open[k].node,
                      item.core,
                      item.name,
                      after,
                      tree.grown_bound(
                          open[k].node, item
                      )
                      ));
    end
    foreach (waiting[f]) begin
      longint after = waiting[f].item.valid_cycle - released;
      if (waiting[f].item.valid_cycle < 0) continue;
      release_checked++;
      if (after > release_answer_max) release_answer_max = after;
      if (after > phase_last) phase_last = after;
      if (after > env.response_bound())
        tb_log::error($sformatf(
                      "%s: %s answered %0d cycles after every core took responses again, bound %0d",
                      name,
                      waiting[f].item.name,
                      after,
                      env.response_bound()
                      ));
    end
    foreach (started[f]) begin
      if (!started[f].answered)
        tb_log::error($sformatf("%s: %s never answered", name, started[f].item.name));
      else if (started[f].broadcast && started[f].item.answer_cycle > started[f].item.valid_cycle)
        origin_held++;
    end
    tb_log::info($sformatf(
                 "%s: released in cycle %0d, the last open fence answered %0d cycles later",
                 name,
                 released,
                 phase_last
                 ));
  endtask

  // the spans of the phase that ends are checked under the credit delays they ran with
  function void set_delays(int delays[NUM_LINKS][2]);
    check_hold_spans("stall");
    foreach (delays[l]) tree.set_credit_delay(l, delays[l][0], delays[l][1]);
  endfunction

  function void check_starved(string name, int delays[NUM_LINKS][2],
                              longint starved_before[NUM_LINKS][2]);
    foreach (LINK_PARENT[l])
    for (int d = 0; d < 2; d++)
    if (delays[l][d] >= 40 && tree.monitors[l][d].starved_cycles[CLASS_REQUEST] +
            tree.monitors[l][d].starved_cycles[CLASS_RESPONSE] == starved_before[l][d])
      tb_log::error($sformatf(
                    "cover: %s never ran out of credit in phase %s", tree.monitors[l][d].name, name
                    ));
  endfunction

  function void mark_starved(output longint starved_before[NUM_LINKS][2]);
    foreach (LINK_PARENT[l])
    for (int d = 0; d < 2; d++)
    starved_before[l][d] = tree.monitors[l][d].starved_cycles[CLASS_REQUEST] +
            tree.monitors[l][d].starved_cycles[CLASS_RESPONSE];
  endfunction

  // Cores 6 and 7 of every instance broadcast and stall their own responses, cores 0 to 5
  // translate with ready at 50 to 100%.
  task origin_phase(string name, int delays[NUM_LINKS][2]);
    tb_tree_fence started[$];
    longint starved[NUM_LINKS][2];
    longint stop;
    drain_tree({"before ", name});
    set_delays(delays);
    mark_starved(starved);
    tb_log::info($sformatf("stall phase %s", name));
    foreach (tree.envs[i])
      foreach (tree.envs[i].cores[c]) begin
        tree.envs[i].cores[c].valid_percent = 100;
        tree.envs[i].cores[c].ready_percent = c == PROBE_CORE ? 100 : rng.range(50, 100);
        if (c >= 6) start_stall(i, c);
      end
    steering = 1'b1;
    stop = tree.cycle + longint'(phase_cycles);
    while (tree.cycle < stop && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        for (int c = 0; c < 6; c++) if (tree.envs[i].cores[c].queue.size() < 2) translate(i, c);
        for (int c = 6; c < NUM_CORES; c++)
        if (tree.envs[i].cores[c].queue.size() == 0) begin
          if (rng.percent(5)) begin
            stall_fence(i, c, rng.percent(90));
            started.push_back(tree.fences[$]);
          end else if (rng.percent(20)) translate(i, c);
        end
      end
      step();
    end
    release_all(name, started);
    check_starved(name, delays, starved);
  endtask

  // Every core of the stalled instance translates under the stall pattern and core 7 also
  // broadcasts. Cores 6 and 7 of the other instances broadcast and take every response.
  task remote_phase(string name, int stalled, int delays[NUM_LINKS][2]);
    tb_tree_fence started[$];
    longint starved[NUM_LINKS][2];
    longint stop;
    drain_tree({"before ", name});
    set_delays(delays);
    mark_starved(starved);
    tb_log::info($sformatf("stall phase %s", name));
    foreach (tree.envs[i])
      foreach (tree.envs[i].cores[c]) begin
        tree.envs[i].cores[c].valid_percent = 100;
        tree.envs[i].cores[c].ready_percent = c >= 6 || c == PROBE_CORE ? 100 : rng.range(60, 100);
        if (i == stalled) start_stall(i, c);
      end
    steering = 1'b1;
    stop = tree.cycle + longint'(phase_cycles);
    while (tree.cycle < stop && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        int fence_from = i == stalled ? 7 : 6;
        for (int c = 0; c < fence_from; c++)
        if (tree.envs[i].cores[c].queue.size() < 2) translate(i, c);
        for (int c = fence_from; c < NUM_CORES; c++)
        if (tree.envs[i].cores[c].queue.size() == 0 && rng.percent(i == stalled ? 2 : 5)) begin
          stall_fence(i, c, rng.percent(90));
          started.push_back(tree.fences[$]);
        end
      end
      step();
    end
    release_all(name, started);
    check_starved(name, delays, starved);
  endtask

  // hold changes that the stalled instance sent up, the OR of its own and its children's
  function void show_holds(string name, int stalled, longint first);
    int link = link_above(stalled);
    int shown = 0;
    if (link < 0) return;
    foreach (tree.protocol.hold_cycle[link][1][h])
    if (tree.protocol.hold_cycle[link][1][h] >= first && shown < 16) begin
      shown++;
      tb_log::info($sformatf(
                   "%s: instance %0d sent hold %0d in cycle %0d",
                   name,
                   stalled,
                   tree.protocol.hold_value[link][1][h],
                   tree.protocol.hold_cycle[link][1][h]
                   ));
    end
  endfunction

  // Every core of the stalled instance holds ready low for longer than the response bound, and
  // core 7 there broadcasts when stalled_fences is set. The other instances translate and fence
  // locally with every response taken. A local fence takes effect in its own instance only, so
  // one handshaken a response bound or more before the stall ends must be answered before it
  // ends. Fences held at the port by the restart hold are counted, not failed, because the hold
  // lasts until the translations that raised it are answered.
  task long_phase(string name, string label, int stalled, bit stalled_fences);
    tb_tree_fence started[$];
    tb_tree_fence local_fences[$];
    longint offered[$];
    longint stop;
    longint length = env.response_bound() + longint'(LONG_EXTRA);
    longint holds_before = tree.protocol.holds_raised;
    longint longest = 0;
    longint slowest = 0;
    int held_to_end = 0;
    drain_tree({"before ", name});
    tb_log::info($sformatf("stall phase %s, %0d cycles", name, length));
    foreach (tree.envs[i])
      foreach (tree.envs[i].cores[c]) begin
        tree.envs[i].cores[c].valid_percent = 100;
        tree.envs[i].cores[c].ready_percent = i == stalled ? 0 : 100;
      end
    stop = tree.cycle + length;
    while (tree.cycle < stop && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        int fence_from = i == stalled ? 7 : 6;
        for (int c = 0; c < fence_from; c++)
        if (tree.envs[i].cores[c].queue.size() < 2) translate(i, c);
        if (i == stalled && !stalled_fences) continue;
        for (int c = fence_from; c < NUM_CORES; c++)
        if (tree.envs[i].cores[c].queue.size() == 0 && tree.envs[i].cores[c].current == null &&
            rng.percent(
                2
            )) begin
          stall_fence(i, c, i == stalled);
          if (i == stalled) started.push_back(tree.fences[$]);
          else begin
            local_fences.push_back(tree.fences[$]);
            offered.push_back(tree.cycle);
          end
        end
      end
      step();
    end
    foreach (local_fences[f]) begin
      tb_item item = local_fences[f].item;
      if (item.valid_cycle >= 0 && item.valid_cycle - item.accept_cycle > slowest)
        slowest = item.valid_cycle - item.accept_cycle;
      if (item.accept_cycle < 0 || item.accept_cycle > stop - env.response_bound()) continue;
      if (item.valid_cycle < 0 || item.valid_cycle >= stop)
        tb_log::error($sformatf(
                      "%s: %s handshaken in cycle %0d not answered before the stall ended in cycle %0d",
                      name,
                      item.name,
                      item.accept_cycle,
                      stop
                      ));
    end
    show_holds(name, stalled, stop - length);

    // No fence takes effect in a quiet stalled leaf, so nothing there is restarted or looked up
    // again, and it has no children whose hold it could pass on.
    if (!stalled_fences && link_above(stalled) >= 0 && CHILD_PRESENT[stalled] == '0)
      foreach (tree.protocol.hold_cycle[link_above(
          stalled
      )][1][h])
        if (tree.protocol.hold_cycle[link_above(
                stalled
            )][1][h] >= stop - length && tree.protocol.hold_value[link_above(
                stalled
            )][1][h])
          tb_log::error($sformatf(
                        "%s: instance %0d raised the restart hold in cycle %0d with no fence taking effect in it",
                        name,
                        stalled,
                        tree.protocol.hold_cycle[link_above(
                            stalled
                        )][1][h]
                        ));
    release_all(name, started);

    foreach (local_fences[f]) begin
      tb_item item = local_fences[f].item;
      if (!local_fences[f].answered) begin
        tb_log::error($sformatf("%s: %s never answered", name, item.name));
        continue;
      end
      if (item.accept_cycle - offered[f] > longest) longest = item.accept_cycle - offered[f];
      if (item.accept_cycle >= stop && offered[f] < stop - longint'(LONG_EXTRA)) held_to_end++;
    end
    if (slowest > local_completion_max) local_completion_max = slowest;
    tb_log::info($sformatf(
                 "%s: %0d restart holds raised on the links, %0d local fences in the other instances, %0d of them offered %0d or more cycles before the stall ended and handshaken only after it, longest wait at the port %0d cycles, slowest answer %0d cycles after its handshake",
                 name,
                 tree.protocol.holds_raised - holds_before,
                 local_fences.size(),
                 held_to_end,
                 LONG_EXTRA,
                 longest,
                 slowest
                 ));
    tb_log::measure($sformatf("bcast_stall_local_port_wait_max_%s", label), $sformatf("%0d", longest
                    ));
    tb_log::measure($sformatf("bcast_stall_local_held_to_stall_end_%s", label), $sformatf(
                    "%0d", held_to_end));
  endtask

  virtual task body();
    int delays[NUM_LINKS][2];
    tree.set_memory(1, 12);

    delays = '{'{64, 8}, '{8, 64}, '{40, 40}};
    origin_phase("origin cores stall, mixed credit delays", delays);
    delays = '{'{0, 0}, '{0, 0}, '{0, 0}};
    origin_phase("origin cores stall, no credit delay", delays);
    delays = '{'{20, 64}, '{0, 0}, '{64, 20}};
    remote_phase("leaf 3 stalls", 3, delays);
    delays = '{'{64, 0}, '{40, 40}, '{0, 64}};
    remote_phase("root stalls", 0, delays);
    delays = '{'{0, 0}, '{0, 0}, '{0, 0}};
    remote_phase("middle node stalls", 1, delays);
    long_phase("leaf 2 holds every response and stays quiet", "quiet", 2, 1'b0);
    long_phase("leaf 2 holds every response and broadcasts", "fencing", 2, 1'b1);

    tree.set_rates(100, 100);
    final_sweep();
    check_hold_spans("stall");
    check_one_per_cycle("stall");

    tb_log::measure("bcast_stall_answer_after_release_max", $sformatf("%0d", release_answer_max));
    tb_log::measure("bcast_stall_local_completion_max_long_stall", $sformatf(
                    "%0d", local_completion_max));
    tb_log::measure("bcast_stall_origin_last_old_handshake", $sformatf("%0d", origin_old_offset_max
                    ));
    tb_log::measure("bcast_stall_remote_last_old_handshake_after_apply", $sformatf(
                    "%0d", remote_old_offset_max));
    tb_log::info($sformatf(
                 "%0d translations, %0d fences (%0d aimed at held pages), %0d old answers, %0d accepted after their fence's handshake, %0d broadcasts answered to a stalled core, %0d broadcasts handshaken while another instance stalled, %0d requests checked after a release",
                 sent,
                 fenced,
                 aimed_fences,
                 old_answers,
                 held_across,
                 origin_held,
                 remote_stalled,
                 release_checked
                 ));
    foreach (bcast_forms_seen[f])
      if (bcast_forms_seen[f] == 0)
        tb_log::error($sformatf("cover: no broadcast %s was issued", form_name(f)));
    if (held_across == 0)
      tb_log::error("cover: no old answer was held across the handshake of its fence");
    if (origin_held == 0) tb_log::error("cover: no broadcast answer waited on a stalled core");
    tb_log::info($sformatf(
                 "lookups of a changed page handshaken 2 to 4 cycles after its context fence at the origin: %0d, up to 8 cycles after the ack or done elsewhere: %0d",
                 origin_close,
                 remote_close
                 ));
    if (origin_close == 0)
      tb_log::error("cover: no lookup of a changed page met the take-effect of its context fence");
    if (remote_close == 0)
      tb_log::error("cover: no lookup of a changed page followed closely on the ack of its apply");
    if (remote_stalled == 0)
      tb_log::error("cover: no broadcast was handshaken while another instance stalled");
  endtask
endclass
