// forced lookups on the L1 to L2 request interface made for one translation
class tb_again_track;
  tb_item item;
  int lookups;
  int forced;
  bit first_forced;
  longint forced_cycles[$];

  function new(tb_item tracked);
    item = tracked;
    lookups = 0;
    forced = 0;
    first_forced = 1'b0;
  endfunction

  function string cycles_text();
    string text = "";
    foreach (forced_cycles[i]) text = {text, $sformatf(" %0d", forced_cycles[i])};
    return text;
  endfunction
endclass

// one read of a VS leaf on the AXI port, -1 until its beat is seen
class tb_leaf_read;
  int walker;
  longint issued;
  longint returned;

  function new(int id, longint cycle);
    walker   = id;
    issued   = cycle;
    returned = -1;
  endfunction
endclass

// one page of the race, with the timing of its load and stores
class tb_again_round;
  string name;
  bit fixed;
  longint unsigned va;
  longint unsigned leaf;
  int latency;
  int shift;
  int delay_low;
  int delay_high;

  tb_item fetch;
  tb_item load;
  tb_again_track load_track;
  longint start;
  longint store_first;
  int stores;
  tb_leaf_read reads[$];

  // forced lookups of the load that met another walk of its page, and the first of them
  int met_lookups;
  longint met_cycle;
  tb_leaf_read met_read;

  function new(string label);
    name = label;
    fixed = 1'b0;
    fetch = null;
    load = null;
    load_track = null;
    store_first = -1;
    stores = 0;
    met_lookups = 0;
    met_cycle = -1;
    met_read = null;
  endfunction
endclass

// Sv39 over Sv39x4 with one VM and one ASID. In a 2 MiB region the even 4K pages have VS leaves
// without W, and the odd pages with VA bit 16 clear, whose L2 bank differs from the even pages',
// carry every right. Cores 0, 2 and 4 to 7 keep eight loads of odd pages outstanding, so that
// the lookups of core 2 wait at the L2 front, while cores 1 and 3 store to the page that core 2
// loads and send the store again on each page fault. No fence is sent.
class tb_walk_again_base extends tb_cycle_base;
  localparam longint unsigned VS_NO_WRITE = PTE_READ | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned REGION_BYTES = 64'h20_0000;
  localparam int REGION_PAGES = 512;
  localparam int LOAD_CORE = 2;
  localparam int STORE_CORE_A = 1;
  localparam int STORE_CORE_B = 3;
  localparam int BACKGROUND_DEPTH = 8;
  localparam int MAX_FORCED = 1;

  // the fixed timing: memory answers in 5 cycles, the stores are handed over 12 cycles after
  // the load and offered again 1 to 5 cycles after each fault
  localparam int FIXED_LATENCY = 5;
  localparam int STORE_LEAD = 12;
  localparam int DELAY_HIGH = 4;
  localparam int SHIFT_HIGH = 40;
  localparam int LATENCY_LOW = 3;
  localparam int LATENCY_HIGH = 8;

  localparam int WARM_GAP = 64;
  localparam int ROUND_GAP = 8;
  localparam int STORE_LIMIT = 200;
  localparam int DONE_AFTER_BEAT = 2;

  int vs;
  int g;
  longint unsigned region;
  longint unsigned next_gpa;
  longint unsigned regions[$];
  longint unsigned odd_pages[$];
  longint unsigned warm_pages[$];
  tb_again_round rounds[$];
  tb_again_round watched;

  // tracking
  tb_again_track tracks[NUM_CORES][$];
  longint forced_total;
  longint forced_unowned;
  longint forced_shared;
  longint over_limit;

  // answered loads and rounds that met a store walk, by phase (index 1 for the fixed timing)
  int phase_loads[2];
  int phase_met[2];

  // background loads
  bit feeding;
  bit feed_paused[NUM_CORES];
  tb_item background[NUM_CORES][$];

  function new(tb_env test_env);
    super.new(test_env);
    forced_total = 0;
    forced_unowned = 0;
    forced_shared = 0;
    over_limit = 0;
    phase_loads = '{0, 0};
    phase_met = '{0, 0};
    feeding = 1'b0;
    foreach (feed_paused[c]) feed_paused[c] = 1'b0;
    watched = null;
  endfunction

  function bit background_core(int core);
    return core != STORE_CORE_A && core != STORE_CORE_B;
  endfunction

  // tables
  function longint unsigned fresh_region();
    longint unsigned base;
    bit taken;
    do begin
      base  = longint'(rng.range(1, (1 << 17) - 1)) << 21;
      taken = 1'b0;
      foreach (regions[i]) if (regions[i] == base) taken = 1'b1;
    end while (taken);
    regions.push_back(base);
    return base;
  endfunction

  function void map_page(longint unsigned va, longint unsigned vs_attr, longint unsigned g_attr);
    if (dkt_dpi_map(vs, va, next_gpa, PAGE_4K, vs_attr) != 0)
      tb_log::error($sformatf("test setup: %h not mapped", va));
    else if (dkt_dpi_cover(vs, va, PAGE_4K, g_attr) < 0)
      tb_log::error($sformatf("test setup: no G leaf for %h", va));
    next_gpa += 64'h1000;
  endfunction

  // even pages with the given leaves, and the odd pages with VA bit 16 clear when asked
  function void map_region(longint unsigned base, longint unsigned even_vs, longint unsigned even_g,
                           bit with_odd);
    for (int offset = 0; offset < REGION_PAGES; offset++) begin
      longint unsigned va = base + (longint'(offset) << 12);
      if (offset % 2 == 0) map_page(va, even_vs, even_g);
      else if (with_odd && (offset & 16) == 0) begin
        map_page(va, VS_RWX, G_RWX);
        odd_pages.push_back(va);
      end
    end
  endfunction

  function void build_space();
    vs = guest_space(8, 8, PAGE_4K, g);
    next_gpa = longint'(rng.range(1, (1 << 18) - 1)) << 21;
    region = fresh_region();
  endfunction

  function void shuffle(ref longint unsigned pages[$]);
    for (int i = pages.size() - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      longint unsigned swap = pages[i];
      pages[i] = pages[j];
      pages[j] = swap;
    end
  endfunction

  // requests
  function tb_item issue(int core, core_req_t req, string name, longint at, bit front);
    tb_item item = new(req, name);
    tb_again_track track = new(item);
    item.not_before = at;
    if (front) env.cores[core].queue.push_front(item);
    else env.cores[core].queue.push_back(item);
    tracks[core].push_back(track);
    return item;
  endfunction

  function tb_again_track track_of(int core, tb_item item);
    foreach (tracks[core][i]) if (tracks[core][i].item == item) return tracks[core][i];
    return null;
  endfunction

  function core_req_t odd_load();
    longint unsigned va = odd_pages[rng.below(odd_pages.size())];
    return request(vs, va | (longint'(rng.below(512)) << 3), ACC_LOAD);
  endfunction

  function bit answered_now(int core, tb_item item);
    core_resp_t resp = env.vif.core_resp[core];
    return item.accept_cycle >= 0 && !item.answered && env.vif.core_resp_valid[core] &&
        env.vif.core_resp_ready[core] && resp.id == item.req.id;
  endfunction

  // A lookup handshaken in the cycle before belongs to the translations of its core and page
  // that were outstanding then, so every translation of the page on that core is charged.
  task attribute();
    forever begin
      settle();
      while (tb_probe::requests.size() > 0) begin
        tb_probe::l2_request_t request = tb_probe::requests.pop_front();
        int core = int'(request.core);
        int owners = 0;
        foreach (tracks[core][i]) begin
          tb_again_track track = tracks[core][i];
          tb_item item = track.item;
          if (item.accept_cycle < 0 || item.answered) continue;
          if (VPN_W'(item.req.rs1 >> 12) != request.vpn) continue;
          owners++;
          if (track.lookups == 0) track.first_forced = request.force_walk;
          track.lookups++;
          if (!request.force_walk) continue;
          track.forced++;
          track.forced_cycles.push_back(env.cycle - 1);
          tb_log::info($sformatf(
                       "core %0d slot %0d: forced lookup %0d of %s id %0d",
                       core,
                       request.slot,
                       track.forced,
                       item.name,
                       item.req.id
                       ));
          if (track.forced == MAX_FORCED + 1) begin
            over_limit++;
            tb_log::error($sformatf(
                          "core %0d %s id %0d: %0d forced lookups on the L1 to L2 request interface in cycles%s, at most %0d without fences (accepted in cycle %0d)",
                          core,
                          item.name,
                          item.req.id,
                          track.forced,
                          track.cycles_text(),
                          MAX_FORCED,
                          item.accept_cycle
                          ));
          end
        end
        if (!request.force_walk) continue;
        forced_total++;
        if (owners > 1) forced_shared++;
        if (owners == 0) begin
          forced_unowned++;
          tb_log::error($sformatf(
                        "core %0d slot %0d: forced lookup of page %h in cycle %0d with no translation of that page outstanding",
                        core,
                        request.slot,
                        request.vpn,
                        env.cycle - 1
                        ));
        end
      end

      // answered translations leave the lists, those of the rounds keep their own reference
      foreach (tracks[c]) begin
        tb_again_track left[$];
        foreach (tracks[c][i]) if (!tracks[c][i].item.answered) left.push_back(tracks[c][i]);
        tracks[c] = left;
      end
    end
  endtask

  // eight loads of odd pages outstanding on every background core
  task feed();
    while (feeding && !env.hung) begin
      foreach (background[c]) begin
        tb_item open[$];
        if (!background_core(c)) continue;
        foreach (background[c][i]) if (!background[c][i].answered) open.push_back(background[c][i]);
        background[c] = open;
        while (!feed_paused[c] && background[c].size() < BACKGROUND_DEPTH) begin
          tb_item item = issue(c, odd_load(), "background load", env.cycle + 1, 1'b0);
          item.expect_status(RESP_OK);
          background[c].push_back(item);
        end
      end
      settle();
    end
  endtask

  // Every read is kept by walker until its beat, because the beats of one ID come in order.
  task watch_leaf();
    tb_leaf_read open[NUM_WALKERS][$];
    forever begin
      @(posedge env.vif.clk);
      #(DRIVE_DELAY + SAMPLE_DELAY);
      if (!env.vif.rst_n) continue;
      if (env.vif.axi_r_valid && env.vif.axi_r_ready) begin
        int walker = int'(env.vif.axi_r.id);
        if (open[walker].size() != 0) begin
          tb_leaf_read read = open[walker].pop_front();
          read.returned = env.cycle;
        end
      end
      if (env.vif.axi_ar_valid && env.vif.axi_ar_ready) begin
        tb_leaf_read read = new(int'(env.vif.axi_ar.id), env.cycle);
        open[read.walker].push_back(read);
        if (watched != null && longint'(env.vif.axi_ar.addr) == (watched.leaf & ~64'h7))
          watched.reads.push_back(read);
      end
    end
  endtask

  task start_traffic();
    tb_probe::requests.delete();
    tb_probe::keep_requests = 1'b1;
    fork
      attribute();
      watch_leaf();
    join_none
    feeding = 1'b1;
    fork
      feed();
    join_none
    repeat (WARM_GAP) settle();
  endtask

  task stop_traffic(string what);
    feeding = 1'b0;
    settle();
    drain(what);
    repeat (4) settle();
    tb_probe::keep_requests = 1'b0;
  endtask

  // every warm page translated once, so that the walk caches hold the paths to the leaf tables
  task warm();
    int core = 0;
    quiet_memory(FIXED_LATENCY);
    foreach (warm_pages[i]) begin
      tb_item item;
      do core = (core + 1) % NUM_CORES; while (!background_core(core));
      item = issue(core, request(vs, warm_pages[i], ACC_LOAD), "warm load", 0, 1'b0);
      item.expect_status(RESP_OK);
    end
    drain("warm-up loads");
  endtask

  function core_req_t store_of(tb_again_round run);
    return request(vs, run.va + 64'h28, ACC_STORE);
  endfunction

  // a store, then another one after each page fault until the load of the page is answered
  task store_loop(int core, tb_again_round run, longint first_at);
    tb_item item;
    while (env.cycle < first_at - 1 && !env.hung) settle();
    item = issue(core, store_of(run), {run.name, ", store"}, first_at, 1'b1);
    item.expect_status(RESP_PAGE_FAULT);
    run.stores++;
    while (!env.hung) begin
      settle();
      if (!answered_now(core, item)) continue;
      if ((run.load != null && run.load.answered) || run.stores >= STORE_LIMIT) break;
      item = issue(
          core,
          store_of(
              run
          ),
          {
            run.name, ", store"
          },
          env.cycle + 1 + longint'(rng.range(
              run.delay_low, run.delay_high
          )),
          1'b1
      );
      item.expect_status(RESP_PAGE_FAULT);
      run.stores++;
    end
    while (!item.answered && !env.hung) settle();
  endtask

  task place_load(tb_again_round run, longint at, resp_status_e status);
    while (env.cycle < at - 1 && !env.hung) settle();
    run.load =
        issue(LOAD_CORE, request(vs, run.va + 64'h40, ACC_LOAD), {run.name, ", load"}, at, 1'b1);
    run.load.expect_status(status);
    run.load_track = track_of(LOAD_CORE, run.load);
    while (!run.load.answered && !env.hung) settle();
  endtask

  // A walk presents its done two cycles after its leaf beat at the earliest, and a forced lookup
  // follows the done of the walk before it. A leaf read issued by the cycle of the forced lookup,
  // with its beat at most two cycles earlier, is therefore another walk that still held the page.
  function void find_meets(tb_again_round run);
    if (run.load_track == null) return;
    foreach (run.load_track.forced_cycles[i]) begin
      longint at = run.load_track.forced_cycles[i];
      foreach (run.reads[k]) begin
        tb_leaf_read read = run.reads[k];
        if (read.issued > at) continue;
        if (read.returned >= 0 && read.returned < at - longint'(DONE_AFTER_BEAT)) continue;
        run.met_lookups++;
        if (run.met_read == null) begin
          run.met_cycle = at;
          run.met_read  = read;
        end
        break;
      end
    end
    if (run.met_read != null)
      tb_log::info($sformatf(
                   "%s: forced lookup in cycle %0d met walker %0d with the VS leaf read from cycle %0d to %0d",
                   run.name,
                   run.met_cycle,
                   run.met_read.walker,
                   run.met_read.issued,
                   run.met_read.returned
                   ));
  endfunction

  // the load in cycle base + shift and both stores in cycle base + 12
  task race(tb_again_round run, resp_status_e load_status);
    longint base;
    quiet_memory(run.latency);
    base = env.cycle + 2;
    run.start = env.cycle;
    run.store_first = base + longint'(STORE_LEAD);
    watched = run;
    fork
      place_load(run, base + longint'(run.shift), load_status);
      store_loop(STORE_CORE_A, run, run.store_first);
      store_loop(STORE_CORE_B, run, run.store_first);
    join
    watched = null;
    find_meets(run);
    repeat (ROUND_GAP) settle();
  endtask

  function string round_text(tb_again_round run);
    string first = "-";
    string reads = "";
    if (run.load_track != null) first = run.load_track.first_forced ? "forced" : "not forced";
    foreach (run.reads[i])
    reads = {
      reads,
      $sformatf(
          " %0d (walker %0d) to %0d",
          run.reads[i].issued,
          run.reads[i].walker,
          run.reads[i].returned
      )
    };
    return $sformatf(
        "%s: memory %0d, load %0d cycles after the store offer, resend %0d to %0d, load taken %0d answered %0d, forced lookups %0d in cycles%s, first lookup %s, %0d stores, %0d leaf reads in cycles%s, %0d forced lookups met a store walk",
        run.name,
        run.latency,
        run.shift - STORE_LEAD,
        run.delay_low,
        run.delay_high,
        run.load.accept_cycle,
        run.load.valid_cycle,
        run.load_track == null ? -1 : run.load_track.forced,
        run.load_track == null ? "" : run.load_track.cycles_text(),
        first,
        run.stores,
        run.reads.size(),
        reads,
        run.met_lookups
    );
  endfunction

  // figures of one phase, returning its loads that made a forced lookup
  function int summarize(string prefix, bit fixed);
    int loads = 0;
    int again = 0;
    int twice = 0;
    int first_forced = 0;
    int forced_max = 0;
    longint forced_sum = 0;
    longint latency_max = 0;
    longint store_sum = 0;
    int shared_leaf = 0;
    int met = 0;
    foreach (rounds[i]) begin
      tb_again_round run = rounds[i];
      int forced;
      if (run.fixed != fixed || run.load == null || !run.load.answered) continue;
      forced = run.load_track == null ? 0 : run.load_track.forced;
      loads++;
      forced_sum += longint'(forced);
      if (forced >= 1) again++;
      if (forced >= 2) twice++;
      if (forced > forced_max) forced_max = forced;
      if (run.load_track != null && run.load_track.first_forced) first_forced++;
      if (run.load.valid_cycle - run.load.accept_cycle > latency_max)
        latency_max = run.load.valid_cycle - run.load.accept_cycle;
      store_sum += longint'(run.stores);
      if (run.reads.size() >= 2) shared_leaf++;
      if (run.met_read != null) met++;
    end
    tb_log::measure({prefix, "_loads"}, $sformatf("%0d", loads));
    tb_log::measure({prefix, "_forced_lookups"}, $sformatf("%0d", forced_sum));
    tb_log::measure({prefix, "_loads_forced_once_or_more"}, $sformatf("%0d", again));
    tb_log::measure({prefix, "_loads_forced_twice_or_more"}, $sformatf("%0d", twice));
    tb_log::measure({prefix, "_forced_max"}, $sformatf("%0d", forced_max));
    tb_log::measure({prefix, "_first_lookup_forced"}, $sformatf("%0d", first_forced));
    tb_log::measure({prefix, "_load_latency_max"}, $sformatf("%0d", latency_max));
    tb_log::measure({prefix, "_stores"}, $sformatf("%0d", store_sum));
    tb_log::measure({prefix, "_rounds_with_two_leaf_reads"}, $sformatf("%0d", shared_leaf));
    tb_log::measure({prefix, "_rounds_meeting_store_walk"}, $sformatf("%0d", met));
    phase_loads[fixed] = loads;
    phase_met[fixed]   = met;
    return again;
  endfunction

  // cover of the race, after both phases are summarized
  function void check_meets(string test);
    tb_log::info($sformatf(
                 "cover %s: a forced lookup of the load met a running store walk of its page in %0d of %0d fixed rounds and %0d of %0d drawn rounds",
                 test,
                 phase_met[1],
                 phase_loads[1],
                 phase_met[0],
                 phase_loads[0]
                 ));
    if (phase_met[1] == 0)
      tb_log::error(
          "test setup: no forced lookup of the fixed rounds met a store walk of its page that had begun, so the rounds no longer race the two");
  endfunction

  function void report_rounds();
    foreach (rounds[i]) begin
      tb_again_round run = rounds[i];
      if (run.load != null && run.load_track != null && run.load_track.forced >= 1)
        tb_log::info(round_text(run));
    end
  endfunction

  function void report_totals(string prefix);
    tb_log::measure({prefix, "_forced_lookups_all"}, $sformatf("%0d", forced_total));
    tb_log::measure({prefix, "_translations_over_limit"}, $sformatf("%0d", over_limit));
    if (forced_shared != 0)
      tb_log::info($sformatf(
                   "%0d forced lookups were charged to more than one translation of their page",
                   forced_shared
                   ));
  endfunction

  function tb_again_round make_round(string label, longint unsigned va, bit fixed);
    tb_again_round run = new(label);
    run.va = va;
    run.leaf = leaf_addr(vs, va);
    run.fixed = fixed;
    if (fixed) begin
      run.latency = FIXED_LATENCY;
      run.shift = 0;
      run.delay_low = 0;
      run.delay_high = DELAY_HIGH;
    end else begin
      run.latency = rng.range(LATENCY_LOW, LATENCY_HIGH);
      run.shift = rng.range(0, SHIFT_HIGH);
      run.delay_low = rng.range(0, DELAY_HIGH);
      run.delay_high = run.delay_low;
    end
    return run;
  endfunction
endclass

// Each round loads a fresh even page on core 2 while cores 1 and 3 store to it. The load walks,
// and when it joins a store walk too late for its class to be counted it walks again, at most once.
class tb_walk_again_repeat_test extends tb_walk_again_base;
  int fixed_rounds;
  int sweep_rounds;

  function new(tb_env test_env);
    super.new(test_env);
    fixed_rounds = 128;
    sweep_rounds = 128;
  endfunction

  virtual function void configure();
    void'($value$plusargs("fixed=%d", fixed_rounds));
    void'($value$plusargs("sweep=%d", sweep_rounds));
  endfunction

  virtual function void build();
    longint unsigned pages[$];
    build_space();
    map_region(region, VS_NO_WRITE, G_RWX, 1'b1);
    warm_pages = odd_pages;
    for (int offset = 0; offset < REGION_PAGES; offset += 2)
    pages.push_back(region + (longint'(offset) << 12));
    shuffle(pages);
    if (fixed_rounds + sweep_rounds > pages.size())
      tb_log::error($sformatf(
                    "test setup: %0d rounds asked for, the region has %0d even pages",
                    fixed_rounds + sweep_rounds,
                    pages.size()
                    ));
    foreach (pages[i]) begin
      bit fixed = i < fixed_rounds;
      if (i >= fixed_rounds + sweep_rounds) break;
      rounds.push_back(
          make_round(
          $sformatf("%s round %0d page %h", fixed ? "fixed" : "sweep", i, pages[i]), pages[i], fixed
          ));
    end
    tb_log::info($sformatf(
                 "region %h, %0d odd pages, %0d rounds", region, odd_pages.size(), rounds.size()));
  endfunction

  virtual task body();
    int fixed_again;
    int sweep_again;
    warm();
    start_traffic();
    foreach (rounds[i]) begin
      if (env.hung) break;
      race(rounds[i], RESP_OK);
    end
    stop_traffic("walk_again_repeat traffic");

    report_rounds();
    fixed_again = summarize("walk_again_repeat_fixed", 1'b1);
    sweep_again = summarize("walk_again_repeat_sweep", 1'b0);
    report_totals("walk_again_repeat");
    check_meets("walk_again_repeat");
    if (fixed_again == 0 || sweep_again == 0)
      tb_log::error($sformatf(
                    "test setup: %0d loads of the fixed rounds and %0d of the drawn ones walked again, so a set of rounds never joined a store walk late",
                    fixed_again,
                    sweep_again
                    ));
  endtask
endclass

// The VS leaf has R and X without W and the G leaf X and U without R or W, so a fetch translates,
// a store faults at the VS leaf and a load faults in the G stage. Each round fetches a fresh page
// on core 2, which fills its L1, evicts the page from the L2 with fills of its own set, and then
// races the load of core 2, which hits in its L1 and replays, with the stores of cores 1 and 3.
class tb_walk_again_replay_test extends tb_walk_again_base;
  localparam longint unsigned VS_LEAF = PTE_READ | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned G_LEAF = PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
  localparam int CONFLICT_REGIONS = 8;
  localparam int EVICT_SETTLE = 40;
  localparam int FEED_LEAD = 24;

  int fixed_rounds;
  int sweep_rounds;
  longint unsigned conflicts[$];

  function new(tb_env test_env);
    super.new(test_env);
    fixed_rounds = 64;
    sweep_rounds = 64;
  endfunction

  virtual function void configure();
    void'($value$plusargs("fixed=%d", fixed_rounds));
    void'($value$plusargs("sweep=%d", sweep_rounds));
  endfunction

  function dkt_l2_pkg::l2_place_t place(longint unsigned va, page_size_e size);
    return dkt_l2_pkg::l2_place(VPN_W'(va >> 12), size);
  endfunction

  // regions whose even 4K pages fall in the bank of the even pages of the region of the race
  function void pick_conflicts();
    int tries = 0;
    while (conflicts.size() < CONFLICT_REGIONS && tries < 10000) begin
      longint unsigned base = fresh_region();
      tries++;
      if (place(base, SIZE_2M).bank != place(region, SIZE_2M).bank) continue;
      conflicts.push_back(base);
      map_region(base, VS_RWX, G_RWX, 1'b0);
      map_page(base + 64'h1000, VS_RWX, G_RWX);
      warm_pages.push_back(base + 64'h1000);
    end
    if (conflicts.size() < CONFLICT_REGIONS)
      tb_log::error("test setup: too few regions in the bank of the race");
  endfunction

  // one page of each conflict region at the page's offset and one at its neighbour in VA bit 16
  function void conflict_pages(longint unsigned va, output longint unsigned pages[$]);
    longint unsigned offset = va & (REGION_BYTES - 1);
    dkt_l2_pkg::l2_place_t home = place(va, SIZE_4K);
    pages.delete();
    foreach (conflicts[k]) begin
      pages.push_back(conflicts[k] + offset);
      pages.push_back(conflicts[k] + (offset ^ 64'h1_0000));
    end
    foreach (pages[i]) begin
      dkt_l2_pkg::l2_place_t other = place(pages[i], SIZE_4K);
      if (other.bank != home.bank || other.set != home.set)
        tb_log::error($sformatf("test setup: %h is not in the L2 set of %h", pages[i], va));
    end
  endfunction

  virtual function void build();
    longint unsigned pages[$];
    build_space();
    map_region(region, VS_LEAF, G_LEAF, 1'b1);
    warm_pages = odd_pages;
    pick_conflicts();

    // pages with VA bit 16 clear, one to an L2 set
    for (int offset = 0; offset < REGION_PAGES; offset += 2)
    if ((offset & 16) == 0) pages.push_back(region + (longint'(offset) << 12));
    shuffle(pages);
    if (fixed_rounds + sweep_rounds > pages.size())
      tb_log::error($sformatf(
                    "test setup: %0d rounds asked for, the region has %0d L2 sets of even pages",
                    fixed_rounds + sweep_rounds,
                    pages.size()
                    ));
    foreach (pages[i]) begin
      bit fixed = i < fixed_rounds;
      if (i >= fixed_rounds + sweep_rounds) break;
      rounds.push_back(
          make_round(
          $sformatf("%s round %0d page %h", fixed ? "fixed" : "sweep", i, pages[i]), pages[i], fixed
          ));
    end
    tb_log::info(
        $sformatf(
        "region %h, %0d conflict regions, %0d rounds", region, conflicts.size(), rounds.size()));
  endfunction

  // the fetch fills the L1 of core 2, then sixteen fills of the page's set evict it from the L2
  task prepare(tb_again_round run);
    longint unsigned pages[$];
    tb_item evictions[$];
    int core = 3;
    quiet_memory(FIXED_LATENCY);
    feed_paused[LOAD_CORE] = 1'b1;
    run.fetch = issue(
        LOAD_CORE,
        request(
            vs, run.va + 64'h10, ACC_EXEC
        ),
        {
          run.name, ", fetch"
        },
        env.cycle + 1,
        1'b1
    );
    run.fetch.expect_status(RESP_OK);
    while (!run.fetch.answered && !env.hung) settle();

    conflict_pages(run.va, pages);
    foreach (pages[i]) begin
      tb_item item;
      core = core == 7 ? 4 : core + 1;
      item = issue(core, request(vs, pages[i], ACC_LOAD), {run.name, ", eviction"}, env.cycle + 1,
                   1'b1);
      item.expect_status(RESP_OK);
      evictions.push_back(item);
    end
    foreach (evictions[i]) while (!evictions[i].answered && !env.hung) settle();
    repeat (EVICT_SETTLE) settle();
    feed_paused[LOAD_CORE] = 1'b0;
    repeat (FEED_LEAD) settle();
  endtask

  virtual task body();
    int replayed = 0;
    int store_walked = 0;
    warm();
    start_traffic();
    foreach (rounds[i]) begin
      if (env.hung) break;
      prepare(rounds[i]);
      race(rounds[i], RESP_GUEST_PAGE_FAULT);
      if (rounds[i].load_track != null && rounds[i].load_track.first_forced) replayed++;
      if (rounds[i].reads.size() > 1) store_walked++;
    end
    stop_traffic("walk_again_replay traffic");

    report_rounds();
    void'(summarize("walk_again_replay_fixed", 1'b1));
    void'(summarize("walk_again_replay_sweep", 1'b0));
    tb_log::measure("walk_again_replay_rounds_replayed", $sformatf("%0d", replayed));
    tb_log::measure("walk_again_replay_rounds_with_store_walk", $sformatf("%0d", store_walked));
    report_totals("walk_again_replay");
    check_meets("walk_again_replay");
    if (replayed == 0)
      tb_log::error("test setup: no load of the race hit in the L1 and replayed in the G stage");
    if (store_walked == 0)
      tb_log::error("test setup: no store walked its page beside the load, so the L2 kept it");
  endtask
endclass
