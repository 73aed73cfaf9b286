// every broadcast form from every instance, each over a remapped page held by all four
class tb_bcast_forms_test extends tb_tree_test;
  longint slowest;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    slowest = 0;
  endfunction

  virtual function void build();
    build_world(2, 2, 2, 24);
  endfunction

  task one_fence(int origin, int form, int space, longint unsigned va);
    string name = $sformatf("%s from instance %0d", form_name(form), origin);
    core_req_t load = request(space, va, ACC_LOAD);
    core_req_t store = request(space, va, ACC_STORE);
    tb_tree_fence fence;

    // every instance holds the old translation in its l1 and l2
    for (int i = 0; i < NUM_INSTANCES; i++) begin
      void'(tree.send(i, 1, load, {"warm load before ", name}));
      void'(tree.send(i, 2, store, {"warm store before ", name}));
    end
    drain_tree({"warm-up before ", name});

    remap(form, space, va, name);
    fence = tree.fence(origin, 0, fence_request(form, space, va, 1'b1), name);
    drain_tree(name);
    if (!fence.answered) return;
    if (dkt_dpi_uncovered() != 0)
      tb_log::error($sformatf("test setup: the model finds the change of %s not covered", name));
    if (fence.completion > slowest) slowest = fence.completion;
    tb_log::info($sformatf("%s answered %0d cycles after its handshake", name, fence.completion));

    // after the answer every instance translates from the new tables
    for (int i = 0; i < NUM_INSTANCES; i++) begin
      void'(tree.send(i, 1, load, {"load after ", name}));
      void'(tree.send(i, 3, load, {"load on a cold core after ", name}));
      void'(tree.send(i, 2, store, {"store after ", name}));
    end
    drain_tree({"check after ", name});
  endtask

  virtual task body();
    tree.set_memory(1, 8);
    tree.set_rates(100, 100);
    for (int origin = 0; origin < NUM_INSTANCES && !tree.hung(); origin++)
      for (int form = 0; form < NUM_FORMS && !tree.hung(); form++) begin
        int space = random_space(guest_form(form));
        one_fence(origin, form, space, random_page(space) + longint'(rng.below(512) * 8));
      end
    tb_log::measure("bcast_forms_completion_max", $sformatf("%0d", slowest));
  endtask
endclass

// broadcast and local fences from every instance at once, over random traffic and remaps
class tb_bcast_random_test extends tb_tree_test;
  int requests;
  int fences;
  int sent;
  int fenced;
  longint unsigned busy_leaves[longint unsigned];
  tb_tree_fence leaf_fences[$];
  longint unsigned fence_leaves[$];
  int most_origins;
  longint overlap_cycles;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 12000;
    fences = 240;
    sent = 0;
    fenced = 0;
    most_origins = 0;
    overlap_cycles = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("requests=%d", requests));
    void'($value$plusargs("fences=%d", fences));
  endfunction

  virtual function void build();
    build_world(3, 2, 2, 24);
  endfunction

  // a fence of a random form, broadcast and carrying a remap in most cases
  virtual function void issue_fence(int node, int core, int broadcast_percent);
    int form = rng.below(NUM_FORMS);
    int space = random_space(guest_form(form));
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
    if (broadcast && rng.percent(70) && leaf != NO_ADDRESS && !busy_leaves.exists(leaf)) begin
      remap(form, space, va, name);
      remapped = 1'b1;
    end
    fence = tree.fence(node, core, fence_request(form, space, va, broadcast), name);
    if (remapped) begin
      busy_leaves[leaf] = leaf;
      leaf_fences.push_back(fence);
      fence_leaves.push_back(leaf);
    end
  endfunction

  // a leaf stays busy until the fence that makes its change visible is answered
  virtual function void release_leaves();
    tb_tree_fence kept_fences[$];
    longint unsigned kept_leaves[$];
    foreach (leaf_fences[f])
    if (leaf_fences[f].answered || !tree.tracks(leaf_fences[f])) begin
      busy_leaves.delete(fence_leaves[f]);
    end else begin
      kept_fences.push_back(leaf_fences[f]);
      kept_leaves.push_back(fence_leaves[f]);
    end
    leaf_fences  = kept_fences;
    fence_leaves = kept_leaves;
  endfunction

  function void watch_overlap();
    bit origins[NUM_INSTANCES];
    int count = 0;
    foreach (origins[i]) origins[i] = 1'b0;
    foreach (tree.fences[f])
    if (tree.fences[f].broadcast && tree.fences[f].accepted) origins[tree.fences[f].origin] = 1'b1;
    foreach (origins[i]) if (origins[i]) count++;
    if (count > most_origins) most_origins = count;
    if (count >= 2) overlap_cycles++;
  endfunction

  task traffic(longint cycles, int fence_percent, int broadcast_percent);
    longint stop = tree.cycle + cycles;
    while (tree.cycle < stop && sent < requests && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++) begin
        for (int c = 0; c < 6; c++)
        if (tree.envs[i].cores[c].queue.size() < 2 && sent < requests) begin
          void'(tree.send(i, c, random_translation(), $sformatf("request %0d", sent)));
          sent++;
        end
        for (int c = 6; c < NUM_CORES; c++)
        if (fenced < fences && tree.envs[i].cores[c].queue.size() == 0 &&
            tree.envs[i].cores[c].in_flight() < 2 && rng.below(
                1000
            ) < fence_percent)
          issue_fence(i, c, broadcast_percent);
      end
      release_leaves();
      watch_overlap();
      if (tree.cycle % 2048 == 0) foreach (tree.envs[i]) tree.envs[i].randomize_rates();
      @(posedge tree.envs[0].vif.clk);
    end
  endtask

  // every remapped page answers from the new tables in every instance
  task final_sweep();
    for (int i = 0; i < NUM_INSTANCES; i++)
      foreach (guest_spaces[s])
        for (int p = 0; p < 4; p++)
          void'(tree.send(
              i,
              p % NUM_CORES,
              request(
                  guest_spaces[s], pages[guest_spaces[s]][p], ACC_LOAD
              ),
              "final sweep"
          ));
    drain_tree("final sweep");
  endtask

  virtual task body();
    tree.set_memory(1, 12);
    foreach (tree.envs[i]) tree.envs[i].randomize_rates();
    traffic(64'h7fff_ffff_ffff, 25, 65);
    drain_tree("random traffic");
    final_sweep();
    tb_log::info($sformatf(
                 "%0d translations, %0d fences, broadcasts from up to %0d origins at once, %0d cycles with two or more",
                 sent,
                 fenced,
                 most_origins,
                 overlap_cycles
                 ));
    if (most_origins < 3)
      tb_log::error($sformatf(
                    "cover: broadcasts from at most %0d origins were in flight at once, 3 required",
                    most_origins
                    ));
  endtask
endclass

// slow credit return on chosen links, with bursts of broadcasts from every instance
class tb_bcast_backpressure_test extends tb_bcast_random_test;
  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 6000;
    fences   = 100000;
  endfunction

  task phase(string name, int delays[NUM_LINKS][2], int starved_link, bit starved_up,
             int first_core = 6, int burst = 3);
    longint starved_before;
    tb_link_monitor watched = tree.monitors[starved_link][starved_up];
    starved_before = watched.starved_cycles[CLASS_REQUEST] + watched.starved_cycles[CLASS_RESPONSE];
    drain_tree({"before ", name});
    foreach (delays[l]) tree.set_credit_delay(l, delays[l][0], delays[l][1]);
    tb_log::info($sformatf("backpressure phase %s", name));
    requests = sent + 1500;

    // bursts of broadcasts from every instance, then traffic with more
    for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = first_core; c < NUM_CORES; c++)
        for (int n = 0; n < burst; n++) issue_fence(i, c, 100);
    traffic(3000, 200, 100);
    drain_tree(name);
    if (watched.starved_cycles[CLASS_REQUEST] + watched.starved_cycles[CLASS_RESPONSE] == starved_before)
      tb_log::error($sformatf("cover: %s never ran out of credit in phase %s", watched.name, name));
  endtask

  virtual task body();
    int delays[NUM_LINKS][2];
    tree.set_memory(1, 12);
    foreach (tree.envs[i]) tree.envs[i].randomize_rates();

    delays = '{'{0, 0}, '{0, 0}, '{40, 0}};
    phase("slow leaf below the middle node", delays, 2, 1'b0);
    delays = '{'{0, 30}, '{0, 0}, '{0, 0}};
    phase("slow root receiver from the middle node", delays, 0, 1'b1);
    delays = '{'{20, 20}, '{64, 20}, '{20, 64}};
    phase("every link slow", delays, 1, 1'b0);
    // Credits that return at once outlast a burst from two cores, so every core of every
    // instance offers four broadcasts here, enough to run link 0 down out of credit.
    delays = '{'{0, 0}, '{0, 0}, '{0, 0}};
    phase("no delay", delays, 0, 1'b0, 0, 4);
    final_sweep();
  endtask
endclass

// broadcast completion from every instance while every walker of every instance waits on memory
class tb_bcast_walkers_busy_test extends tb_tree_test;
  localparam int LATENCY = 400;
  localparam int BOUND = 64;

  int cold_space;
  longint unsigned cold_pages[$];
  longint slowest;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    slowest = 0;
  endfunction

  virtual function void build();
    int g;
    build_world(2, 2, 2, 8);
    cold_space = guest_space(9, 9, PAGE_4K, g);
    g_of[cold_space] = g;
    for (int p = 0; p < 4 * 32; p++) begin
      longint unsigned va = dkt_dpi_map_random(cold_space, PAGE_4K, VS_RWX);
      check_address(va, "a cold page");
      if (va != NO_ADDRESS && dkt_dpi_cover(cold_space, va, PAGE_4K, G_RWX) >= 0)
        cold_pages.push_back(va);
    end
  endfunction

  function bit walkers_busy();
    foreach (tree.envs[i]) if (tree.envs[i].axi.outstanding != NUM_WALKERS) return 1'b0;
    return 1'b1;
  endfunction

  task wait_busy(string what);
    longint start = tree.cycle;
    while (!walkers_busy() && !tree.hung()) begin
      @(posedge tree.envs[0].vif.clk);
      if (tree.cycle - start > 4 * LATENCY) begin
        string counts = "";
        foreach (tree.envs[i]) counts = {counts, $sformatf(" %0d", tree.envs[i].axi.outstanding)};
        tb_log::error($sformatf(
                      "%s: walkers not all busy, reads outstanding per instance%s", what, counts));
        return;
      end
    end
  endtask

  task measure(int origin, int form, int space, string label);
    string name = $sformatf("%s from instance %0d", label, origin);
    tb_tree_fence fence;
    wait_busy(name);
    fence = tree.fence(origin, 7, fence_request(form, space, random_page(space), 1'b1), name);
    while (!fence.answered && !tree.hung()) @(posedge tree.envs[0].vif.clk);
    if (!fence.answered) return;
    if (!walkers_busy()) tb_log::info({name, ": a walker read returned during the fence"});
    tb_log::measure($sformatf("bcast_completion_walkers_busy_from_%0d_%s", origin, label),
                    $sformatf("%0d", fence.completion));
    if (fence.completion > slowest) slowest = fence.completion;
    if (fence.completion > longint'(BOUND))
      tb_log::error($sformatf(
                    "%s: answered %0d cycles after its handshake with every walker busy, at most %0d",
                    name,
                    fence.completion,
                    BOUND
                    ));
  endtask

  virtual task body();
    int next = 0;
    tree.set_rates(100, 100);
    tree.set_memory(LATENCY, LATENCY);
    foreach (tree.envs[i]) tree.envs[i].hang_cycles = 40 * LATENCY;

    // 24 cold nested walks on distinct pages in every instance
    for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = 0; c < 4; c++)
        for (int n = 0; n < 6; n++) begin
          void'(tree.send(
              i, c, request(cold_space, cold_pages[next%cold_pages.size()], ACC_LOAD), "cold walk"
          ));
          next++;
        end

    for (int origin = 0; origin < NUM_INSTANCES && !tree.hung(); origin++) begin
      int other = guest_spaces[0];
      int host = host_spaces[0];
      measure(origin, 4 * GROUP_HFENCE_VVMA + 0, other, "vvma_x0_x0_other_vm");
      measure(origin, 4 * GROUP_HFENCE_VVMA + 0, cold_space, "vvma_x0_x0_walking_vm");
      measure(origin, 4 * GROUP_HFENCE_GVMA + 1, cold_space, "gvma_x0_vmid_walking_vm");
      measure(origin, 4 * GROUP_HFENCE_GVMA + 3, cold_space, "gvma_gpa_vmid_walking_vm");
      measure(origin, 4 * GROUP_SFENCE_GUEST + 3, cold_space, "sfence_va_asid_walking_vm");
      measure(origin, 4 * GROUP_SFENCE_HOST + 1, host, "sfence_x0_asid_host");
    end
    tb_log::measure("bcast_completion_walkers_busy_max", $sformatf("%0d", slowest));

    tree.set_memory(1, 4);
    drain_tree("cold walks");
  endtask
endclass

// take-effect of context fences at the origin, local and broadcast, at a leaf, the root and the
// middle node, measured on a stream of l1 hits from six cores
class tb_bcast_local_effect_test extends tb_tree_test;
  localparam int PROBES = 24;
  int slowest;
  int slowest_at[NUM_INSTANCES];

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    slowest = 0;
    foreach (slowest_at[i]) slowest_at[i] = 0;
  endfunction

  virtual function void build();
    build_world(2, 2, 2, 16);
  endfunction

  task one_fence(int origin, int form, bit broadcast);
    int space = random_space(guest_form(form));
    longint unsigned va = random_page(space) + 64'h80;
    core_req_t load = request(space, va, ACC_LOAD);
    string name = $sformatf(
        "%s %s at instance %0d", broadcast ? "broadcast" : "local", form_name(form), origin
    );
    tb_item probes[$];
    tb_tree_fence fence;
    int old_version;
    int effect = 0;
    int close = 0;
    int refs;
    core_resp_t old_resp;
    core_resp_t new_resp;

    for (int c = 1; c < 7; c++) void'(tree.send(origin, c, load, {"warm-up before ", name}));
    drain_tree({"warm-up before ", name});

    for (int c = 1; c < 7; c++)
      for (int n = 0; n < PROBES; n++)
        probes.push_back(tree.send(origin, c, load, {"probe of ", name}));
    tree.wait_cycles(6);
    old_version = dkt_dpi_version();
    remap(form, space, va, name);
    fence = tree.fence(origin, 0, fence_request(form, space, va, broadcast), name);
    drain_tree(name);
    if (!fence.answered) return;

    // smallest d such that every probe handshaken from t + d answers from the new tables
    old_resp = model_response(load, old_version, refs);
    new_resp = model_response(load, dkt_dpi_version(), refs);
    foreach (probes[p]) begin
      longint offset = probes[p].accept_cycle - fence.item.accept_cycle;
      core_resp_t seen = probes[p].resp;
      seen.id = old_resp.id;
      if (offset >= 0 && offset <= 2) close++;
      if (offset >= 0 && seen == old_resp && seen != new_resp && int'(offset) + 1 > effect)
        effect = int'(offset) + 1;
    end
    tb_log::info(
        $sformatf(
        "%s: old answers up to t+%0d, %0d probes handshaken in t to t+2", name, effect - 1, close));
    if (effect > slowest) slowest = effect;
    if (broadcast && effect > slowest_at[origin]) slowest_at[origin] = effect;
    if (effect > 2)
      tb_log::error($sformatf(
                    "%s took effect %0d cycles after its handshake, at most 2", name, effect));

    // the other instances see the change through a broadcast
    if (!broadcast) begin
      void'(tree.fence(origin, 0, fence_request(form, space, va, 1'b1), {"cover ", name}));
      drain_tree({"cover after ", name});
    end
  endtask

  virtual task body();
    int origins[3] = '{3, 0, 1};
    int forms  [$];
    tree.set_memory(1, 6);
    tree.set_rates(100, 100);
    for (int form = 0; form < NUM_FORMS; form++) if (context_form(form)) forms.push_back(form);
    foreach (origins[o])
      foreach (forms[f]) begin
        one_fence(origins[o], forms[f], 1'b1);
        one_fence(origins[o], forms[f], 1'b0);
      end
    tb_log::measure("bcast_local_take_effect_leaf", $sformatf("%0d", slowest_at[3]));
    tb_log::measure("bcast_local_take_effect_root", $sformatf("%0d", slowest_at[0]));
    tb_log::measure("bcast_local_take_effect_middle", $sformatf("%0d", slowest_at[1]));
    tb_log::measure("context_fence_take_effect_max", $sformatf("%0d", slowest));
  endtask
endclass
