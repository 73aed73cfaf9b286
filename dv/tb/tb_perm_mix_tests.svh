// requests of one burst, all to one page
class tb_perm_burst;
  tb_item items[$];
  int page;

  function new(int index);
    page = index;
  endfunction
endclass

// Misses of one page with different access types, outstanding together on one core and across
// cores, over VS leaves with restricted permissions below global and private VS pointers.
class tb_perm_mix_test extends tb_fence_base;
  localparam int GROUPS = 5;
  localparam int HOST_GROUP = GROUPS - 1;
  localparam int MISS_LATENCY = 8;
  localparam int LAUNCH_WAIT = 64;
  localparam int PHASE_BURSTS = 200;
  localparam longint unsigned PTE_GLOBAL = 64'h20;
  localparam longint unsigned SPAN_2M = 64'h20_0000;

  // the negative half of Sv39, which Sv48 also accepts
  localparam longint unsigned HIGH_HALF = 64'hffff_ffc0_0000_0000;

  typedef enum int {
    REGION_TABLE,
    REGION_DIRECTORY,
    REGION_PRIVATE,
    REGION_IMPLICIT
  } region_e;

  typedef struct {
    int group;
    longint unsigned va;
    region_e region;
  } page_t;

  // memory latency profiles, minimum and maximum
  int latency_low[5];
  int latency_high[5];

  // groups 0 to 3 are VMs, the last one the host
  int g_mode[GROUPS];
  int vs_mode[GROUPS];
  int asid_count[GROUPS];
  bit with_bare[GROUPS];
  int spaces[GROUPS][$];
  int bare[GROUPS];
  int g_space[GROUPS];

  // region bases, the same in every group
  longint unsigned table_base;
  longint unsigned directory_base;
  longint unsigned private_base;
  longint unsigned implicit_base;

  page_t pages[$];
  tb_perm_burst bursts[$];
  tb_item translations[$];

  // settings
  int burst_count;
  int kill_percent;
  int fence_percent;
  int change_every;

  // progress
  longint sent;
  longint fences_sent;
  longint kills;
  longint changes;
  longint change_misses;
  tb_item cover_fence;
  tb_item waiting_fences[$];
  int open_group;

  function new(tb_env test_env);
    super.new(test_env);
    latency_low = '{1, 1, 2, 8, 20};
    latency_high = '{1, 4, 12, 30, 40};
    g_mode = '{9, 8, 9, 8, 0};
    vs_mode = '{9, 8, 8, 9, 9};
    asid_count = '{3, 2, 2, 2, 3};
    with_bare = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    burst_count = 2500;
    kill_percent = 55;
    fence_percent = 4;
    change_every = 6;
    sent = 0;
    fences_sent = 0;
    kills = 0;
    changes = 0;
    change_misses = 0;
    cover_fence = null;
    open_group = -1;
  endfunction

  // No AXI errors are injected. An ASID whose own path to a global range reads an error may still
  // be served by the global entry of another ASID, and the model gives only the access fault.
  virtual function void configure();
    void'($value$plusargs("bursts=%d", burst_count));
    void'($value$plusargs("kill_percent=%d", kill_percent));
    void'($value$plusargs("fence_percent=%d", fence_percent));
    void'($value$plusargs("change_every=%d", change_every));
  endfunction

  // leaf permissions
  function longint unsigned pick_pbmt();
    return rng.percent(10) ? longint'(rng.range(1, 2)) << PTE_PBMT_LSB : 64'h0;
  endfunction

  function longint unsigned vs_leaf_attr();
    longint unsigned attr;
    int pick = rng.below(100);
    if (pick < 20) attr = PTE_READ | PTE_ACCESSED;
    else if (pick < 30) attr = PTE_READ | PTE_ACCESSED | PTE_DIRTY;
    else if (pick < 50) attr = PTE_EXEC | PTE_ACCESSED;
    else if (pick < 65) attr = PTE_READ | PTE_EXEC | PTE_ACCESSED;
    else if (pick < 80) attr = PTE_READ | PTE_WRITE | PTE_ACCESSED;
    else if (pick < 90) attr = PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY;
    else attr = VS_RWX;
    if (rng.percent(50)) attr |= PTE_USER;
    return attr | pick_pbmt();
  endfunction

  function longint unsigned g_leaf_attr();
    longint unsigned attr;
    int pick = rng.below(100);
    if (pick < 60) attr = G_RWX;
    else if (pick < 70) attr = PTE_READ | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
    else if (pick < 80) attr = PTE_EXEC | PTE_USER | PTE_ACCESSED;
    else if (pick < 90) attr = PTE_READ | PTE_WRITE | PTE_USER | PTE_ACCESSED;
    else attr = PTE_READ | PTE_EXEC | PTE_USER | PTE_ACCESSED;
    return attr | pick_pbmt();
  endfunction

  // final addresses of guests stay in the low half of the G range, below the table pools
  function longint unsigned pick_target(int group, int size);
    longint unsigned bytes = size == PAGE_2M ? SPAN_2M : 64'h1000;
    int bits = g_mode[group] == 9 ? 49 : 40;
    if (g_mode[group] == 0) bits = PA_W;
    return (rng.next() & ((64'h1 << bits) - 1)) & ~(bytes - 1);
  endfunction

  // a final page without a G leaf now and then, so that a request that passes the VS check
  // faults in the G stage
  function void cover_final(int group, int space, longint unsigned va);
    if (g_mode[group] == 0 || rng.percent(5)) return;
    if (dkt_dpi_cover(space, va, PAGE_4K, g_leaf_attr()) < 0)
      tb_log::error($sformatf("test setup: no G leaf for %h in space %0d", va, space));
  endfunction

  function void add_page(int group, longint unsigned va, region_e region);
    page_t page;
    page.group = group;
    page.va = va;
    page.region = region;
    pages.push_back(page);
  endfunction

  // one mapping in every space of the group
  function void map_shared(int group, longint unsigned va, int size, region_e region,
                           int offsets[$]);
    longint unsigned attr = vs_leaf_attr();
    longint unsigned target = pick_target(group, size);
    if (rng.percent(15)) attr |= PTE_GLOBAL;
    foreach (spaces[group][k])
    if (dkt_dpi_map(spaces[group][k], va, target, size, attr) != 0)
      tb_log::error($sformatf("test setup: %h not mapped in space %0d", va, spaces[group][k]));
    foreach (offsets[i]) begin
      longint unsigned page_va = va + (longint'(offsets[i]) << 12);
      cover_final(group, spaces[group][0], page_va);
      add_page(group, page_va, region);
    end
  endfunction

  // a mapping of its own in each space
  function void map_private(int group, longint unsigned va);
    foreach (spaces[group][k]) begin
      longint unsigned target = pick_target(group, PAGE_4K);
      if (dkt_dpi_map(spaces[group][k], va, target, PAGE_4K, vs_leaf_attr()) != 0)
        tb_log::error($sformatf("test setup: %h not mapped in space %0d", va, spaces[group][k]));
      cover_final(group, spaces[group][k], va);
    end
    add_page(group, va, REGION_PRIVATE);
  endfunction

  // the G leaf of the leaf table loses R, so every walk faults on the implicit read
  function void map_implicit(int group);
    int space = spaces[group][0];
    longint unsigned target = pick_target(group, PAGE_4K);
    longint unsigned table_gpa;
    if (dkt_dpi_map(space, implicit_base, target, PAGE_4K, vs_leaf_attr()) != 0)
      tb_log::error($sformatf("test setup: %h not mapped in space %0d", implicit_base, space));
    void'(dkt_dpi_cover(space, implicit_base, PAGE_4K, G_RWX));
    table_gpa = dkt_dpi_table_gpa(space, implicit_base, 0);
    modify(table_gpa == NO_ADDRESS ? NO_ADDRESS : leaf_addr(g_space[group], table_gpa), PTE_EXEC,
           PTE_READ | PTE_WRITE);
    add_page(group, implicit_base, REGION_IMPLICIT);
  endfunction

  function void distinct_pages(int count, output int offsets[$]);
    offsets.delete();
    while (offsets.size() < count) begin
      int pick = rng.below(512);
      bit taken = 1'b0;
      foreach (offsets[i]) if (offsets[i] == pick) taken = 1'b1;
      if (!taken) offsets.push_back(pick);
    end
  endfunction

  function void pick_regions();
    int table_dir = rng.range(1, 255);
    int directory_dir;
    int private_dir = rng.below(256);
    int private_table = rng.below(512);
    int implicit_table;
    do directory_dir = rng.range(1, 255); while (directory_dir == table_dir);
    do implicit_table = rng.below(512); while (implicit_table == private_table);
    table_base = (longint'(table_dir) << 30) | (longint'(rng.below(512)) << 21);
    directory_base = longint'(directory_dir) << 30;
    private_base = HIGH_HALF | (longint'(private_dir) << 30) | (longint'(private_table) << 21);
    implicit_base = HIGH_HALF | (longint'(private_dir) << 30) | (longint'(implicit_table) << 21) |
        (longint'(rng.below(512)) << 12);
  endfunction

  function void make_spaces(int group);
    int vmid = 0;
    bare[group] = -1;
    if (g_mode[group] == 0) begin
      g_space[group] = -1;
      for (int k = 0; k < asid_count[group]; k++)
      spaces[group].push_back(dkt_dpi_space(SPACE_HOST, vs_mode[group], -1, k + 1));
      return;
    end

    // every VM reuses ASIDs from 1, so only the VMID keeps their entries apart
    vmid = next_vmid++;
    g_space[group] = dkt_dpi_space(SPACE_G, g_mode[group], -1, vmid);
    for (int k = 0; k < asid_count[group]; k++) begin
      int space = dkt_dpi_space(SPACE_VS, vs_mode[group], g_space[group], k + 1);
      dkt_dpi_set_pool(space, PAGE_4K);
      spaces[group].push_back(space);
    end
    if (with_bare[group]) bare[group] = dkt_dpi_space(SPACE_VS, 0, g_space[group], 0);
  endfunction

  virtual function void build();
    int offsets[$];
    int single [$] = '{0};
    pick_regions();
    for (int group = 0; group < GROUPS; group++) begin
      make_spaces(group);

      distinct_pages(5, offsets);
      foreach (offsets[i])
      map_shared(group, table_base + (longint'(offsets[i]) << 12), PAGE_4K, REGION_TABLE, single);

      // a 2M leaf and a leaf table below one global directory entry
      distinct_pages(2, offsets);
      begin
        int inner[$];
        longint unsigned leaf_table = directory_base + (longint'(offsets[1]) << 21);
        distinct_pages(3, inner);
        map_shared(group, directory_base + (longint'(offsets[0]) << 21), PAGE_2M, REGION_DIRECTORY,
                   inner);
        distinct_pages(3, inner);
        foreach (inner[i])
        map_shared(group, leaf_table + (longint'(inner[i]) << 12), PAGE_4K, REGION_DIRECTORY,
                   single);
      end

      distinct_pages(4, offsets);
      foreach (offsets[i]) map_private(group, private_base + (longint'(offsets[i]) << 12));
      if (g_mode[group] != 0) map_implicit(group);

      // G on the pointer to the leaf table and on the directory entry, in every space
      foreach (spaces[group][k]) begin
        modify(dkt_dpi_pte_addr(spaces[group][k], table_base, 1), PTE_GLOBAL, 0);
        modify(dkt_dpi_pte_addr(spaces[group][k], directory_base, 2), PTE_GLOBAL, 0);
      end
    end
    tb_log::info($sformatf(
                 "%0d pages in %0d groups: leaf table %h, directory %h, private %h, implicit %h",
                 pages.size(),
                 GROUPS,
                 table_base,
                 directory_base,
                 private_base,
                 implicit_base
                 ));
  endfunction

  // access fields drawn freely, so that one page gets requests that pass and fail its checks
  function core_req_t translation(page_t page);
    core_req_t req;
    int group = page.group;
    int space = spaces[group][rng.below(spaces[group].size())];
    longint unsigned va = page.va;
    int pick;
    if (bare[group] >= 0 && rng.percent(10)) begin
      longint unsigned gpa = final_gpa(spaces[group][0], page.va);
      space = bare[group];
      if (gpa != NO_ADDRESS && rng.percent(60)) va = gpa & ~64'hfff;
    end
    req = request(space, va | longint'(rng.below(4096)), ACC_LOAD);
    pick = rng.below(10);
    req.access = pick < 4 ? ACC_LOAD : (pick < 7 ? ACC_STORE : ACC_EXEC);
    req.priv_s = rng.percent(55);
    req.sum = rng.percent(50);
    req.mxr = rng.percent(25);
    req.vmxr = rng.percent(25);
    req.hlvx = req.virt && req.access == ACC_LOAD && rng.percent(20);

    // the hgatp of a host request is ignored
    if (!req.virt && rng.percent(50)) begin
      core_req_t other = request(spaces[rng.below(HOST_GROUP)][0], 0, ACC_LOAD);
      req.hgatp = other.hgatp;
    end
    return req;
  endfunction

  // fences
  function core_req_t guest_fence(int group, req_op_e op, bit rs1_x0, longint unsigned va,
                                  bit rs2_x0, int asid_index);
    core_req_t req;
    longint unsigned rs1 = va;
    if (op == OP_HFENCE_GVMA) begin
      longint unsigned gpa = final_gpa(spaces[group][asid_index], va);
      rs1 = gpa == NO_ADDRESS ? pick_target(group, PAGE_4K) >> 2 : gpa >> 2;
    end
    req = fence(spaces[group][asid_index], op, rs1_x0, rs1, rs2_x0, rng.percent(15));
    return req;
  endfunction

  function core_req_t any_fence(page_t page);
    int group = page.group;
    int index = rng.below(spaces[group].size());
    int pick = rng.below(3);
    req_op_e op = OP_SFENCE_VMA;
    core_req_t req;
    if (group != HOST_GROUP && pick == 1) op = OP_HFENCE_VVMA;
    if (group != HOST_GROUP && pick == 2) op = OP_HFENCE_GVMA;
    req = guest_fence(group, op, rng.percent(50), page.va, rng.percent(50), index);
    if (!req.rs2_x0 && rng.percent(10)) req.rs2 = 16'(rng.below(8));
    req.broadcast = rng.percent(20);
    return req;
  endfunction

  // a fence that removes the page in at least one context of its group
  function core_req_t kill_fence(page_t page);
    int group = page.group;
    int index = rng.below(spaces[group].size());
    int pick = rng.below(6);
    if (group == HOST_GROUP)
      case (pick % 3)
        0: return guest_fence(group, OP_SFENCE_VMA, 1'b0, page.va, 1'b1, index);
        1: return guest_fence(group, OP_SFENCE_VMA, 1'b1, 0, 1'b1, index);
        default: return guest_fence(group, OP_SFENCE_VMA, 1'b1, 0, 1'b0, index);
      endcase
    case (pick)
      0: return guest_fence(group, OP_HFENCE_VVMA, 1'b0, page.va, 1'b1, index);
      1: return guest_fence(group, OP_SFENCE_VMA, 1'b0, page.va, 1'b1, index);
      2: return guest_fence(group, OP_HFENCE_VVMA, 1'b1, 0, 1'b1, index);
      3: return guest_fence(group, OP_HFENCE_GVMA, 1'b1, 0, 1'b0, index);
      4: return guest_fence(group, OP_HFENCE_GVMA, 1'b0, page.va, 1'b0, index);
      default: return guest_fence(group, OP_HFENCE_VVMA, 1'b1, 0, 1'b0, index);
    endcase
  endfunction

  // While a change below a global pointer waits for its fence, the fences of its group carry no
  // ASID. The model takes such a leaf as private for an ASID fence and would bind the change from
  // that fence, but the design may keep the global entry until the covering fence.
  function tb_item send_fence(int group, core_req_t req, string name);
    tb_item item;
    if (group == open_group && cover_fence != null && !cover_fence.answered &&
        req.op != OP_HFENCE_GVMA) begin
      req.rs2_x0 = 1'b1;
      req.rs2 = '0;
    end
    item = send(rng.below(NUM_CORES), req, name);
    waiting_fences.push_back(item);
    fences_sent++;
    sent++;
    return item;
  endfunction

  // table changes
  function longint unsigned vs_flip(longint unsigned pte);
    longint unsigned options[$];
    options.push_back(PTE_USER);
    options.push_back(PTE_DIRTY);
    if ((pte & PTE_READ) != 0) options.push_back(PTE_EXEC);
    if ((pte & PTE_READ) != 0) options.push_back(PTE_WRITE);
    if ((pte & PTE_EXEC) != 0 && (pte & PTE_WRITE) == 0) options.push_back(PTE_READ);
    if (rng.percent(15)) return PTE_ACCESSED;
    return options[rng.below(options.size())];
  endfunction

  function longint unsigned g_flip(longint unsigned pte);
    longint unsigned options[$];
    options.push_back(PTE_DIRTY);
    if ((pte & PTE_READ) != 0) options.push_back(PTE_EXEC);
    if ((pte & PTE_READ) != 0) options.push_back(PTE_WRITE);
    if ((pte & PTE_EXEC) != 0 && (pte & PTE_WRITE) == 0) options.push_back(PTE_READ);
    if (rng.percent(10)) return PTE_USER;
    return options[rng.below(options.size())];
  endfunction

  // the model binds a change to every fence handshaken after it, so none may still wait at a port
  function bit fences_taken();
    tb_item left[$];
    foreach (waiting_fences[i])
    if (waiting_fences[i].accept_cycle < 0) left.push_back(waiting_fences[i]);
    waiting_fences = left;
    return left.size() == 0;
  endfunction

  function bit covers_all(core_req_t req, longint unsigned addrs[$], longint unsigned bits);
    foreach (addrs[i])
    if (dkt_dpi_covers(pack_request(req), addrs[i], dkt_dpi_peek(addrs[i]) ^ bits) == 0)
      return 1'b0;
    return 1'b1;
  endfunction

  // Entries below a global pointer change only under fences without an ASID, and in every space
  // of the group at once, so that the range stays mapped alike.
  function bit make_change();
    page_t page = pages[rng.below(pages.size())];
    int group = page.group;
    int index = rng.below(spaces[group].size());
    bit shared = page.region == REGION_TABLE || page.region == REGION_DIRECTORY;
    bit g_change = g_mode[group] != 0 && rng.percent(30);
    int pick = rng.below(3);
    bit rs1_x0 = rng.percent(40);
    bit rs2_x0 = rng.percent(40);
    longint unsigned addrs[$];
    longint unsigned bits;
    core_req_t req;

    if (page.region == REGION_IMPLICIT) return 1'b0;
    if (shared) index = 0;
    if (g_change) begin
      longint unsigned gpa = final_gpa(spaces[group][index], page.va);
      longint unsigned addr = gpa == NO_ADDRESS ? NO_ADDRESS : leaf_addr(g_space[group], gpa);
      if (addr == NO_ADDRESS) return 1'b0;
      addrs.push_back(addr);
      bits = g_flip(dkt_dpi_peek(addr));
      req  = guest_fence(group, OP_HFENCE_GVMA, rs1_x0, page.va, rs2_x0, index);
      if (!covers_all(req, addrs, bits))
        req = guest_fence(group, OP_HFENCE_GVMA, 1'b1, 0, 1'b1, index);
    end else begin
      req_op_e op = OP_SFENCE_VMA;
      if (shared) foreach (spaces[group][k]) addrs.push_back(leaf_addr(spaces[group][k], page.va));
      else addrs.push_back(leaf_addr(spaces[group][index], page.va));
      foreach (addrs[i]) if (addrs[i] == NO_ADDRESS) return 1'b0;
      bits = vs_flip(dkt_dpi_peek(addrs[0]));
      if (group != HOST_GROUP && pick == 1) op = OP_HFENCE_VVMA;
      if (group != HOST_GROUP && pick == 2) op = OP_HFENCE_GVMA;
      if (shared && op != OP_HFENCE_GVMA) rs2_x0 = 1'b1;
      req = guest_fence(group, op, rs1_x0, page.va, rs2_x0, index);
      if (!covers_all(req, addrs, bits)) begin
        op  = group == HOST_GROUP ? OP_SFENCE_VMA : OP_HFENCE_VVMA;
        req = guest_fence(group, op, 1'b1, 0, 1'b1, index);
      end
    end
    if (!covers_all(req, addrs, bits)) begin
      change_misses++;
      return 1'b0;
    end

    foreach (addrs[i]) dkt_dpi_poke(addrs[i], dkt_dpi_peek(addrs[i]) ^ bits);
    open_group  = shared && !g_change ? group : -1;
    cover_fence = send_fence(group, req, $sformatf("covering fence %0d", changes));
    changes++;
    return 1'b1;
  endfunction

  // traffic
  function void set_phase();
    int profile = rng.below(5);
    env.axi.latency_min = latency_low[profile];
    env.axi.latency_max = latency_high[profile];
    env.axi.ar_ready_percent = rng.percent(50) ? 100 : rng.range(40, 100);
    env.axi.r_valid_percent = rng.percent(50) ? 100 : rng.range(40, 100);
    foreach (env.cores[c]) begin
      env.cores[c].valid_percent = rng.percent(80) ? 100 : rng.range(50, 100);
      env.cores[c].ready_percent = rng.percent(50) ? 100 : rng.range(40, 100);
    end
  endfunction

  function bit core_free(int c);
    return env.cores[c].queue.size() == 0 && env.cores[c].current == null;
  endfunction

  task launch_burst(int number);
    int cores[$];
    int per_core;
    int waited = 0;
    int index = rng.below(pages.size());
    tb_perm_burst burst = new(index);

    if (rng.percent(35)) begin
      cores.push_back(rng.below(NUM_CORES));
      per_core = rng.range(3, 6);
    end else begin
      int count = rng.range(2, NUM_CORES);
      int first = rng.below(NUM_CORES);
      for (int k = 0; k < count; k++) cores.push_back((first + k) % NUM_CORES);
      per_core = rng.range(1, 3);
    end

    // every core of the burst starts in the same cycle
    forever begin
      bit free = 1'b1;
      foreach (cores[k]) free &= core_free(cores[k]);
      if (free || waited >= LAUNCH_WAIT || env.hung) break;
      @(posedge env.vif.clk);
      waited++;
    end

    foreach (cores[k])
      for (int r = 0; r < per_core; r++) begin
        string  name = $sformatf("burst %0d core %0d request %0d", number, cores[k], r);
        tb_item item = send(cores[k], translation(pages[index]), name);
        burst.items.push_back(item);
        translations.push_back(item);
        sent++;
      end
    bursts.push_back(burst);
  endtask

  virtual task body();
    int next_change = 0;
    bit change_due;
    set_phase();
    for (int number = 0; number < burst_count && !env.hung; number++) begin
      if (number % PHASE_BURSTS == PHASE_BURSTS - 1) begin
        drain("perm_mix phase");
        set_phase();
      end

      // the next change waits until the fence of the last one has been answered
      change_due = number >= next_change && (cover_fence == null || cover_fence.answered);
      if (change_due && fences_taken()) begin
        for (int attempt = 0; attempt < 8; attempt++) if (make_change()) break;
        next_change = number + change_every;
      end
      if (rng.percent(fence_percent)) begin
        page_t page = pages[rng.below(pages.size())];
        void'(send_fence(page.group, any_fence(page), "random fence"));
      end
      if (rng.percent(kill_percent)) begin
        page_t  page = pages[rng.below(pages.size())];
        tb_item kill = send_fence(page.group, kill_fence(page), "removing fence");
        kills++;
        wait_answered(kill);
      end

      launch_burst(number);
      repeat (rng.range(0, 24)) @(posedge env.vif.clk);
    end
    drain("perm_mix traffic");
    report();
  endtask

  // results
  function string share(longint count, longint total);
    return
        $sformatf("%0d (%0.1f%%)", count, total == 0 ? 0.0 : 100.0 * real'(count) / real'(total));
  endfunction

  function bit missed(tb_item item);
    return item.valid_cycle - item.accept_cycle - item.port_stalls > longint'(MISS_LATENCY);
  endfunction

  function bit vs_passed(tb_item item);
    return item.resp.status == RESP_OK ||
        (item.resp.status == RESP_GUEST_PAGE_FAULT && !item.resp.implicit_access);
  endfunction

  // a VS fault and a request that passed the VS check, both walked and outstanding together
  function bit fault_beside_pass(tb_item fault, tb_item pass);
    if (fault.resp.status != RESP_PAGE_FAULT || !vs_passed(pass)) return 1'b0;
    if (!missed(fault) || !missed(pass)) return 1'b0;
    return fault.accept_cycle <= pass.answer_cycle && pass.accept_cycle <= fault.answer_cycle;
  endfunction

  function void report();
    longint total = 0;
    longint ok = 0;
    longint page_faults = 0;
    longint access_faults = 0;
    longint implicit_faults = 0;
    longint by_cause[4][32];
    longint walked = 0;
    longint same_cycle = 0;
    longint back_to_back = 0;
    longint mixed = 0;
    int page_causes[3] = '{12, 13, 15};
    int guest_causes[3] = '{20, 21, 23};

    foreach (by_cause[status, cause]) by_cause[status][cause] = 0;
    foreach (translations[i]) begin
      tb_item item = translations[i];
      if (!item.answered) continue;
      total++;
      if (missed(item)) walked++;
      by_cause[item.resp.status][item.resp.cause]++;
      if (item.resp.status == RESP_OK) ok++;
      if (item.resp.status == RESP_PAGE_FAULT) page_faults++;
      if (item.resp.status == RESP_ACCESS_FAULT) access_faults++;
      if (item.resp.implicit_access) implicit_faults++;
    end

    foreach (bursts[b]) begin
      bit seen_same = 1'b0;
      bit seen_next = 1'b0;
      bit seen_mixed = 1'b0;
      tb_item items[$] = bursts[b].items;
      foreach (items[i])
      foreach (items[j]) begin
        if (i == j || !items[i].answered || !items[j].answered) continue;
        if (items[i].core != items[j].core && items[i].accept_cycle == items[j].accept_cycle)
          seen_same = 1'b1;
        if (items[i].core == items[j].core && items[j].accept_cycle == items[i].accept_cycle + 1)
          seen_next = 1'b1;
        if (fault_beside_pass(items[i], items[j])) seen_mixed = 1'b1;
      end
      if (seen_same) same_cycle++;
      if (seen_next) back_to_back++;
      if (seen_mixed) mixed++;
    end

    tb_log::info($sformatf(
                 "%0d bursts, %0d fences (%0d removing, %0d after a change), %0d changes not made",
                 bursts.size(),
                 fences_sent,
                 kills,
                 changes,
                 change_misses
                 ));
    tb_log::measure("perm_mix_ok", share(ok, total));
    foreach (page_causes[k])
    tb_log::measure($sformatf("perm_mix_page_fault_cause_%0d", page_causes[k]), share(
                    by_cause[RESP_PAGE_FAULT][page_causes[k]], total));
    foreach (guest_causes[k])
    tb_log::measure($sformatf("perm_mix_guest_page_fault_cause_%0d", guest_causes[k]), share(
                    by_cause[RESP_GUEST_PAGE_FAULT][guest_causes[k]], total));
    tb_log::measure("perm_mix_guest_page_fault_implicit", share(implicit_faults, total));
    tb_log::measure("perm_mix_access_fault", share(access_faults, total));
    tb_log::measure("perm_mix_answered_after_8_cycles", share(walked, total));
    tb_log::measure("perm_mix_bursts_same_cycle", share(same_cycle, longint'(bursts.size())));
    tb_log::measure("perm_mix_bursts_back_to_back", share(back_to_back, longint'(bursts.size())));
    tb_log::measure("perm_mix_bursts_fault_beside_pass", share(mixed, longint'(bursts.size())));

    if (env.sb.checked != sent)
      tb_log::error($sformatf("%0d requests and fences sent, %0d answered", sent, env.sb.checked));
    if (ok == 0 || page_faults == 0)
      tb_log::error("test setup: the traffic gave no success or no page fault");
    if (same_cycle == 0 || back_to_back == 0)
      tb_log::error("test setup: no burst was taken in one cycle on two cores, or back to back");
    if (mixed == 0)
      tb_log::error("test setup: no faulting miss was outstanding beside a miss that passed");
    if (changes == 0) tb_log::error("test setup: no table was changed");
    if (dkt_dpi_uncovered() != 0)
      tb_log::error(
          $sformatf(
          "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));
  endfunction
endclass
