// random traffic over a world that the testbench builds, so that it knows every target's leaves
class tb_random_test extends tb_test;
  typedef struct {
    int space;
    longint unsigned va;
    bit virt;
    bit vs_bare;
    bit [4:0] vs_bits;  // r w x u d
    bit [3:0] g_bits;  // r w x d
  } target_t;

  typedef struct {
    int space;
    int g;
    bit virt;
    int vs_mode;
    int g_mode;
  } space_info_t;

  typedef struct {
    int space;
    longint unsigned va;
    int size;
  } range_t;

  localparam longint unsigned PTE_GLOBAL = 64'h20;

  // An erring address answers with an error every time, and faults are never cached, so its
  // page is walked again on every request. About one address in 500 gives 1% of responses.
  localparam int RESPONSE_ERROR_PPM = 2000;

  longint requests;
  longint issued;
  int error_ppm;
  bit read_seen[longint unsigned];
  bit read_failed[longint unsigned];

  // world size
  int vms;
  int maps_per_space;
  int pages_per_map;

  // mix, in percent of requests
  int identity_percent;
  int unmapped_percent;
  int free_access_percent;
  int hot_percent;
  int hot_targets;
  int foreign_percent;
  int guest_percent;
  int switch_interval;

  space_info_t spaces[$];
  target_t targets[$];
  target_t hot[NUM_CORES][2][$];
  int by_space[int][$];
  int guest_spaces[$];
  int host_spaces[$];
  int current[NUM_CORES][2];

  // mappings, and the global vs leaves among them, with the vmid or host group of every space
  range_t maps[$];
  range_t globals[$];
  int group_of[int];
  int globals_cleared;
  longint switches;
  int identity_spaces[$];

  // measured mix
  tb_item watched[$];
  longint outcome[4];
  longint implicit_faults;
  longint within_hit;
  longint within_l2;
  longint identity_sent;
  longint unmapped_sent;
  longint free_sent;
  int corrupted;
  int entries;
  string label;

  function new(tb_env test_env);
    super.new(test_env);
    requests = 200000;
    issued = 0;
    vms = 8;
    maps_per_space = 40;
    pages_per_map = 4;
    identity_percent = 1;
    unmapped_percent = 3;
    free_access_percent = 6;
    hot_percent = 85;
    hot_targets = 24;
    foreign_percent = 1;
    guest_percent = 75;
    switch_interval = 2000;
    switches = 0;
    foreach (outcome[i]) outcome[i] = 0;
    implicit_faults = 0;
    within_hit = 0;
    within_l2 = 0;
    identity_sent = 0;
    unmapped_sent = 0;
    free_sent = 0;
    corrupted = 0;
    entries = 0;
    globals_cleared = 0;
    label = "random";
    error_ppm = RESPONSE_ERROR_PPM;
  endfunction

  // +axi_error_ppm sets the share of page-table addresses that answer with an error
  virtual function void configure();
    void'($value$plusargs("requests=%d", requests));
    void'($value$plusargs("axi_error_ppm=%d", error_ppm));
    malformed = 0.05;
    axi_error = real'(error_ppm) / 1.0e6;
  endfunction

  // page-size mix of vs (or single-stage) leaves and of g leaves
  function int pick_size(bit g_stage, int top);
    int weight[5] = g_stage ? '{40, 15, 25, 15, 5} : '{45, 15, 25, 10, 5};
    forever begin
      int pick = rng.below(100);
      int size = 0;
      while (pick >= weight[size]) begin
        pick -= weight[size];
        size++;
      end
      if (size <= top) return size;
    end
  endfunction

  function longint unsigned pick_pbmt();
    int pick = rng.below(10);
    return pick < 8 ? 0 : longint'(pick) - 7 << PTE_PBMT_LSB;
  endfunction

  function longint unsigned vs_attr();
    longint unsigned attr;
    int pick = rng.below(100);
    if (pick < 70) attr = VS_RWX;
    else if (pick < 80) attr = PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY;
    else if (pick < 88) attr = PTE_READ | PTE_EXEC | PTE_ACCESSED;
    else if (pick < 93) attr = PTE_EXEC | PTE_ACCESSED;
    else if (pick < 97) attr = PTE_READ | PTE_WRITE | PTE_ACCESSED;
    else attr = PTE_READ | PTE_ACCESSED;
    if (rng.percent(40)) attr |= PTE_USER;
    if (rng.percent(5)) attr |= 64'h20;
    return attr | pick_pbmt();
  endfunction

  function longint unsigned g_attr();
    longint unsigned attr;
    int pick = rng.below(100);
    if (pick < 80) attr = G_RWX;
    else if (pick < 88)
      attr = PTE_READ | PTE_USER | PTE_ACCESSED | PTE_DIRTY | (rng.percent(50) ? PTE_WRITE : 0);
    else if (pick < 94) attr = PTE_READ | PTE_EXEC | PTE_USER | PTE_ACCESSED;
    else if (pick < 97) attr = PTE_EXEC | PTE_USER | PTE_ACCESSED;
    else attr = PTE_READ | PTE_WRITE | PTE_USER | PTE_ACCESSED;
    return attr | pick_pbmt();
  endfunction

  function int top_size(int mode);
    return mode == 9 ? PAGE_512G : PAGE_1G;
  endfunction

  function longint unsigned page_in(longint unsigned base, int size);
    longint unsigned pages = size == PAGE_4K ? 1 : 64'h1 << (size == PAGE_64K ? 4 : 9 * (size - 1));
    longint unsigned offset = rng.percent(
        25
    ) ? rng.next() % pages : rng.next() % (pages < 4 ? pages : 4);
    return base + (offset << 12);
  endfunction

  // leaf permission bits as read back from the tables before they are corrupted
  function void record_target(space_info_t info, longint unsigned va);
    target_t t;
    longint unsigned addr;
    longint unsigned pte;
    longint unsigned gpa = va;
    t.space = info.space;
    t.va = va;
    t.virt = info.virt;
    t.vs_bare = info.vs_mode == 0;
    t.vs_bits = '1;
    t.g_bits = '1;
    if (info.vs_mode != 0) begin
      addr = leaf_addr(info.space, va);
      if (addr == NO_ADDRESS) return;
      pte = dkt_dpi_peek(addr);
      t.vs_bits = {pte[1], pte[2], pte[3], pte[4], pte[7]};
      if (info.virt && info.g_mode != 0) gpa = final_gpa(info.space, va);
    end
    if (info.virt && info.g_mode != 0) begin
      addr = leaf_addr(info.g, gpa);
      if (addr == NO_ADDRESS) return;
      pte = dkt_dpi_peek(addr);
      t.g_bits = {pte[1], pte[2], pte[3], pte[7]};
    end
    targets.push_back(t);
  endfunction

  // g leaves for the final page, the largest size that fits
  function void cover_final(space_info_t info, longint unsigned va);
    int size = pick_size(1, top_size(info.g_mode));
    longint unsigned attr = g_attr();
    while (size >= PAGE_4K && dkt_dpi_cover(info.space, va, size, attr) < 0) size--;
  endfunction

  function longint unsigned range_bytes(int size);
    return size == PAGE_64K ? 64'h1_0000 : 64'h1 << (12 + 9 * (size == PAGE_4K ? 0 : size - 1));
  endfunction

  function bit in_range(longint unsigned va, range_t r);
    return va - r.va < range_bytes(r.size);
  endfunction

  function bit same_group(int space, int other);
    return space != other && group_of[space] == group_of[other];
  endfunction

  // an address of another space of the group that falls in a global leaf may get that leaf
  function bit in_foreign_global(int space, longint unsigned va);
    foreach (globals[i])
    if (same_group(space, globals[i].space) && in_range(va, globals[i])) return 1;
    return 0;
  endfunction

  // A global leaf serves every context of its VMID, or every host context, so the model's answer
  // is the only legal one only where no other space of that group maps a page in its range.
  function void keep_globals_private();
    range_t kept[$];
    foreach (globals[i]) begin
      bit shared = 0;
      foreach (maps[m])
      if (same_group(
              globals[i].space, maps[m].space
          ) && (in_range(
              maps[m].va, globals[i]
          ) || in_range(
              globals[i].va, maps[m]
          )))
        shared = 1;
      if (shared) clear_global(globals[i]);
      else kept.push_back(globals[i]);
    end
    globals_cleared = globals.size() - kept.size();
    tb_log::info($sformatf(
                 "%0d global leaves, %0d of them made non-global", globals.size(), globals_cleared
                 ));
    globals = kept;
  endfunction

  function void clear_global(range_t r);
    longint unsigned addr = leaf_addr(r.space, r.va);
    if (addr == NO_ADDRESS) return;
    if (r.size == PAGE_64K)
      for (int k = 0; k < 16; k++) begin
        longint unsigned entry = (addr & ~64'h7f) + 64'(8 * k);
        dkt_dpi_poke(entry, dkt_dpi_peek(entry) & ~PTE_GLOBAL);
      end
    else dkt_dpi_poke(addr, dkt_dpi_peek(addr) & ~PTE_GLOBAL);
  endfunction

  virtual function void build();
    int modes[3] = '{0, 8, 9};
    int g;
    space_info_t made[$];

    foreach (modes[m]) begin
      space_info_t info;
      info.space = host_space(modes[m]);
      info.g = -1;
      info.virt = 1'b0;
      info.vs_mode = modes[m];
      info.g_mode = 0;
      made.push_back(info);
    end
    // every vm has four vs tables over one g stage
    for (int v = 0; v < vms; v++) begin
      int g_mode = modes[(v+1)%3];
      g = dkt_dpi_space(SPACE_G, g_mode, -1, g_mode == 0 ? 0 : next_vmid);
      if (g_mode != 0) next_vmid++;
      for (int k = 0; k < 4; k++) begin
        space_info_t info;
        int vs_mode = modes[k<3?k : 1];
        if (g_mode == 0 && vs_mode == 0 && v >= 3) continue;
        info.space = dkt_dpi_space(SPACE_VS, vs_mode, g, vs_mode == 0 ? 0 : next_asid);
        if (vs_mode != 0) next_asid++;
        dkt_dpi_set_pool(info.space, rng.below(g_mode == 9 ? 5 : 4));
        info.g = g;
        info.virt = 1'b1;
        info.vs_mode = vs_mode;
        info.g_mode = g_mode;
        made.push_back(info);
      end
    end

    foreach (made[s]) begin
      space_info_t info = made[s];
      core_req_t   context_req = request(info.space, 0, ACC_LOAD);
      spaces.push_back(info);
      group_of[info.space] = info.virt ? int'(context_req.hgatp.id[VMID_W-1:0]) : -1;
      if (info.vs_mode == 0 && info.g_mode == 0) begin
        identity_spaces.push_back(info.space);
        continue;
      end
      for (int m = 0; m < maps_per_space; m++) begin
        longint unsigned va;
        int stage_mode = info.vs_mode != 0 ? info.vs_mode : info.g_mode;
        int size = pick_size(info.vs_mode == 0, top_size(stage_mode));
        longint unsigned attr = info.vs_mode != 0 ? vs_attr() : g_attr();
        va = dkt_dpi_map_random(info.space, size, attr);
        if (va == NO_ADDRESS) continue;
        maps.push_back('{space: info.space, va: va, size: size});
        if (info.vs_mode != 0 && (attr & PTE_GLOBAL) != 0)
          globals.push_back('{space: info.space, va: va, size: size});
        for (int p = 0; p < pages_per_map; p++) begin
          longint unsigned page = page_in(va, size);
          if (info.virt && info.g_mode != 0 && info.vs_mode != 0) cover_final(info, page);
          record_target(info, page);
        end
      end
    end

    keep_globals_private();
    corrupted = dkt_dpi_corrupt_tables(entries);
    if (targets.size() < 1000)
      tb_log::error($sformatf("test setup: only %0d targets built", targets.size()));
    group_targets();
  endfunction

  // access fields that pass both stages' permission checks, when the leaves allow one
  function bit permitted(target_t t, ref core_req_t req);
    bit [2:0] allowed;
    bit vs_r = t.vs_bits[4];
    bit vs_w = t.vs_bits[3];
    bit vs_x = t.vs_bits[2];
    bit vs_u = t.vs_bits[1];
    bit vs_d = t.vs_bits[0];
    bit g_r = t.g_bits[3];
    bit g_w = t.g_bits[2];
    bit g_x = t.g_bits[1];
    bit g_d = t.g_bits[0];
    int pick;

    allowed[ACC_LOAD]  = (vs_r || vs_x) && (g_r || g_x);
    allowed[ACC_STORE] = vs_w && vs_d && g_w && g_d;
    allowed[ACC_EXEC]  = vs_x && g_x;
    if (allowed == 0) return 1'b0;

    do begin
      pick = rng.below(20);
      req.access = pick < 11 ? ACC_LOAD : (pick < 17 ? ACC_STORE : ACC_EXEC);
    end while (!allowed[req.access]);

    // u pages from u mode or with sum, s pages from s mode
    req.priv_s = t.vs_bare ? rng.percent(60) : !vs_u || (req.access != ACC_EXEC && rng.percent(40));
    req.sum = req.priv_s && vs_u ? 1'b1 : rng.percent(50);
    req.mxr = 1'b0;
    req.vmxr = 1'b0;
    req.hlvx = 1'b0;
    if (req.access == ACC_LOAD) begin
      if (!g_r) req.mxr = 1'b1;
      if (!vs_r) begin
        if (t.virt && !req.mxr && rng.percent(50)) req.vmxr = 1'b1;
        else req.mxr = 1'b1;
      end
      if (!req.mxr && rng.percent(10)) req.mxr = 1'b1;
      if (t.virt && vs_x && g_x && rng.percent(5)) req.hlvx = 1'b1;
    end
    return 1'b1;
  endfunction

  function void free_access(ref core_req_t req);
    int pick = rng.below(20);
    req.access = pick < 11 ? ACC_LOAD : (pick < 17 ? ACC_STORE : ACC_EXEC);
    req.priv_s = rng.percent(60);
    req.sum = rng.percent(50);
    req.mxr = rng.percent(20);
    req.vmxr = rng.percent(20);
    req.hlvx = req.virt && req.access == ACC_LOAD && rng.percent(5);
  endfunction

  // targets grouped by space, and a current guest and host space on every core
  function void group_targets();
    foreach (targets[i]) by_space[targets[i].space].push_back(i);
    foreach (by_space[space]) begin
      if (targets[by_space[space][0]].virt) guest_spaces.push_back(space);
      else host_spaces.push_back(space);
    end
    foreach (current[c]) begin
      current[c][1] = guest_spaces[(c/2)%guest_spaces.size()];
      current[c][0] = host_spaces[c%host_spaces.size()];
    end
  endfunction

  // a core runs one guest and one host context at a time, and neighbouring cores share them
  function target_t pick_target(int core);
    target_t t;
    int virt;
    if (rng.percent(foreign_percent)) return targets[rng.below(targets.size())];
    virt = rng.percent(guest_percent) || host_spaces.size() == 0 ? 1 : 0;
    if (rng.below(switch_interval) == 0) begin
      current[core][virt] = virt != 0 ? guest_spaces[rng.below(guest_spaces.size())] :
          host_spaces[rng.below(host_spaces.size())];
      hot[core][virt].delete();
      switches++;
    end
    if (hot[core][virt].size() > 0 && rng.percent(hot_percent))
      return hot[core][virt][rng.below(hot[core][virt].size())];
    t = targets[by_space[current[core][virt]][rng.below(by_space[current[core][virt]].size())]];
    if (hot[core][virt].size() < hot_targets) hot[core][virt].push_back(t);
    else hot[core][virt][rng.below(hot_targets)] = t;
    return t;
  endfunction

  virtual function core_req_t next_request(int core);
    core_req_t req;
    int pick = rng.below(100);
    if (pick < identity_percent && identity_spaces.size() > 0) begin
      int space = identity_spaces[rng.below(identity_spaces.size())];
      longint unsigned va = rng.next() >> 12;
      if (rng.percent(10)) va |= 64'h1 << rng.range(56, 63);
      req = request(space, va, ACC_LOAD);
      free_access(req);
      identity_sent++;
    end else if (pick < identity_percent + unmapped_percent) begin
      int space = current[core][rng.percent(guest_percent)?1 : 0];
      target_t t = targets[by_space[space][rng.below(by_space[space].size())]];
      longint unsigned va = t.va ^ (64'h1 << rng.range(12, 47));
      if (rng.percent(20)) va = rng.next() >> rng.below(24);
      if (in_foreign_global(t.space, va)) va = t.va;
      req = request(t.space, va, ACC_LOAD);
      free_access(req);
      unmapped_sent++;
    end else begin
      target_t t = pick_target(core);
      req = request(t.space, t.va | longint'(rng.below(4096)), ACC_LOAD);
      if (rng.percent(free_access_percent) || !permitted(t, req)) begin
        free_access(req);
        free_sent++;
      end
    end

    // a v=0 request carries some other space's hgatp, which it must ignore
    if (!req.virt && rng.percent(50)) begin
      core_req_t other = request(spaces[rng.below(spaces.size())].space, 0, ACC_LOAD);
      req.hgatp = other.hgatp;
    end
    return req;
  endfunction

  function void feed(int depth);
    foreach (env.cores[c])
    while (env.cores[c].queue.size() < depth && issued < requests) begin
      watched.push_back(send(c, next_request(c), $sformatf("request %0d", issued)));
      issued++;
    end
  endfunction

  // requests dropped by a reset are never answered
  function bit still_open(tb_item item);
    if (item.core < 0) return 1'b1;
    return env.cores[item.core].current == item || env.cores[item.core].outstanding[item.req.id] == item;
  endfunction

  // outcome and latency of every answered request
  function void tally();
    tb_item open[$];
    foreach (watched[i]) begin
      tb_item item = watched[i];
      if (!item.answered) begin
        if (still_open(item)) open.push_back(item);
        continue;
      end
      outcome[item.resp.status]++;
      if (item.resp.implicit_access) implicit_faults++;
      if (item.valid_cycle - item.accept_cycle - item.port_stalls <= 2) within_hit++;
      if (item.valid_cycle - item.accept_cycle - item.port_stalls <= 8) within_l2++;
    end
    watched = open;
  endfunction

  task traffic(longint cycles);
    longint stop = env.cycle + cycles;
    while (env.cycle < stop && issued < requests && !env.hung) begin
      feed(2);
      if (env.cycle % 4096 == 0) env.randomize_rates();
      if (env.cycle % 1024 == 0) tally();
      @(posedge env.vif.clk);
    end
  endtask

  function string share(longint count, longint total);
    return
        $sformatf("%0d (%0.1f%%)", count, total == 0 ? 0.0 : 100.0 * real'(count) / real'(total));
  endfunction

  function void report_mix();
    longint total = 0;
    tally();
    foreach (outcome[i]) total += outcome[i];
    tb_log::info($sformatf(
                 "sent: %0d identity, %0d unmapped or junk, %0d with access fields not matched to the leaves",
                 identity_sent,
                 unmapped_sent,
                 free_sent
                 ));
    tb_log::info($sformatf(
                 "tables: %0d of %0d entries malformed, %0d targets, %0d context switches",
                 corrupted,
                 entries,
                 targets.size(),
                 switches
                 ));
    tb_log::measure({label, "_ok"}, share(outcome[RESP_OK], total));
    tb_log::measure({label, "_page_fault"}, share(outcome[RESP_PAGE_FAULT], total));
    tb_log::measure({label, "_guest_page_fault"}, share(outcome[RESP_GUEST_PAGE_FAULT], total));
    tb_log::measure({label, "_guest_page_fault_implicit"}, share(implicit_faults, total));
    tb_log::measure({label, "_access_fault"}, share(outcome[RESP_ACCESS_FAULT], total));
    tb_log::measure({label, "_answered_within_2_cycles"}, share(within_hit, total));
    tb_log::measure({label, "_answered_within_8_cycles"}, share(within_l2, total));
    tb_log::measure({label, "_malformed_entries"}, share(longint'(corrupted), longint'(entries)));
    tb_log::measure({label, "_axi_error_replies"}, share(env.axi.error_replies, env.axi.reads));
  endfunction

  // distinct page-table addresses read, and those that answered with an error
  task watch_reads();
    longint unsigned pending[NUM_WALKERS];
    forever begin
      @(posedge env.vif.clk);
      #(DRIVE_DELAY + SAMPLE_DELAY);
      if (!env.vif.rst_n) continue;
      if (env.vif.axi_r_valid && env.vif.axi_r_ready) begin
        longint unsigned addr = pending[env.vif.axi_r.id];
        read_seen[addr] = 1'b1;
        if (env.vif.axi_r.resp[1]) read_failed[addr] = 1'b1;
      end
      if (env.vif.axi_ar_valid && env.vif.axi_ar_ready)
        pending[env.vif.axi_ar.id] = longint'(env.vif.axi_ar.addr);
    end
  endtask

  virtual task body();
    env.axi.latency_min = 1;
    env.axi.latency_max = 12;
    env.randomize_rates();
    fork
      watch_reads();
    join_none
    traffic(64'h7fff_ffff_ffff);
    drain("random traffic");
    report_mix();
    tb_log::measure({label, "_axi_error_addresses"}, share(
                    longint'(read_failed.num()), longint'(read_seen.num())));
    if (env.sb.checked != longint'(requests))
      tb_log::error($sformatf("%0d requests issued, %0d answered", requests, env.sb.checked));
  endtask
endclass

// reset in mid-traffic, and a request offered in the first cycle after it
class tb_reset_test extends tb_random_test;
  int rounds;

  function new(tb_env test_env);
    super.new(test_env);
    requests = 1000000;
    vms = 6;
    maps_per_space = 24;
    pages_per_map = 3;
    rounds = 4;
    label = "reset";
  endfunction

  virtual function void configure();
    super.configure();
    malformed = 0.02;
    axi_error = 0.005;
  endfunction

  virtual task before_reset();
    env.randomize_rates();
    traffic(longint'(rng.range(1500, 5000)));
  endtask

  virtual task body();
    tb_item first[NUM_CORES];
    int taken;
    env.axi.latency_min = 1;
    env.axi.latency_max = 10;

    for (int round = 0; round < rounds && !env.hung; round++) begin
      before_reset();

      // every core offers a request through the reset and in the first cycle after it
      env.assert_reset(rng.range(2, 7));
      env.set_rates(100, 100);
      repeat (rng.range(0, 4)) @(posedge env.vif.clk);
      feed(1);
      @(posedge env.vif.clk);
      env.release_reset();
      foreach (env.cores[c]) begin
        first[c] = env.cores[c].current;
        if (first[c] == null) tb_log::error($sformatf("core %0d offers nothing after reset", c));
      end
      #(SAMPLE_DELAY);
      taken = 0;
      foreach (first[c]) if (first[c] != null && first[c].accept_cycle >= 0) taken++;
      if (taken != 0)
        tb_log::error($sformatf(
                      "%0d cores had their request taken in the first cycle after reset, where ready stays low",
                      taken
                      ));
      traffic(longint'(rng.range(500, 1500)));
      drain($sformatf("after reset %0d", round));
      foreach (first[c])
      if (first[c] != null && !first[c].answered)
        tb_log::error($sformatf(
                      "core %0d: request offered in the first cycle after reset not answered", c));
    end
    report_mix();
  endtask
endclass

// reset while many walks are reading memory: cold pages, slow memory, no reuse
class tb_reset_walks_test extends tb_reset_test;
  longint walks_cut;

  function new(tb_env test_env);
    super.new(test_env);
    hot_percent = 0;
    foreign_percent = 100;
    identity_percent = 0;
    unmapped_percent = 0;
    rounds = 8;
    walks_cut = 0;
    label = "reset_walks";
  endfunction

  virtual task before_reset();
    longint limit;
    env.set_rates(100, 100);
    env.axi.latency_min = 8;
    env.axi.latency_max = 40;
    traffic(longint'(rng.range(300, 1200)));

    // the reset lands while at least eight reads are outstanding
    limit = env.cycle + 2000;
    while (env.axi.outstanding < 8 && env.cycle < limit) begin
      feed(2);
      @(posedge env.vif.clk);
    end
    if (env.axi.outstanding < 8)
      tb_log::error($sformatf("only %0d reads outstanding before the reset", env.axi.outstanding));
    walks_cut += longint'(env.axi.outstanding);
  endtask

  virtual task body();
    super.body();
    tb_log::info($sformatf(
                 "%0d reads outstanding when reset was asserted, over %0d resets", walks_cut, rounds
                 ));
  endtask
endclass
