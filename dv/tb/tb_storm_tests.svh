// Every core works on the even 4K pages of one 2M region. With the fixed bank permutation all of
// them share one L2 bank, so lookups, walk fills, fence probes and scrub reads meet on it.
class tb_bank_storm_test extends tb_fence_random_test;
  localparam longint unsigned REGION = 64'h0000_0000_4020_0000;
  localparam int REGION_PAGES = 256;
  localparam int RECENT = 32;

  int resets;
  int home[NUM_CORES];
  int space_index[int];
  target_t recent[$];
  tb_item sent[$];
  longint reset_cycles[$];
  longint storm_fences;
  longint unmapped_requests;
  longint resent_fences;
  longint bursts;
  longint form_count[string];

  function new(tb_env test_env);
    super.new(test_env);
    requests = 30000;
    fence_percent = 4;
    change_every = 60;
    resets = 3;
    storm_fences = 0;
    unmapped_requests = 0;
    resent_fences = 0;
    bursts = 0;
    label = "bank_storm";
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("resets=%d", resets));
    malformed = 0.03;
    axi_error = 0.005;
  endfunction

  // spaces
  function int new_g(int mode);
    int g = dkt_dpi_space(SPACE_G, mode, -1, mode == 0 ? 0 : next_vmid);
    if (mode != 0) next_vmid++;
    return g;
  endfunction

  function int new_vs(int g, int mode);
    int vs = dkt_dpi_space(SPACE_VS, mode, g, mode == 0 ? 0 : next_asid);
    if (mode != 0) next_asid++;
    dkt_dpi_set_pool(vs, rng.below(3));
    return vs;
  endfunction

  function void add_space(int space, int g, bit virt, int vs_mode, int g_mode);
    space_info_t info;
    info.space = space;
    info.g = g;
    info.virt = virt;
    info.vs_mode = vs_mode;
    info.g_mode = g_mode;
    space_index[space] = spaces.size();
    spaces.push_back(info);
  endfunction

  // one leaf per even page of the region, over g leaves of mixed sizes
  function void map_region(space_info_t info);
    bit g_active = info.virt && info.g_mode != 0;
    for (int p = 0; p < REGION_PAGES; p++) begin
      longint unsigned va = REGION + (longint'(2 * p) << 12);
      longint unsigned pa;
      longint unsigned attr;
      if (info.vs_mode != 0 && g_active) pa = (64'h1 << 33) + ((rng.next() % 64'h4_0000) << 12);
      else pa = (rng.next() % (64'h1 << 36)) << 12;
      // Every context maps the same addresses to different pages, so a global leaf would make one
      // context's translation valid in another, which the model does not follow.
      attr = (info.vs_mode != 0 ? vs_attr() : g_attr()) & ~PTE_GLOBAL;
      if (dkt_dpi_map(info.space, va, pa, PAGE_4K, attr) != 0) continue;
      if (info.vs_mode != 0 && g_active) begin
        int pick = rng.below(100);
        int size = pick < 60 ? PAGE_4K : (pick < 85 ? PAGE_2M : PAGE_1G);
        longint unsigned g_bits = g_attr();
        while (size >= PAGE_4K && dkt_dpi_cover(info.space, va, size, g_bits) < 0) size--;
        if (size < PAGE_4K) continue;
      end
      record_target(info, va);
    end
  endfunction

  virtual function void build();
    int g;
    add_space(host_space(8), -1, 1'b0, 8, 0);
    add_space(host_space(9), -1, 1'b0, 9, 0);
    g = new_g(9);
    add_space(new_vs(g, 8), g, 1'b1, 8, 9);
    add_space(new_vs(g, 9), g, 1'b1, 9, 9);
    add_space(new_vs(g, 0), g, 1'b1, 0, 9);
    g = new_g(8);
    add_space(new_vs(g, 9), g, 1'b1, 9, 8);
    add_space(new_vs(g, 8), g, 1'b1, 8, 8);
    g = new_g(0);
    add_space(new_vs(g, 9), g, 1'b1, 9, 0);

    foreach (spaces[s]) map_region(spaces[s]);
    corrupted = dkt_dpi_corrupt_tables(entries);
    foreach (targets[i]) by_space[targets[i].space].push_back(i);
    if (targets.size() < spaces.size() * REGION_PAGES * 3 / 4)
      tb_log::error($sformatf("test setup: only %0d targets built", targets.size()));
    foreach (spaces[s])
    if (!by_space.exists(spaces[s].space))
      tb_log::error($sformatf("test setup: space %0d has no target", spaces[s].space));
    foreach (home[c]) home[c] = c % spaces.size();
  endfunction

  // traffic
  function target_t pick_in(int space);
    return targets[by_space[space][rng.below(by_space[space].size())]];
  endfunction

  function core_req_t storm_request(int core);
    int space;
    target_t t;
    core_req_t req;
    if (rng.below(3000) == 0) home[core] = rng.below(spaces.size());
    space = spaces[rng.percent(80)?home[core] : rng.below(spaces.size())].space;
    t = pick_in(space);
    if (recent.size() < RECENT) recent.push_back(t);
    else recent[rng.below(RECENT)] = t;

    // odd pages of the region are not mapped
    if (rng.percent(2)) begin
      req = request(t.space, t.va | 64'h1000 | longint'(rng.below(4096)), ACC_LOAD);
      free_access(req);
      unmapped_requests++;
      return req;
    end
    req = request(t.space, t.va | longint'(rng.below(4096)), ACC_LOAD);
    if (rng.percent(8) || !permitted(t, req)) free_access(req);
    return req;
  endfunction

  // address fences mostly name a page that a core has just asked for
  function core_req_t storm_fence();
    target_t t = recent.size() > 0 && rng.percent(
        70
    ) ? recent[rng.below(
        recent.size()
    )] : targets[rng.below(
        targets.size()
    )];
    space_info_t info = spaces[space_index[t.space]];
    core_req_t req = request(t.space, t.va, ACC_LOAD);
    longint unsigned gpa = info.vs_mode == 0 ? t.va : final_gpa(t.space, t.va);
    req_op_e op;
    int pick = rng.below(100);
    if (!info.virt) op = pick < 85 ? OP_SFENCE_VMA : OP_HFENCE_GVMA;
    else op = pick < 35 ? OP_HFENCE_GVMA : (pick < 70 ? OP_HFENCE_VVMA : OP_SFENCE_VMA);
    if (gpa == NO_ADDRESS) gpa = t.va;
    req = as_fence(
        req,
        op,
        rng.percent(
            40
        ),
        rng.percent(
            40
        ),
        op == OP_HFENCE_GVMA ? gpa >> 2 : t.va | longint'(rng.below(
            4096))
    );
    count_form(req);
    return req;
  endfunction

  function void count_form(core_req_t req);
    string form = $sformatf(
        "%s v=%0d rs1 %s rs2 %s",
        req.op.name(),
        req.virt,
        req.rs1_x0 ? "x0" : "addr",
        req.rs2_x0 ? "x0" : "id"
    );
    if (req.broadcast) form = {form, " broadcast"};
    if (!form_count.exists(form)) form_count[form] = 0;
    form_count[form]++;
  endfunction

  // flips W on the vs or g leaf of a target, with a fence that covers the change
  function bit storm_change();
    target_t t = targets[rng.below(targets.size())];
    space_info_t info = spaces[space_index[t.space]];
    core_req_t req = request(t.space, t.va, ACC_LOAD);
    core_req_t fence_req;
    bit g_change = info.virt && info.g_mode != 0 && (info.vs_mode == 0 || rng.percent(40));
    if (g_change) begin
      longint unsigned gpa = info.vs_mode == 0 ? t.va : final_gpa(t.space, t.va);
      if (gpa == NO_ADDRESS) return 0;
      fence_req = as_fence(req, OP_HFENCE_GVMA, rng.percent(40), rng.percent(30), gpa >> 2);
      if (!change_leaf(leaf_addr(info.g, gpa), fence_req)) return 0;
    end else begin
      if (info.vs_mode == 0) return 0;
      fence_req = as_fence(
          req,
          !info.virt || rng.percent(
              50
          ) ? OP_SFENCE_VMA : OP_HFENCE_VVMA,
          rng.percent(
              40
          ),
          rng.percent(
              40
          ),
          t.va
      );
      if (!change_leaf(leaf_addr(t.space, t.va), fence_req)) return 0;
    end
    count_form(fence_req);
    cover_fence = send(rng.below(NUM_CORES), fence_req, $sformatf("covering fence %0d", changes));
    sent.push_back(cover_fence);
    changes++;
    return 1;
  endfunction

  function void feed_storm(int depth);
    foreach (env.cores[c])
    while (env.cores[c].queue.size() < depth && issued < requests) begin
      if (rng.percent(fence_percent)) begin
        sent.push_back(send(c, storm_fence(), $sformatf("fence %0d", storm_fences)));
        storm_fences++;
      end else begin
        tb_item item = send(c, storm_request(c), $sformatf("request %0d", issued));
        sent.push_back(item);
        watched.push_back(item);
      end
      issued++;
    end

    if (issued >= next_change && (cover_fence == null || cover_fence.answered)) begin
      if (cover_fence != null && dkt_dpi_uncovered() != 0)
        tb_log::error(
            $sformatf(
            "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));
      for (int attempt = 0; attempt < 8; attempt++) if (storm_change()) break;
      next_change = issued + longint'(change_every);
    end
  endfunction

  // Some cores hold their responses back for long stretches. A core still accepts one in a few
  // cycles, because a core with a fence outstanding must keep taking translation responses.
  function void storm_rates();
    bit burst = rng.percent(25);
    foreach (env.cores[c]) begin
      env.cores[c].valid_percent = burst ? 100 : rng.range(40, 100);
      env.cores[c].ready_percent = rng.percent(30) ? rng.range(5, 30) : rng.range(50, 100);
    end
    env.axi.ar_ready_percent = rng.range(30, 100);
    env.axi.r_valid_percent  = rng.range(30, 100);
    if (burst) bursts++;
  endfunction

  function bit dropped(tb_item item);
    foreach (reset_cycles[r]) if (item.accept_cycle < reset_cycles[r]) return 1'b1;
    return 1'b0;
  endfunction

  // reset in mid-traffic, with every core offering a request through it and in the cycle after
  task reset_in_traffic(int round);
    tb_item first[NUM_CORES];
    int taken = 0;
    repeat (rng.range(
        0, 300
    )) begin
      feed_storm(2);
      @(posedge env.vif.clk);
    end
    env.assert_reset(rng.range(2, 7));
    reset_cycles.push_back(env.cycle);
    tb_log::info(
        $sformatf(
        "reset %0d in cycle %0d, %0d reads outstanding", round, env.cycle, env.axi.outstanding));
    env.set_rates(100, 100);
    repeat (rng.range(0, 4)) @(posedge env.vif.clk);
    feed_storm(1);
    @(posedge env.vif.clk);
    env.release_reset();
    foreach (env.cores[c]) begin
      first[c] = env.cores[c].current;
      if (first[c] == null) tb_log::error($sformatf("core %0d offers nothing after reset", c));
    end
    #(SAMPLE_DELAY);
    foreach (first[c]) if (first[c] != null && first[c].accept_cycle >= 0) taken++;
    if (taken != 0)
      tb_log::error($sformatf(
                    "%0d cores had their request taken in the first cycle after reset, where ready stays low",
                    taken
                    ));

    // a covering fence lost in the reset is sent again
    if (cover_fence != null && cover_fence.accept_cycle >= 0 && !cover_fence.answered) begin
      cover_fence = send(cover_fence.core, cover_fence.req, {cover_fence.name, " again"});
      sent.push_back(cover_fence);
      resent_fences++;
    end

    foreach (first[c])
      if (first[c] != null) begin
        wait_answered(first[c]);
        if (!first[c].answered)
          tb_log::error($sformatf(
                        "core %0d: request offered in the first cycle after reset not answered", c
                        ));
      end
  endtask

  task wait_answered(tb_item item);
    longint limit = env.cycle + 4 * env.response_bound() + 20000;
    while (!item.answered && !env.hung && env.cycle < limit) begin
      feed_storm(2);
      @(posedge env.vif.clk);
    end
  endtask

  virtual task body();
    longint next_rates = 0;
    longint lost = 0;
    longint lookups_before = tb_probe::total_lookups();
    env.axi.latency_min = 1;
    env.axi.latency_max = 24;

    for (int round = 0; round <= resets && !env.hung; round++) begin
      longint goal = requests * (longint'(round) + 1) / (longint'(resets) + 1);
      while (issued < goal && !env.hung) begin
        feed_storm(2);
        if (env.cycle >= next_rates) begin
          storm_rates();
          next_rates = env.cycle + longint'(rng.range(256, 2048));
        end
        @(posedge env.vif.clk);
      end
      if (round < resets && !env.hung) reset_in_traffic(round);
    end
    env.set_rates(100, 100);
    drain("bank storm");

    // every request is answered once unless a reset dropped it
    foreach (sent[i]) begin
      tb_item item = sent[i];
      if (item.answered) continue;
      if (item.accept_cycle >= 0 && dropped(item)) begin
        lost++;
        continue;
      end
      tb_log::error($sformatf(
                    "%s on core %0d accepted in cycle %0d never answered",
                    item.name,
                    item.core,
                    item.accept_cycle
                    ));
    end
    if (dkt_dpi_uncovered() != 0)
      tb_log::error(
          $sformatf(
          "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));

    report_mix();
    tb_log::info($sformatf(
                 "%0d requests and fences sent, %0d dropped by %0d resets, %0d unmapped, %0d bursts",
                 sent.size(),
                 lost,
                 reset_cycles.size(),
                 unmapped_requests,
                 bursts
                 ));
    tb_log::info($sformatf(
                 "%0d random fences, %0d changes with their fences (%0d sent again after a reset)",
                 storm_fences,
                 changes,
                 resent_fences
                 ));
    foreach (form_count[form]) tb_log::info($sformatf("  %0d x %s", form_count[form], form));
    tb_log::info($sformatf(
                 "%0d L2 lookups, %0d cycles with a response held back",
                 tb_probe::total_lookups() - lookups_before,
                 env.stall_cycles
                 ));
    if (storm_fences == 0 || changes == 0 || env.axi.reads == 0)
      tb_log::error("test setup: no fence, change or walk in the storm");
  endtask
endclass

// A global VS leaf is shared by the ASIDs of its VMID, but a request of that VMID whose VS stage
// is bare translates its address through the G stage alone, so it must never hit such an entry.
class tb_global_bare_test extends tb_case_list;
  localparam int PAGES = 16;
  localparam longint unsigned PTE_GLOBAL = 64'h20;

  int paged;
  int bare;
  longint unsigned pages[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int g = dkt_dpi_space(SPACE_G, 9, -1, next_vmid);
    next_vmid++;
    paged = dkt_dpi_space(SPACE_VS, 8, g, next_asid);
    next_asid++;
    dkt_dpi_set_pool(paged, PAGE_4K);
    bare = dkt_dpi_space(SPACE_VS, 0, g, 0);

    // lower-half pages only, so that each address is also a guest-physical page in range
    for (int attempt = 0; attempt < 400 && pages.size() < PAGES; attempt++) begin
      longint unsigned va = dkt_dpi_map_random(paged, PAGE_4K, VS_RWX | PTE_GLOBAL);
      if (va == NO_ADDRESS || va[63]) continue;
      if (dkt_dpi_cover(paged, va, PAGE_4K, G_RWX) < 0) continue;
      void'(dkt_dpi_map(bare, va, (rng.next() % (64'h1 << 36)) << 12, PAGE_4K, G_RWX));
      pages.push_back(va);
    end
    if (pages.size() < PAGES)
      tb_log::error($sformatf("test setup: only %0d global pages mapped", pages.size()));
  endfunction

  virtual task body();
    int translated = 0;
    env.set_rates(100, 100);
    env.axi.latency_min = 2;
    env.axi.latency_max = 6;
    foreach (pages[p]) begin
      int core = p % NUM_CORES;
      int other = (p + 3) % NUM_CORES;
      tb_item first;
      tb_item same_core;
      tb_item other_core;

      // the global entry is filled into the slice and the l2 first
      first = send(core, request(paged, pages[p], ACC_LOAD), $sformatf("page %0d global", p));
      drain("global fill");
      same_core = send(core, request(bare, pages[p], ACC_LOAD),
                       $sformatf("page %0d bare on the filling core", p));
      drain("bare lookup");
      other_core = send(
          other,
          request(
              bare, pages[p] + 64'h8, ACC_LOAD
          ),
          $sformatf(
              "page %0d bare on another core", p)
      );
      drain("bare lookup");
      if (first.resp.status == RESP_OK && same_core.resp.status == RESP_OK &&
          other_core.resp.status == RESP_OK)
        translated++;
    end
    tb_log::info($sformatf("%0d of %0d pages translated in both contexts", translated, pages.size()
                 ));
    if (translated < pages.size() / 2)
      tb_log::error($sformatf("test setup: only %0d pages translated in both contexts", translated
                    ));
  endtask
endclass
