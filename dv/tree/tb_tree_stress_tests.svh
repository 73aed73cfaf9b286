// shared by the flood and walk-mix tests
class tb_tree_stress_test extends tb_bcast_random_test;
  // cycles from a hold message on a link to the stop of new fences at either end
  localparam int HOLD_REACH = 4;

  // a hold change waits this long at most for a response credit on a link without delay
  localparam int HOLD_CREDIT_WAIT = 4;

  // applies an instance holds from taking them to forwarding their dones
  localparam int APPLY_ROOM = 32;

  tb_tree_fence vm_fences[$];
  int fence_vms[$];
  int peak_tags[NUM_INSTANCES];
  int peak_applies[2];
  bit room_reported[2];
  longint holds_checked;
  longint checked_until;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    foreach (peak_tags[i]) peak_tags[i] = 0;
    foreach (peak_applies[n]) begin
      peak_applies[n]  = 0;
      room_reported[n] = 1'b0;
    end
    holds_checked = 0;
    checked_until = 0;
  endfunction

  function bit vm_busy(int vm);
    foreach (fence_vms[f]) if (fence_vms[f] == vm) return 1'b1;
    return 1'b0;
  endfunction

  // At most one remap per VM (per host space) is pending until its fence is answered, so these
  // tests keep the VS and G-stage changes of a VM apart, which bcast_random mixes.
  virtual function void issue_fence(int node, int core, int broadcast_percent);
    int form = rng.below(NUM_FORMS);
    int space = random_space(guest_form(form));
    int vm = guest_form(form) ? g_of[space] : space;
    longint unsigned va = random_page(space);
    bit broadcast = rng.percent(broadcast_percent);
    string name = $sformatf(
        "fence %0d %s %s from instance %0d",
        fenced,
        broadcast ? "broadcast" : "local",
        form_name(
            form
        ),
        node
    );
    longint unsigned leaf = covered_leaf(form, space, va);
    bit remapped = 1'b0;
    tb_tree_fence fence;
    fenced++;
    if (broadcast && rng.percent(
            70
        ) && leaf != NO_ADDRESS && !busy_leaves.exists(
            leaf
        ) && !vm_busy(
            vm
        )) begin
      remap(form, space, va, name);
      remapped = 1'b1;
    end
    fence = tree.fence(node, core, fence_request(form, space, va, broadcast), name);
    if (remapped) begin
      busy_leaves[leaf] = leaf;
      leaf_fences.push_back(fence);
      fence_leaves.push_back(leaf);
      vm_fences.push_back(fence);
      fence_vms.push_back(vm);
    end
  endfunction

  virtual function void release_leaves();
    tb_tree_fence kept_fences[$];
    int kept_vms[$];
    super.release_leaves();
    foreach (vm_fences[f])
    if (!vm_fences[f].answered && tree.tracks(vm_fences[f])) begin
      kept_fences.push_back(vm_fences[f]);
      kept_vms.push_back(fence_vms[f]);
    end
    vm_fences = kept_fences;
    fence_vms = kept_vms;
  endfunction

  // broadcast fences accepted and not yet answered, per origin
  function void watch_tags();
    int open[NUM_INSTANCES];
    foreach (open[i]) open[i] = 0;
    foreach (tree.fences[f])
    if (tree.fences[f].broadcast && tree.fences[f].accepted && !tree.fences[f].answered)
      open[tree.fences[f].origin]++;
    foreach (open[i]) if (open[i] > peak_tags[i]) peak_tags[i] = open[i];
    watch_applies();
  endfunction

  // The root holds an apply from its send on link 0 to the done on link 0. The middle node holds
  // one from its arrival to the done it forwards on link 2, and up to SDN_CREDITS more wait in its
  // receive buffer. Leaves are not counted, because a leaf may free its entry at its ack.
  function void watch_applies();
    int held [2] = '{0, 0};
    int limit[2] = '{APPLY_ROOM, APPLY_ROOM + int'(SDN_CREDITS)};
    foreach (tree.protocol.fences[f]) begin
      tb_bcast fence = tree.protocol.fences[f];
      if (fence.apply_cycle[0] >= 0 && fence.done_cycle[0] < 0) held[0]++;
      if (fence.apply_cycle[0] >= 0 && fence.done_cycle[2] < 0) held[1]++;
    end
    foreach (held[n]) begin
      if (held[n] > peak_applies[n]) peak_applies[n] = held[n];
      if (held[n] > limit[n] && !room_reported[n]) begin
        room_reported[n] = 1'b1;
        tb_log::error($sformatf(
                      "cycle %0d: instance %0d holds %0d applies without their dones, at most %0d",
                      tree.cycle,
                      n,
                      held[n],
                      limit[n]
                      ));
      end
    end
  endfunction

  // A raised hold on a link holds every new core fence at its receiver from HOLD_REACH cycles
  // after the rise arrives until the fall arrives. The sender is held as well, but it may take
  // fences from the cycle in which its own view falls, and its fall message can then wait for a
  // credit. The sender is therefore checked only on links that return credits at once and pass
  // flits on the wires, up to HOLD_REACH + HOLD_CREDIT_WAIT cycles before the fall. Spans that rose
  // before the last call were checked by it.
  function void check_hold_spans(string what);
    foreach (LINK_PARENT[l])
    for (int direction = 0; direction < 2; direction++) begin
      bit upward = direction[0];
      int receiver = upward ? LINK_PARENT[l] : LINK_CHILD[l];
      int sender = upward ? LINK_CHILD[l] : LINK_PARENT[l];
      longint reach = longint'(HOLD_REACH);
      longint margin = reach + longint'(HOLD_CREDIT_WAIT);
      bit check_sender = upward ? tree.links[l].up_delay == 0 && !tree.links[l].up_line_on :
          tree.links[l].down_delay == 0 && !tree.links[l].down_line_on;
      longint sent[$];
      longint arrived[$];
      hold_spans(tree.protocol.hold_cycle[l][upward], tree.protocol.hold_value[l][upward], sent);
      hold_spans(tree.protocol.hold_arrived[l][upward], tree.protocol.hold_value[l][upward],
                 arrived);
      for (int k = 0; k + 1 < sent.size(); k += 2) begin
        if (sent[k] < checked_until) continue;
        holds_checked++;
        if (k + 1 < arrived.size())
          check_span(what, receiver, l, upward, arrived[k], arrived[k+1], arrived[k] + reach,
                     arrived[k+1] - 1);
        if (check_sender)
          check_span(what, sender, l, upward, sent[k], sent[k+1], sent[k] + reach,
                     sent[k+1] - margin);
      end
    end
    checked_until = tree.cycle + 1;
  endfunction

  // rise and fall cycles in pairs, a hold still raised ending after this cycle
  function void hold_spans(longint cycles[$], bit values[$], ref longint spans[$]);
    longint rise = -1;
    foreach (cycles[h]) begin
      if (values[h]) rise = cycles[h];
      else if (rise >= 0) begin
        spans.push_back(rise);
        spans.push_back(cycles[h]);
        rise = -1;
      end
    end
    if (rise >= 0) begin
      spans.push_back(rise);
      spans.push_back(tree.cycle + 1);
    end
  endfunction

  function void check_span(string what, int node, int link, bit upward, longint rise, longint fall,
                           longint first, longint last);
    foreach (tree.effects[node][e]) begin
      tb_fence_event effect = tree.effects[node][e];
      if (effect.flit.msg != SDN_MSG_REQUEST) continue;
      if (effect.cycle < first || effect.cycle > last) continue;
      tb_log::error($sformatf(
                    "%s: instance %0d took a core fence in cycle %0d while link %0d %s carried a raised hold from cycle %0d to %0d: %s",
                    what,
                    node,
                    effect.cycle,
                    link,
                    upward ? "up" : "down",
                    rise,
                    fall,
                    describe_flit(
                        effect.flit
                    )
                    ));
    end
  endfunction

  // one fence enters the fence unit per cycle, so no two core fences of an instance share a
  // handshake cycle
  function void check_one_per_cycle(string what);
    foreach (tree.effects[node]) begin
      longint last = -1;
      foreach (tree.effects[node][e]) begin
        tb_fence_event effect = tree.effects[node][e];
        if (effect.flit.msg != SDN_MSG_REQUEST) continue;
        if (effect.cycle == last)
          tb_log::error($sformatf(
                        "%s: instance %0d took two core fences in cycle %0d", what, node, last));
        last = effect.cycle;
      end
    end
  endfunction

  // holds on the links since the test began, as a cover count
  function int hold_rises();
    int count = 0;
    foreach (LINK_PARENT[l])
    for (int d = 0; d < 2; d++)
    foreach (tree.protocol.hold_value[l][d][h]) if (tree.protocol.hold_value[l][d][h]) count++;
    return count;
  endfunction
endclass

// every core of every instance floods broadcast fences past the 16 tags while the links return
// credits slowly and translation cores hold their responses back
class tb_bcast_flood_test extends tb_tree_stress_test;
  localparam int FENCE_CORES = 4;
  localparam int BURST = 5;
  localparam int HOLD_MIN = 60;
  localparam int HOLD_MAX = 300;
  localparam int STARVE_DELAY = 40;

  int phase_fences;
  longint slowest;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 4000;
    fences = 1000000;
    phase_fences = 120;
    slowest = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("requests=%d", requests));
    void'($value$plusargs("phase_fences=%d", phase_fences));
  endfunction

  virtual function void build();
    build_world(3, 2, 2, 32);
  endfunction

  // cores 0 to 3 fence and take every response, cores 4 to 7 translate and hold responses back
  function void set_core_rates();
    foreach (tree.envs[i])
    foreach (tree.envs[i].cores[c]) begin
      tree.envs[i].cores[c].valid_percent = 100;
      tree.envs[i].cores[c].ready_percent = c < FENCE_CORES ? 100 : rng.range(5, 40);
    end
  endfunction

  task phase(string name, int delays[NUM_LINKS][2]);
    int issued = 0;
    int phase_sent = 0;
    int phase_requests = requests / 3;
    longint hold_end[NUM_INSTANCES];
    longint starved_before[NUM_LINKS][2][SDN_CLASSES];
    tb_tree_fence started[$];

    drain_tree({"before ", name});
    foreach (delays[l]) tree.set_credit_delay(l, delays[l][0], delays[l][1]);
    foreach (LINK_PARENT[l])
      for (int d = 0; d < 2; d++)
        for (int c = 0; c < SDN_CLASSES; c++)
          starved_before[l][d][c] = tree.monitors[l][d].starved_cycles[c];
    set_core_rates();
    foreach (hold_end[i]) hold_end[i] = 0;
    tb_log::info($sformatf("flood phase %s", name));

    // every fence core of every instance offers its burst in the same cycle
    for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = 0; c < FENCE_CORES; c++)
        for (int n = 0; n < BURST; n++) begin
          issue_fence(i, c, 100);
          started.push_back(tree.fences[$]);
          issued++;
        end

    while ((issued < phase_fences || phase_sent < phase_requests) && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        for (int c = 0; c < FENCE_CORES; c++)
        if (issued < phase_fences && tree.envs[i].cores[c].queue.size() < 2 && rng.percent(
                10
            )) begin
          issue_fence(i, c, 85);
          issued++;
        end
        for (int c = FENCE_CORES; c < NUM_CORES; c++)
        if (phase_sent < phase_requests && tree.envs[i].cores[c].queue.size() < 2) begin
          void'(tree.send(i, c, random_translation(), $sformatf("request %0d", sent)));
          sent++;
          phase_sent++;
        end

        // core 7 holds its responses for a while now and then
        if (tree.cycle == hold_end[i]) tree.envs[i].cores[7].ready_percent = rng.range(5, 40);
        else if (tree.cycle > hold_end[i] && rng.percent(1)) begin
          hold_end[i] = tree.cycle + longint'(rng.range(HOLD_MIN, HOLD_MAX));
          tree.envs[i].cores[7].ready_percent = 0;
        end
      end
      release_leaves();
      watch_tags();
      watch_overlap();
      @(posedge tree.envs[0].vif.clk);
    end
    foreach (tree.envs[i]) tree.envs[i].cores[7].ready_percent = 100;
    drain_tree(name);
    check_hold_spans(name);

    foreach (started[f])
      if (started[f].answered && started[f].completion > slowest) slowest = started[f].completion;
    // credits returned within a few cycles need not run out
    foreach (LINK_PARENT[l])
      for (int d = 0; d < 2; d++)
        if (delays[l][d] >= STARVE_DELAY)
          for (int c = 0; c < SDN_CLASSES; c++)
            if (tree.monitors[l][d].starved_cycles[c] == starved_before[l][d][c])
              tb_log::error($sformatf(
                            "cover: %s never ran out of class %0d credit in flood phase %s",
                            tree.monitors[l][d].name,
                            c,
                            name
                            ));
  endtask

  virtual task body();
    int delays[NUM_LINKS][2];
    tree.set_memory(1, 12);

    delays = '{'{64, 64}, '{64, 64}, '{64, 64}};
    phase("every link at the longest credit delay", delays);
    delays = '{'{64, 8}, '{8, 64}, '{40, 40}};
    phase("mixed credit delays", delays);
    delays = '{'{0, 0}, '{0, 0}, '{0, 0}};
    phase("no credit delay", delays);

    tree.set_rates(100, 100);
    final_sweep();
    check_hold_spans("final sweep");
    check_one_per_cycle("flood");
    foreach (peak_tags[i]) begin
      tb_log::measure($sformatf("bcast_flood_peak_open_fences_%0d", i), $sformatf(
                      "%0d", peak_tags[i]));
      if (peak_tags[i] < int'(SDN_TAGS))
        tb_log::error($sformatf(
                      "cover: instance %0d had at most %0d broadcast fences open, %0d tags in use required",
                      i,
                      peak_tags[i],
                      SDN_TAGS
                      ));
    end
    tb_log::measure("bcast_flood_burst_completion_max", $sformatf("%0d", slowest));
    tb_log::measure("bcast_flood_peak_applies_root", $sformatf("%0d", peak_applies[0]));
    tb_log::measure("bcast_flood_peak_applies_middle", $sformatf("%0d", peak_applies[1]));
    tb_log::info($sformatf(
                 "%0d translations, %0d fences, %0d hold spans checked", sent, fenced, holds_checked
                 ));
  endtask
endclass

// local and broadcast fences of every form over long nested walks, then a restart hold raised
// under streams of broadcast context fences from the other instances
class tb_bcast_walk_mix_test extends tb_tree_stress_test;
  localparam int LATENCY_MIN = 20;
  localparam int LATENCY_MAX = 60;
  localparam int STREAM_PERIOD = 24;

  int walk_space;
  longint unsigned walk_pages[$];
  int next_page;
  int stream_misses;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 2000;
    fences = 200;
    next_page = 0;
    stream_misses = 3;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("stream_misses=%d", stream_misses));
  endfunction

  virtual function void build();
    int g;
    build_world(3, 2, 2, 48);
    walk_space = guest_space(9, 9, PAGE_4K, g);
    g_of[walk_space] = g;
    for (int p = 0; p < 64; p++) begin
      longint unsigned va = dkt_dpi_map_random(walk_space, PAGE_4K, VS_RWX);
      check_address(va, "a walk page");
      if (va != NO_ADDRESS && dkt_dpi_cover(walk_space, va, PAGE_4K, G_RWX) >= 0)
        walk_pages.push_back(va);
    end
    pages[walk_space] = walk_pages;
  endfunction

  function core_req_t fresh_miss();
    longint unsigned va = walk_pages[next_page%walk_pages.size()];
    next_page++;
    return request(walk_space, va + 64'h20, ACC_LOAD);
  endfunction

  // Cold misses one after another at the victim while cores 6 and 7 of every other instance
  // broadcast context fences of the walking VM, and the rest of the tree keeps translating.
  task stream(int victim);
    int forms[3] = '{
        4 * GROUP_HFENCE_VVMA + 0,
        4 * GROUP_SFENCE_GUEST + 0,
        4 * GROUP_HFENCE_GVMA + 1
    };
    string name = $sformatf("broadcast stream over walks at instance %0d", victim);
    int rises_before = hold_rises();
    int misses = 0;
    int issued = 0;
    longint start = tree.cycle;
    int step;
    tb_item miss = null;

    while (misses < stream_misses && !tree.hung()) begin
      if (miss == null || miss.answered) begin
        miss = tree.send(victim, 0, fresh_miss(), $sformatf("miss %0d under %s", misses, name));
        misses++;
      end
      step = int'((tree.cycle - start) % longint'(STREAM_PERIOD));
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        if (i != victim)
          for (int c = 6; c < NUM_CORES; c++)
          if (step == (c - 6) * STREAM_PERIOD / 2 && tree.envs[i].cores[c].queue.size() == 0) begin
            int form = forms[rng.below(3)];
            void'(tree.fence(
                i,
                c,
                fence_request(
                    form, walk_space, random_page(walk_space), 1'b1
                ),
                $sformatf(
                    "%s %0d: %s from instance %0d", name, issued, form_name(form), i)
            ));
            issued++;
          end
        for (int c = 1; c < 6; c++)
        if (tree.envs[i].cores[c].queue.size() < 1 && rng.percent(30)) begin
          void'(tree.send(i, c, random_translation(), $sformatf("request %0d", sent)));
          sent++;
        end
      end
      @(posedge tree.envs[0].vif.clk);
    end
    drain_tree(name);
    tb_log::info($sformatf(
                 "%s: %0d misses, %0d broadcast fences, %0d hold rises on the links",
                 name,
                 misses,
                 issued,
                 hold_rises() - rises_before
                 ));
    if (hold_rises() == rises_before)
      tb_log::error($sformatf("cover: %s raised no restart hold on the links", name));
  endtask

  virtual task body();
    tree.set_memory(LATENCY_MIN, LATENCY_MAX);
    foreach (tree.envs[i]) tree.envs[i].randomize_rates();

    // every form, local and broadcast, over walks that each take hundreds of cycles
    traffic(64'h7fff_ffff_ffff, 60, 50);
    drain_tree("walk mix");
    check_hold_spans("walk mix");

    tree.set_rates(100, 100);
    tree.set_memory(40, 40);
    stream(3);
    stream(0);
    stream(2);
    check_hold_spans("broadcast streams");
    check_one_per_cycle("walk mix");

    tree.set_memory(1, 12);
    final_sweep();
    tb_log::info($sformatf(
                 "%0d translations, %0d fences, %0d hold spans checked", sent, fenced, holds_checked
                 ));
  endtask
endclass

// the root reaches its room of APPLY_ROOM applies while one child is slow to ack, and every
// fence completes once that child acks again
class tb_bcast_apply_room_test extends tb_tree_stress_test;
  localparam int FLOOD_CYCLES = 2000;
  localparam int FLOOD_CORES = 4;

  longint room_cycles;
  int phase_peak;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 1000000;
    fences   = 1000000;
  endfunction

  virtual function void build();
    build_world(3, 2, 2, 32);
  endfunction

  // applies sent on link 0 whose done has not been sent on it
  function int root_held();
    int held = 0;
    foreach (tree.protocol.fences[f])
    if (tree.protocol.fences[f].apply_cycle[0] >= 0 && tree.protocol.fences[f].done_cycle[0] < 0)
      held++;
    return held;
  endfunction

  // Fence cores of every instance but the quiet one broadcast without pause, and the other
  // cores translate, for FLOOD_CYCLES.
  task flood(int quiet, ref tb_tree_fence started[$]);
    longint stop = tree.cycle + longint'(FLOOD_CYCLES);
    while (tree.cycle < stop && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        if (i == quiet) continue;
        for (int c = NUM_CORES - FLOOD_CORES; c < NUM_CORES; c++)
        if (tree.envs[i].cores[c].queue.size() < 2) begin
          issue_fence(i, c, 100);
          started.push_back(tree.fences[$]);
        end
        for (int c = 1; c < NUM_CORES - FLOOD_CORES; c++)
        if (tree.envs[i].cores[c].queue.size() < 1 && rng.percent(20)) begin
          void'(tree.send(i, c, random_translation(), $sformatf("request %0d", sent)));
          sent++;
        end
      end
      release_leaves();
      watch_tags();
      begin
        int held = root_held();
        if (held > phase_peak) phase_peak = held;
        if (held == APPLY_ROOM) room_cycles++;
      end
      @(posedge tree.envs[0].vif.clk);
    end
  endtask

  task settle(string name, ref tb_tree_fence started[$], input longint released);
    longint last = released;
    drain_tree(name);
    foreach (started[f])
      if (!started[f].answered)
        tb_log::error($sformatf("%s: %s never answered", name, started[f].item.name));
      else if (started[f].item.valid_cycle > last) last = started[f].item.valid_cycle;
    tb_log::info($sformatf(
                 "%s: %0d broadcast fences, the last answered %0d cycles after the release",
                 name,
                 started.size(),
                 last - released
                 ));
  endtask

  function void check_room(string name, string label, bit required);
    tb_log::measure($sformatf("bcast_apply_room_%s_root_peak", label), $sformatf("%0d", phase_peak
                    ));
    tb_log::measure($sformatf("bcast_apply_room_%s_cycles_full", label), $sformatf(
                    "%0d", room_cycles));
    if (required && phase_peak < APPLY_ROOM)
      tb_log::error($sformatf(
                    "cover: the root held at most %0d applies in phase %s, %0d required",
                    phase_peak,
                    name,
                    APPLY_ROOM
                    ));
  endfunction

  // A core of the held instance keeps a translation response on its port, so no apply
  // completes there and no ack leaves it until the core takes the response. The held
  // instance stops taking applies after its own limits, so the root need not reach its room.
  task held_response(int node, string label);
    string name = $sformatf("response held in instance %0d", node);
    tb_tree_fence started[$];
    tb_item held;
    longint released;

    drain_tree({"before ", name});
    tree.set_rates(100, 100);
    room_cycles = 0;
    phase_peak = 0;
    held = tree.send(node, 0, random_translation(), {"held by ", name});
    tree.envs[node].cores[0].ready_percent = 0;
    while (held.valid_cycle < 0 && !tree.hung()) @(posedge tree.envs[0].vif.clk);
    tb_log::info($sformatf("apply room phase %s", name));

    flood(node, started);
    released = tree.cycle;
    tree.envs[node].cores[0].ready_percent = 100;
    settle(name, started, released);
    check_room(name, label, 1'b0);
  endtask

  // Credits for flits up a link return only after LINK_MAX_DELAY cycles, so its child sends
  // four acks in that time.
  task slow_credit(int link, string label);
    string name = $sformatf("credits up link %0d returned after %0d cycles", link, LINK_MAX_DELAY);
    tb_tree_fence started[$];
    longint released;

    drain_tree({"before ", name});
    tree.set_rates(100, 100);
    room_cycles = 0;
    phase_peak  = 0;
    tree.set_credit_delay(link, 0, LINK_MAX_DELAY);
    tb_log::info($sformatf("apply room phase %s", name));

    flood(-1, started);
    released = tree.cycle;
    settle(name, started, released);
    tree.set_credit_delay(link, 0, 0);
    check_room(name, label, 1'b1);
  endtask

  virtual task body();
    tree.set_memory(1, 12);
    held_response(3, "held_leaf");
    held_response(2, "held_child");
    slow_credit(1, "slow_credit");
    final_sweep();
    tb_log::info($sformatf("%0d translations, %0d fences", sent, fenced));
  endtask
endclass
