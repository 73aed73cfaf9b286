// a cold walk in one instance while a broadcast fence from another remaps its page, with the
// fence handshake swept over the walk
class tb_bcast_fill_race_test extends tb_tree_test;
  localparam int LATENCY = 12;
  int race_space;
  longint unsigned race_pages[$];
  int next_page;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    next_page = 0;
  endfunction

  virtual function void build();
    int g;
    build_world(1, 1, 1, 4);
    race_space = guest_space(9, 9, PAGE_4K, g);
    g_of[race_space] = g;
    for (int p = 0; p < 400; p++) begin
      longint unsigned va = dkt_dpi_map_random(race_space, PAGE_4K, VS_RWX);
      check_address(va, "a race page");
      if (va != NO_ADDRESS && dkt_dpi_cover(race_space, va, PAGE_4K, G_RWX) >= 0)
        race_pages.push_back(va);
    end
    pages[race_space] = race_pages;
  endfunction

  function longint unsigned fresh_page();
    longint unsigned va = race_pages[next_page%race_pages.size()];
    next_page++;
    return va;
  endfunction

  // walk time of a cold page in the remote instance, with no fence
  task calibrate(int remote, output longint walk);
    tb_item item = tree.send(remote, 0, request(race_space, fresh_page(), ACC_LOAD), "calibration");
    drain_tree("calibration");
    walk = item.valid_cycle - item.accept_cycle;
  endtask

  task race(int remote, int origin, int form, longint delay);
    longint unsigned va = fresh_page();
    core_req_t load = request(race_space, va, ACC_LOAD);
    string name = $sformatf(
        "%s from instance %0d, %0d cycles into a walk at instance %0d",
        form_name(
            form
        ),
        origin,
        delay,
        remote
    );
    tb_item walk = tree.send(remote, 0, load, {"walk raced by ", name});
    tb_tree_fence fence;
    while (walk.accept_cycle < 0 && !tree.hung()) @(posedge tree.envs[0].vif.clk);
    tree.wait_cycles(int'(delay));
    remap(form, race_space, va, name);
    fence = tree.fence(origin, 0, fence_request(form, race_space, va, 1'b1), name);
    drain_tree(name);

    // no instance holds the raced fill after the answer
    for (int i = 0; i < NUM_INSTANCES; i++) begin
      void'(tree.send(i, 1, load, {"load after ", name}));
      void'(tree.send(i, 0, load, {"reload after ", name}));
    end
    drain_tree({"check after ", name});
  endtask

  virtual task body();
    int remotes[4] = '{3, 2, 0, 1};
    int origins[4] = '{2, 3, 3, 0};
    int forms[3] = '{
        4 * GROUP_HFENCE_VVMA + 3,
        4 * GROUP_SFENCE_GUEST + 0,
        4 * GROUP_HFENCE_GVMA + 3
    };
    tree.set_rates(100, 100);
    tree.set_memory(LATENCY, LATENCY);
    foreach (remotes[r]) begin
      longint walk;
      calibrate(remotes[r], walk);
      tb_log::info($sformatf("cold walk at instance %0d: %0d cycles", remotes[r], walk));

      // coarse over the whole walk, then every cycle around its end
      for (longint d = 0; d < walk; d += walk / 8 + 1)
      race(remotes[r], origins[r], forms[int'(d)%3], d);
      for (longint d = walk - 12; d <= walk + 4; d++)
      if (d >= 0) race(remotes[r], origins[r], forms[int'(d)%3], d);
    end
  endtask
endclass

// a remote core holds an old covered response with ready low: the broadcast fence must wait
// for it, and complete within the bound once ready rises
class tb_bcast_covered_response_test extends tb_tree_test;
  localparam int HOLD = 200;
  localparam int BOUND = 64;
  longint slowest;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    slowest = 0;
  endfunction

  virtual function void build();
    build_world(2, 2, 1, 16);
  endfunction

  task hold_case(int holder, int origin, bit broadcast, int form);
    int space = random_space(1'b1);
    longint unsigned va = random_page(space) + 64'h40;
    core_req_t load = request(space, va, ACC_LOAD);
    string name = $sformatf(
        "%s %s from instance %0d, instance %0d core 2 holding",
        broadcast ? "broadcast" : "local",
        form_name(
            form
        ),
        origin,
        holder
    );
    tb_item held;
    tb_tree_fence fence;
    longint released;

    void'(tree.send(holder, 2, load, {"warm-up before ", name}));
    drain_tree({"warm-up before ", name});

    // an l1 hit that waits on the port with ready low, and a second one behind it
    tree.envs[holder].cores[2].ready_percent = 0;
    held = tree.send(holder, 2, load, {"held response of ", name});
    void'(tree.send(holder, 2, load, {"response behind the held one of ", name}));
    while (held.valid_cycle < 0 && !tree.hung()) @(posedge tree.envs[0].vif.clk);

    remap(form, space, va, name);
    fence = tree.fence(origin, 0, fence_request(form, space, va, broadcast), name);
    tree.wait_cycles(HOLD);
    if (fence.item.valid_cycle >= 0)
      tb_log::error($sformatf(
                    "%s: answered in cycle %0d while the covered response waited unaccepted",
                    name,
                    fence.item.valid_cycle
                    ));

    tree.envs[holder].cores[2].ready_percent = 100;
    released = tree.cycle;
    while (!fence.answered && !tree.hung() && tree.cycle - released < 4 * env.response_bound())
      @(posedge tree.envs[0].vif.clk);
    if (fence.answered) begin
      longint after = fence.item.valid_cycle - released;
      if (after > slowest) slowest = after;
      tb_log::info($sformatf("%s: answered %0d cycles after ready rose", name, after));
      if (after > longint'(BOUND))
        tb_log::error($sformatf(
                      "%s: answered %0d cycles after ready rose, at most %0d", name, after, BOUND));
    end
    drain_tree(name);

    // every instance and core answers from the new tables
    for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = 1; c < 4; c++) void'(tree.send(i, c, load, {"load after ", name}));
    drain_tree({"check after ", name});
    if (!broadcast) begin
      void'(tree.fence(origin, 0, fence_request(form, space, va, 1'b1), {"cover ", name}));
      drain_tree({"cover after ", name});
    end
  endtask

  virtual task body();
    int holders[4] = '{3, 2, 0, 1};
    int origins[4] = '{2, 3, 3, 0};
    int forms[3] = '{
        4 * GROUP_HFENCE_VVMA + 3,
        4 * GROUP_SFENCE_GUEST + 0,
        4 * GROUP_HFENCE_GVMA + 1
    };
    tree.set_rates(100, 100);
    tree.set_memory(1, 6);
    foreach (holders[h]) foreach (forms[f]) hold_case(holders[h], origins[h], 1'b1, forms[f]);

    // the origin's own instance, and a local fence
    hold_case(1, 1, 1'b1, forms[0]);
    hold_case(3, 3, 1'b0, forms[0]);
    tb_log::measure("bcast_completion_after_ready_rise_max", $sformatf("%0d", slowest));
  endtask
endclass

// repeated fences from one core must not keep another core's miss from being answered
class tb_restart_limit_test extends tb_tree_test;
  localparam int LATENCY = 40;
  localparam int PERIOD = 30;
  localparam int BYSTANDER_PERIOD = 50;
  localparam int STREAM_EXTRA_WALKS = 4;

  // two link hops with credits returned at once
  localparam int HOLD_REACH = 16;
  int walk_space;
  longint unsigned walk_pages[$];
  int next_page;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    next_page = 0;
  endfunction

  virtual function void build();
    int g;
    build_world(1, 1, 1, 4);
    walk_space = guest_space(9, 9, PAGE_4K, g);
    g_of[walk_space] = g;
    for (int p = 0; p < 32; p++) begin
      longint unsigned va = dkt_dpi_map_random(walk_space, PAGE_4K, VS_RWX);
      check_address(va, "a walk page");
      if (va != NO_ADDRESS && dkt_dpi_cover(walk_space, va, PAGE_4K, G_RWX) >= 0)
        walk_pages.push_back(va);
    end
    pages[walk_space] = walk_pages;
  endfunction

  // the link direction on which the hold of the victim's instance leaves it
  function void hold_link(int victim, output int link, output bit upward);
    link   = link_above(victim);
    upward = 1'b1;
    if (link < 0) begin
      link   = link_toward(victim, LINK_CHILD[0]);
      upward = 1'b0;
    end
  endfunction

  // Every new fence of every core is held while the hold is raised. The hold takes effect in the
  // victim's instance before it leaves on the link and reaches the others within HOLD_REACH
  // cycles, and its fall leaves the victim within 4 cycles, so handshakes in those margins pass.
  function void check_held(string name, int victim, int link, bit upward, longint start,
                           tb_tree_fence fences[$]);
    longint rise = -1;
    longint spans[$];
    foreach (tree.protocol.hold_cycle[link][upward][h]) begin
      longint when = tree.protocol.hold_cycle[link][upward][h];
      if (when < start) continue;
      if (tree.protocol.hold_value[link][upward][h]) rise = when;
      else if (rise >= 0) begin
        spans.push_back(rise);
        spans.push_back(when);
        rise = -1;
      end
    end
    if (rise >= 0) begin
      spans.push_back(rise);
      spans.push_back(tree.cycle);
    end
    foreach (fences[f]) begin
      longint taken = fences[f].item.accept_cycle;
      longint reach = fences[f].origin == victim ? 0 : longint'(HOLD_REACH);
      for (int k = 0; k + 1 < spans.size(); k += 2)
      if (taken >= spans[k] + reach && taken <= spans[k+1] - 4)
        tb_log::error($sformatf(
                      "%s: instance %0d core %0d %s handshaken in cycle %0d while the restart hold was raised from cycle %0d to %0d",
                      name,
                      fences[f].origin,
                      fences[f].item.core,
                      fences[f].item.name,
                      taken,
                      spans[k],
                      spans[k+1]
                      ));
    end
  endfunction

  function int rises_since(int link, bit upward, longint start);
    int count = 0;
    foreach (tree.protocol.hold_cycle[link][upward][h])
    if (tree.protocol.hold_cycle[link][upward][h] >= start && tree.protocol.hold_value[link][upward][h])
      count++;
    return count;
  endfunction

  // Fencers issue a covering fence every PERIOD cycles until the miss is answered, and a core of
  // a bystander instance fences another VM, which the hold must stop as well. The walk that
  // raised the hold answers its requests once it ends, so the hold may rise only once.
  task stream(string name, int victim, core_req_t miss, int fencers[$], bit broadcast, int form,
              bit address_form);
    tb_item item;
    longint start;
    longint stop;
    int issued = 0;
    longint longest_hold = 0;
    tb_tree_fence open[$];
    longint offered[$];
    int link;
    bit upward;
    int bystander = victim == 2 ? 1 : 2;
    int other_space = guest_spaces[0];

    hold_link(victim, link, upward);
    item = tree.send(victim, 0, miss, {"miss under ", name});
    while (item.accept_cycle < 0 && !tree.hung()) @(posedge tree.envs[0].vif.clk);
    start = tree.cycle;
    // a run length only, the tree checks the miss against its bound
    stop = start + env.response_bound() +
        (longint'(RESTART_LIMIT) + longint'(STREAM_EXTRA_WALKS)) * 24 * (longint'(env.axi.response_bound()) + 8);
    while (!item.answered && !tree.hung() && tree.cycle < stop) begin
      if (rises_since(link, upward, start) > 1) begin
        tb_log::error($sformatf(
                      "%s: restart hold raised again in cycle %0d before the miss accepted in cycle %0d was answered",
                      name,
                      tree.protocol.hold_cycle[link][upward][$],
                      start
                      ));
        break;
      end
      foreach (fencers[f])
      if ((tree.cycle - start) % longint'(PERIOD) == longint'(f) * longint'(PERIOD) / longint'(fencers.size()) &&
          tree.envs[fencers[f]].cores[1].queue.size() == 0) begin
        open.push_back(tree.fence(
                       fencers[f],
                       1,
                       fence_request(
                           form, walk_space, miss.rs1, broadcast
                       ),
                       $sformatf(
                           "%s %0d", name, issued)
                       ));
        offered.push_back(tree.cycle);
        issued++;
      end
      if ((tree.cycle - start) % longint'(BYSTANDER_PERIOD) == 0 &&
          tree.envs[bystander].cores[3].queue.size() == 0) begin
        open.push_back(tree.fence(
                       bystander,
                       3,
                       fence_request(
                           4 * GROUP_HFENCE_VVMA, other_space, random_page(other_space), 1'b0
                       ),
                       $sformatf(
                           "%s bystander %0d", name, issued)
                       ));
        offered.push_back(tree.cycle);
      end
      if (address_form && tree.envs[victim].cores[2].queue.size() == 0)
        void'(tree.send(victim, 2, miss, {"repeat of the miss under ", name}));
      @(posedge tree.envs[0].vif.clk);
    end

    if (!item.answered)
      tb_log::info($sformatf(
                   "%s: miss not answered when the stream stopped %0d cycles after its acceptance, %0d fences issued",
                   name,
                   tree.cycle - start,
                   issued
                   ));
    drain_tree(name);

    // the hold shows as fences waiting at the port
    foreach (open[f])
      if (open[f].item.accept_cycle > 0 && open[f].item.accept_cycle - offered[f] > longest_hold)
        longest_hold = open[f].item.accept_cycle - offered[f];
    if (item.answered)
      tb_log::info($sformatf(
                   "%s: miss answered after %0d cycles with %0d covering fences meanwhile, %0d fences issued, longest wait at the port %0d",
                   name,
                   item.valid_cycle - item.accept_cycle,
                   tree.covering_fences(
                       victim, item.req, start, item.valid_cycle
                   ),
                   issued,
                   longest_hold
                   ));
    if (rises_since(link, upward, start) == 0)
      tb_log::error($sformatf("cover: %s raised no restart hold on the links", name));
    if (item.answered)
      tb_log::measure($sformatf("restart_limit_miss_latency_%s", name), $sformatf(
                      "%0d", item.valid_cycle - item.accept_cycle));
    check_held(name, victim, link, upward, start, open);
  endtask

  function core_req_t fresh_miss();
    longint unsigned va = walk_pages[next_page%walk_pages.size()];
    next_page++;
    return request(walk_space, va + 64'h10, ACC_LOAD);
  endfunction

  virtual task body();
    int fencers[$];
    tree.set_rates(100, 100);
    tree.set_memory(LATENCY, LATENCY);

    // local context fences in the walking instance
    fencers = '{3};
    stream("local_sfence_x0_x0", 3, fresh_miss(), fencers, 1'b0, 4 * GROUP_SFENCE_GUEST + 0, 1'b0);
    fencers = '{0};
    stream("local_vvma_x0_x0_root", 0, fresh_miss(), fencers, 1'b0, 4 * GROUP_HFENCE_VVMA + 0,
           1'b0);

    // broadcast context fences from one core of another instance
    fencers = '{1};
    stream("bcast_vvma_x0_x0", 3, fresh_miss(), fencers, 1'b1, 4 * GROUP_HFENCE_VVMA + 0, 1'b0);

    // broadcast address fences from two instances on a page that a third keeps missing
    fencers = '{1, 2};
    stream("bcast_vvma_va_two_origins", 3, fresh_miss(), fencers, 1'b1, 4 * GROUP_HFENCE_VVMA + 2,
           1'b1);
  endtask
endclass

// reset of the whole tree in mid-broadcast, with a fence and a translation offered in the first
// cycle after it
class tb_tree_reset_test extends tb_bcast_random_test;
  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 1000000;
    fences   = 1000000;
  endfunction

  function bit broadcast_midway();
    foreach (tree.protocol.fences[k]) begin
      tb_bcast fence = tree.protocol.fences[k];
      if (!fence.answered && fence.apply_cycle[0] >= 0 && fence.ack_cycle[0] < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task body();
    tb_item first_fence[NUM_INSTANCES];
    tb_item first_translation[NUM_INSTANCES];
    tree.set_memory(1, 10);

    for (int round = 0; round < 4 && !tree.hung(); round++) begin
      longint wait_start;
      longint released;
      int form;
      int space;
      foreach (tree.envs[i]) tree.envs[i].randomize_rates();
      traffic(longint'(rng.range(1000, 3000)), 60, 90);

      // reset while an apply is on its way down
      wait_start = tree.cycle;
      while (!broadcast_midway() && tree.cycle - wait_start < 2000) begin
        traffic(1, 60, 100);
      end
      if (!broadcast_midway())
        tb_log::error($sformatf("cover: no broadcast in mid-flight to reset in round %0d", round));
      tree.assert_reset(rng.range(2, 7));
      tree.set_rates(100, 100);
      repeat (rng.range(0, 4)) @(posedge tree.envs[0].vif.clk);
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        tree.drop_unsent(i);
        form = rng.below(NUM_FORMS);
        space = random_space(guest_form(form));
        first_fence[i] = tree.fence(
            i,
            0,
            fence_request(
                form, space, random_page(space), 1'b1
            ),
            $sformatf(
                "broadcast offered after reset round %0d", round
            )
        ).item;
        first_translation[i] = tree.send(
            i,
            1,
            random_translation(),
            $sformatf(
                "translation offered after reset round %0d", round)
        );
      end
      @(posedge tree.envs[0].vif.clk);
      tree.release_reset();
      released = tree.cycle;
      foreach (first_fence[i])
      if (tree.envs[i].cores[0].current != first_fence[i] && first_fence[i].accept_cycle < 0 ||
          tree.envs[i].cores[1].current != first_translation[i] && first_translation[i].accept_cycle < 0)
        tb_log::error($sformatf(
                      "instance %0d: requests not offered in the first cycle after reset", i));
      foreach (first_fence[i])
      if (first_fence[i].accept_cycle == released || first_translation[i].accept_cycle == released)
        tb_log::error($sformatf("instance %0d: request taken in the first cycle after reset", i));
      traffic(longint'(rng.range(300, 1000)), 30, 80);
      drain_tree($sformatf("after reset %0d", round));
      foreach (first_fence[i]) begin
        if (!first_fence[i].answered)
          tb_log::error($sformatf(
                        "instance %0d: broadcast fence offered after reset not answered", i));
        if (!first_translation[i].answered)
          tb_log::error($sformatf("instance %0d: translation offered after reset not answered", i));
      end
    end
    final_sweep();
  endtask
endclass
