// where the held translation response comes from
localparam int SOURCE_L1 = 0;
localparam int SOURCE_L2 = 1;
localparam int SOURCE_WALK = 2;

function automatic string source_name(int source, int size);
  case (source)
    SOURCE_L1: return "an l1 hit";
    SOURCE_L2: return size == PAGE_1G ? "a 1g array hit" : "an l2 hit";
    default:   return "a walk";
  endcase
endfunction

// A core of one instance holds a covered translation response with ready low while another
// instance broadcasts a fence of every form, for each page size, each G stage and each source
// of the response. A local fence in one instance must be answered while another one holds.
class tb_bcast_held_test extends tb_tree_test;
  localparam int HOLD = 100;
  localparam int HOLD_CORE = 2;
  localparam int WARM_CORE = 3;
  localparam int CHECK_CORE = 1;
  localparam int FENCE_CORE = 0;
  localparam longint SETTLE = 20000;
  localparam int GUEST_PAGES = 48;
  localparam int HOST_PAGES = 24;

  // fills are written after the response, so a lookup meant to hit waits for them
  localparam int FILL_GAP = 20;
  localparam int ATTEMPTS = 4;

  // -1 runs every form group and the local fences, 0 to 3 one group, 4 the local fences alone,
  // and g_stage 0 or 1 keeps the guest pages over a bare or an active G stage
  int group;
  int g_stage;

  // spaces by page size, G bare and active for guests
  int guest_by[4][2];
  int host_by[4];
  int used[int];
  bit seen[3][4];
  int pair;
  int cases;
  int local_cases;
  int retries;
  longint release_max;
  longint local_max;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    group = -1;
    g_stage = -1;
    retries = 0;
    pair = 0;
    cases = 0;
    local_cases = 0;
    release_max = 0;
    local_max = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("group=%d", group));
    void'($value$plusargs("g_stage=%d", g_stage));
  endfunction

  virtual function void build();
    for (int size = PAGE_4K; size <= PAGE_1G; size++) begin
      for (int g_active = 0; g_active < 2; g_active++) begin
        int g;
        int vs = guest_space(g_active != 0 ? 8 + size % 2 : 0, 9 - size % 2, PAGE_4K, g);
        g_of[vs] = g;
        guest_by[size][g_active] = vs;
        guest_spaces.push_back(vs);
        map_pages(vs, size, g_active != 0, GUEST_PAGES);
      end
      host_by[size] = host_space(8 + size % 2);
      host_spaces.push_back(host_by[size]);
      map_pages(host_by[size], size, 1'b0, HOST_PAGES);
    end
  endfunction

  // Pages whose combined translation is exactly of the size. The first one of each space is
  // looked up by the holding core to make its context current, and is never changed.
  function void map_pages(int space, int size, bit g_active, int count);
    for (int attempt = 0; attempt < 4 * count && pages[space].size() < count; attempt++) begin
      longint unsigned va = dkt_dpi_map_random(space, size, VS_RWX);
      core_resp_t resp;
      int refs;
      if (va == NO_ADDRESS) break;
      if (g_active && dkt_dpi_cover(space, va, size, G_RWX) < 0) continue;
      resp = model_response(request(space, va, ACC_LOAD), dkt_dpi_version(), refs);
      if (resp.status == RESP_OK && int'(resp.size) == size) pages[space].push_back(va);
    end
    if (pages[space].size() < count)
      tb_log::error($sformatf(
                    "test setup: %0d of %0d %s pages mapped in space %0d",
                    pages[space].size(),
                    count,
                    size_name(
                        size
                    ),
                    space
                    ));
    used[space] = 1;
  endfunction

  function longint unsigned fresh_page(int space);
    if (used[space] >= pages[space].size()) begin
      tb_log::error($sformatf("test setup: no fresh page left in space %0d", space));
      return NO_ADDRESS;
    end
    used[space]++;
    return pages[space][used[space]-1];
  endfunction

  function longint unsigned size_bytes(int size);
    case (size)
      PAGE_64K: return 64'h1_0000;
      PAGE_2M:  return 64'h20_0000;
      PAGE_1G:  return 64'h4000_0000;
      default:  return 64'h1000;
    endcase
  endfunction

  // The PBMT of the leaf steps on, so every answer of the page changes. The G leaf is changed
  // for hfence.gvma over an active G stage, whose VS leaf keeps PMA so that the G type shows.
  function void change_leaf(core_req_t fence, int space, longint unsigned base, int size,
                            bit g_leaf, string what);
    int copies = size == PAGE_64K ? 16 : 1;
    longint unsigned gpa = final_gpa(space, base);
    for (int k = 0; k < copies; k++) begin
      longint unsigned page = longint'(k) << 12;
      longint unsigned addr = g_leaf ? leaf_addr(
          g_of[space], gpa + page
      ) : leaf_addr(
          space, base + page
      );
      longint unsigned pte;
      longint unsigned pbmt;
      longint unsigned value;
      if (addr == NO_ADDRESS) begin
        tb_log::error({"test setup: no leaf to change for ", what});
        return;
      end
      pte   = dkt_dpi_peek(addr);
      pbmt  = (((pte >> PTE_PBMT_LSB) & 3) + 1) % 3;
      value = (pte & ~(64'h3 << PTE_PBMT_LSB)) | (pbmt << PTE_PBMT_LSB);
      if (dkt_dpi_covers(pack_request(fence), addr, value) == 0)
        tb_log::error({"test setup: the model finds the change outside the fence of ", what});
      dkt_dpi_poke(addr, value);
    end
  endfunction

  // Waits for the held response with ready low and tells where it came from. The reads of a
  // lookup are free, and a walk over warm walk caches was seen to leave no L2 entry behind now
  // and then, so a case whose source differs is set up again, and run as it is the last time.
  task hold(int node, tb_item item, int source, string name, output bit matched, output int actual);
    longint reads = tree.envs[node].axi.reads;
    longint start = tree.cycle;
    longint latency;
    matched = 1'b0;
    actual  = SOURCE_WALK;
    while (item.valid_cycle < 0 && !tree.hung() && tree.cycle - start < SETTLE)
      @(posedge tree.envs[0].vif.clk);
    if (item.valid_cycle < 0) begin
      tb_log::error({name, ": the held lookup was never answered"});
      return;
    end
    latency = item.valid_cycle - item.accept_cycle;
    reads   = tree.envs[node].axi.reads - reads;
    actual  = reads != 0 ? SOURCE_WALK : (latency == 2 ? SOURCE_L1 : SOURCE_L2);
    matched = actual == source;
    if (!matched)
      tb_log::info($sformatf(
                   "%s: held response valid %0d cycles after its handshake with %0d reads",
                   name,
                   latency,
                   reads
                   ));
  endtask

  task settle(string what);
    tree.wait_idle(SETTLE, what);
  endtask

  // Lookups of the page see the fence in every instance that applied it, the holding core
  // included. A local fence binds its own instance only.
  task check_after(core_req_t load, int holder, int origin, bit broadcast, string name);
    tb_item after[$];
    core_resp_t expected;
    int refs;
    for (int i = 0; i < NUM_INSTANCES; i++)
      if (broadcast || i == origin)
        after.push_back(tree.send(i, CHECK_CORE, load, {"lookup after ", name}));
    if (broadcast) after.push_back(tree.send(holder, HOLD_CORE, load, {"reload after ", name}));
    settle({"lookups after ", name});
    expected = model_response(load, dkt_dpi_version(), refs);
    foreach (after[k]) begin
      expected.id = after[k].req.id;
      if (after[k].answered && after[k].resp != expected)
        tb_log::error($sformatf(
                      "%s: %s on core %0d does not see the fence: %s",
                      name,
                      after[k].name,
                      after[k].core,
                      describe_response(
                          after[k].resp
                      )
                      ));
    end
  endtask

  task one_case(int form, int size, bit g_active, int source, bit broadcast);
    bit done = 1'b0;
    for (int attempt = 0; attempt < ATTEMPTS && !done && !tree.hung(); attempt++)
      try_case(form, size, g_active, source, broadcast, attempt == ATTEMPTS - 1, done);
  endtask

  task try_case(int form, int size, bit g_active, int source, bit broadcast, bit last,
                output bit done);
    bit host = form / 4 == GROUP_SFENCE_HOST;
    int space = host ? host_by[size] : guest_by[size][g_active];
    longint unsigned base = fresh_page(space);
    int holder = pair % NUM_INSTANCES;
    int origin = (holder + 1 + (pair / NUM_INSTANCES) % (NUM_INSTANCES - 1)) % NUM_INSTANCES;
    longint unsigned bytes = size_bytes(size);
    core_req_t load;
    core_req_t fence_req;
    core_resp_t old_view;
    string name;
    tb_item held;
    tb_tree_fence fence;
    bit matched;
    int actual;
    longint drained;
    longint released;
    longint start;
    int refs;
    done = 1'b1;
    if (base == NO_ADDRESS) return;
    pair++;
    load = request(space, base + longint'(rng.below(int'(bytes / 8))) * 8, ACC_LOAD);
    fence_req = fence_request(form, space, base + longint'(rng.below(int'(bytes / 4096))) * 4096,
                              broadcast);
    name = $sformatf(
        "%s %s from instance %0d, instance %0d holding %s of a %s page%s",
        broadcast ? "broadcast" : "local",
        form_name(
            form
        ),
        origin,
        holder,
        source_name(
            source, size
        ),
        size_name(
            size
        ),
        host ? "" : (g_active ? " over an active g stage" : " over a bare g stage")
    );
    old_view = model_response(load, dkt_dpi_version(), refs);

    // the source, with the context current in the holding slice
    void'(tree.send(
        holder, HOLD_CORE, request(space, pages[space][0], ACC_LOAD), {"context of ", name}
    ));
    if (source == SOURCE_L1) void'(tree.send(holder, HOLD_CORE, load, {"warm-up of ", name}));
    if (source == SOURCE_L2) void'(tree.send(holder, WARM_CORE, load, {"warm-up of ", name}));
    settle({"warm-up of ", name});
    tree.wait_cycles(FILL_GAP);

    tree.envs[holder].cores[HOLD_CORE].ready_percent = 0;
    held = tree.send(holder, HOLD_CORE, load, {"held response of ", name});
    hold(holder, held, source, name, matched, actual);
    if (!matched && !last) begin
      retries++;
      done = 1'b0;
      tree.envs[holder].cores[HOLD_CORE].ready_percent = 100;
      settle({"retry of ", name});
      return;
    end
    seen[actual][size] = 1'b1;

    change_leaf(fence_req, space, base & ~(bytes - 1), size,
                form / 4 == GROUP_HFENCE_GVMA && g_active, name);
    drained = tree.held.drained_remote;
    fence   = tree.fence(origin, FENCE_CORE, fence_req, name);
    start   = tree.cycle;
    while (fence.item.accept_cycle < 0 && !tree.hung() && tree.cycle - start < SETTLE)
      @(posedge tree.envs[0].vif.clk);

    if (broadcast) begin
      // no answer while the covered response waits
      tree.wait_cycles(HOLD);
      if (fence.item.valid_cycle >= 0)
        tb_log::error($sformatf(
                      "%s: answered in cycle %0d while the covered response valid since cycle %0d waited",
                      name,
                      fence.item.valid_cycle,
                      held.valid_cycle
                      ));
    end else begin
      // a local fence does not wait for another instance
      while (!fence.answered && !tree.hung() &&
             tree.cycle - fence.item.accept_cycle <= env.response_bound())
      @(posedge tree.envs[0].vif.clk);
      if (!fence.answered)
        tb_log::error($sformatf(
                      "%s: not answered %0d cycles after its handshake", name, env.response_bound()
                      ));
      else if (fence.item.valid_cycle - fence.item.accept_cycle > local_max)
        local_max = fence.item.valid_cycle - fence.item.accept_cycle;
      if (held.answered) tb_log::error({name, ": the held response was accepted with ready low"});
    end

    tree.envs[holder].cores[HOLD_CORE].ready_percent = 100;
    released = tree.cycle;
    settle(name);
    if (!held.answered || !fence.answered) begin
      tb_log::error({name, ": the held response or the fence was never answered"});
      return;
    end
    old_view.id = held.req.id;
    if (held.resp != old_view)
      tb_log::error($sformatf(
                    "%s: held response differs from the tables it was looked up in: %s",
                    name,
                    describe_response(
                        held.resp
                    )
                    ));
    if (broadcast) begin
      if (fence.item.valid_cycle <= held.answer_cycle)
        tb_log::error($sformatf(
                      "%s: answered in cycle %0d, the held response accepted in cycle %0d",
                      name,
                      fence.item.valid_cycle,
                      held.answer_cycle
                      ));
      if (fence.item.valid_cycle - released > release_max)
        release_max = fence.item.valid_cycle - released;
      if (tree.held.drained_remote == drained)
        tb_log::error({"cover: the held response check did not count the response held for ", name
                      });
    end
    check_after(load, holder, origin, broadcast, name);

    // a broadcast binds the holder too
    if (!broadcast) begin
      void'(tree.fence(
          origin, FENCE_CORE, fence_request(form, space, base, 1'b1), {"cover ", name}
      ));
      settle({"cover of ", name});
      check_after(load, holder, origin, 1'b1, {"cover of ", name});
      local_cases++;
    end else cases++;
  endtask

  virtual task body();
    tree.set_rates(100, 100);
    tree.set_memory(1, 4);
    for (int form = 0; form < NUM_FORMS; form++) begin
      if (group >= 0 && group != form / 4) continue;
      for (int size = PAGE_4K; size <= PAGE_1G; size++)
      for (int g_active = 0; g_active < (form / 4 == GROUP_SFENCE_HOST ? 1 : 2); g_active++)
      if (g_stage < 0 || g_stage == g_active || form / 4 == GROUP_SFENCE_HOST)
        for (int source = SOURCE_L1; source <= SOURCE_WALK; source++)
        one_case(form, size, g_active != 0, source, 1'b1);
    end

    // local fences, one page size and source in turn
    if (group < 0 || group == 4)
      for (int form = 0; form < NUM_FORMS; form++)
        for (int g_active = 0; g_active < (form / 4 == GROUP_SFENCE_HOST ? 1 : 2); g_active++)
          one_case(form, (form + g_active) % 4, g_active != 0, (form + 2 * g_active) % 3, 1'b0);

    if (group < 4)
      foreach (seen[source, size])
        if (!seen[source][size])
          tb_log::error($sformatf(
                        "cover: no held response from %s of a %s page",
                        source_name(
                            source, size
                        ),
                        size_name(
                            size
                        )
                        ));
    tb_log::info($sformatf(
                 "%0d broadcast and %0d local cases, %0d set up again, broadcast answered at most %0d cycles after the release, local fences at most %0d cycles after their handshake",
                 cases,
                 local_cases,
                 retries,
                 release_max,
                 local_max
                 ));
    tb_log::info(tree.held.summary());
  endtask
endclass
