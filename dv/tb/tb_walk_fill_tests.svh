// A page is walked, alone or beside two walks of its neighbour, and another core looks it up
// a set number of cycles after the walk's response. A lookup that comes before the walk's fill
// reaches the L2 walks again, which the interface allows, so those are counted, not failed.
class tb_walk_fill_kept_test extends tb_fence_base;
  localparam int MODES = 2;
  localparam int TWIN_DELAYS = 11;
  localparam int TWIN_STEP = 4;
  localparam int SINGLE_DELAYS = 9;
  localparam int SINGLE_STEP = 2;
  localparam int REPEATS = 2;
  localparam int LONG_GAP = 200;
  localparam int LONG_SETUPS = 6;
  localparam int L2_HIT_BOUND = 8;

  int space[MODES];
  int g_space[MODES];
  longint unsigned pages[MODES][$];
  int used[MODES];

  // results by mode and delay
  int twin_walked[MODES][TWIN_DELAYS];
  int twin_count[MODES][TWIN_DELAYS];
  int single_walked[MODES][SINGLE_DELAYS];
  int single_count[MODES][SINGLE_DELAYS];
  int long_walked[MODES];
  longint long_latency_max[MODES];
  longint again_latency_max[MODES];
  int again_reads_max[MODES];

  function new(tb_env test_env);
    super.new(test_env);
    foreach (used[m]) begin
      used[m] = 0;
      long_walked[m] = 0;
      long_latency_max[m] = 0;
      again_latency_max[m] = 0;
      again_reads_max[m] = 0;
      for (int d = 0; d < TWIN_DELAYS; d++) begin
        twin_walked[m][d] = 0;
        twin_count[m][d]  = 0;
      end
      for (int d = 0; d < SINGLE_DELAYS; d++) begin
        single_walked[m][d] = 0;
        single_count[m][d]  = 0;
      end
    end
  endfunction

  // a page and its neighbour in one leaf table, each over its own g leaf
  function longint unsigned map_pair(int m);
    for (int attempt = 0; attempt < 32; attempt++) begin
      longint unsigned base = dkt_dpi_map_random(space[m], PAGE_4K, VS_RWX);
      longint unsigned va;
      if (base == NO_ADDRESS) break;
      if (dkt_dpi_cover(space[m], base, PAGE_4K, G_RWX) < 0) continue;
      va = base ^ 64'h1000;
      if (dkt_dpi_map(space[m], va, final_gpa(space[m], base) ^ 64'h1000, PAGE_4K, VS_RWX) != 0)
        continue;
      if (dkt_dpi_cover(space[m], va, PAGE_4K, G_RWX) < 0) continue;
      return base;
    end
    return NO_ADDRESS;
  endfunction

  virtual function void build();
    int count = NUM_CORES + REPEATS * (TWIN_DELAYS + SINGLE_DELAYS) + LONG_SETUPS;
    space[0] = guest_space(8, 8, PAGE_4K, g_space[0]);
    space[1] = guest_space(9, 9, PAGE_4K, g_space[1]);
    foreach (space[m])
    for (int i = 0; i < count; i++) begin
      pages[m].push_back(map_pair(m));
      check_address(pages[m][i], "a page pair");
    end
  endfunction

  function string mode_label(int m);
    return m == 0 ? "sv39_sv39x4" : "sv48_sv48x4";
  endfunction

  function longint unsigned fresh(int m);
    longint unsigned page;
    if (used[m] >= pages[m].size()) begin
      tb_log::error($sformatf("test setup: no unused page left in %s", mode_label(m)));
      return pages[m][0];
    end
    page = pages[m][used[m]];
    used[m]++;
    return page;
  endfunction

  function int reads_of(tb_item item);
    int count = 0;
    foreach (env.read_cycle[i])
    if (env.read_cycle[i] >= item.accept_cycle && env.read_cycle[i] <= item.valid_cycle) count++;
    return count;
  endfunction

  // The probe is handshaken delay cycles after the walk's response became valid, or later
  // when its port is busy. Returns the delay seen and the probe's reads.
  task probe_after(int m, int probe, core_req_t lookup, tb_item walk, int delay, string name,
                   output longint seen, output int reads, output longint latency);
    tb_item measured;
    wait_answered(walk);
    measured = send_at(probe, lookup, {name, " probe"}, walk.valid_cycle + longint'(delay));
    drain({name, " probe"});
    seen = measured.accept_cycle - walk.valid_cycle;
    reads = reads_of(measured);
    latency = measured.valid_cycle - measured.accept_cycle;
    if (reads != 0) begin
      if (latency > again_latency_max[m]) again_latency_max[m] = latency;
      if (reads > again_reads_max[m]) again_reads_max[m] = reads;
    end
    tb_log::info($sformatf(
                 "%s: probe on core %0d handshaken %0d cycles after the walk's response read memory %0d times, valid %0d cycles after its handshake",
                 name,
                 probe,
                 seen,
                 reads,
                 latency
                 ));
  endtask

  // the page walked beside two walks of its neighbour from other cores
  task twin_setup(int m, int step, int delay, bit long_gap);
    longint unsigned page = fresh(m);
    int warm = used[m] % NUM_CORES;
    int probe = (used[m] + 3) % NUM_CORES;
    int holder = (used[m] + 5) % NUM_CORES;
    core_req_t lookup = request(space[m], page + 64'h1c8, ACC_LOAD);
    core_req_t twin_lookup = request(space[m], (page ^ 64'h1000) + 64'h1c8, ACC_LOAD);
    tb_item walk;
    longint seen;
    longint latency;
    int reads;
    string name = $sformatf("%s twin walks, delay %0d", mode_label(m), delay);

    clear_reads();
    walk = send(warm, lookup, {name, " walk"});
    void'(send(probe, twin_lookup, {name, " neighbour"}));
    void'(send(holder, twin_lookup, {name, " neighbour"}));
    probe_after(m, probe, lookup, walk, delay, name, seen, reads, latency);
    if (long_gap) begin
      if (reads != 0) long_walked[m]++;
      else if (latency > longint'(L2_HIT_BOUND))
        tb_log::error($sformatf(
                      "%s: an l1 miss that read no memory was valid %0d cycles after its handshake, at most %0d expected",
                      name,
                      latency,
                      L2_HIT_BOUND
                      ));
      if (latency > long_latency_max[m]) long_latency_max[m] = latency;
    end else begin
      twin_count[m][step]++;
      if (reads != 0) twin_walked[m][step]++;
    end
  endtask

  // the page walked alone, its neighbour walked long before so that only its leaves are read
  task single_setup(int m, int step, int delay);
    longint unsigned page = fresh(m);
    int walker_core = used[m] % NUM_CORES;
    int probe = (used[m] + 4) % NUM_CORES;
    core_req_t lookup = request(space[m], page + 64'h2a0, ACC_LOAD);
    core_req_t twin_lookup = request(space[m], (page ^ 64'h1000) + 64'h2a0, ACC_LOAD);
    tb_item walk;
    longint seen;
    longint latency;
    int reads;
    string name = $sformatf("%s single walk, delay %0d", mode_label(m), delay);

    void'(send(walker_core, twin_lookup, {name, " neighbour"}));
    drain({name, " neighbour"});
    env.wait_cycles(LONG_GAP);
    clear_reads();
    walk = send(walker_core, lookup, {name, " walk"});
    probe_after(m, probe, lookup, walk, delay, name, seen, reads, latency);
    single_count[m][step]++;
    if (reads != 0) single_walked[m][step]++;
  endtask

  function string entry(int index, int step, int walked, int count);
    string text = $sformatf("%0d:%0d/%0d", index * step, walked, count);
    if (index != 0) text = {" ", text};
    return text;
  endfunction

  virtual task body();
    quiet_memory(2);
    env.log_reads = 1'b1;

    // contexts current in every slice
    foreach (space[m])
      for (int c = 0; c < NUM_CORES; c++)
        void'(send(c, request(space[m], fresh(m), ACC_LOAD), "context"));
    drain("context");

    foreach (space[m]) begin
      for (int r = 0; r < REPEATS; r++)
      for (int d = 0; d < TWIN_DELAYS && !env.hung; d++) begin
        twin_setup(m, d, d * TWIN_STEP, 1'b0);
        env.wait_cycles(LONG_GAP);
      end
      for (int r = 0; r < LONG_SETUPS && !env.hung; r++) begin
        twin_setup(m, 0, LONG_GAP, 1'b1);
        env.wait_cycles(LONG_GAP);
      end
      for (int r = 0; r < REPEATS; r++)
      for (int d = 0; d < SINGLE_DELAYS && !env.hung; d++) begin
        single_setup(m, d, d * SINGLE_STEP);
        env.wait_cycles(LONG_GAP);
      end
    end

    foreach (space[m]) begin
      string label = mode_label(m);
      string twin_text = "";
      string single_text = "";
      for (int d = 0; d < TWIN_DELAYS; d++)
      twin_text = {twin_text, entry(d, TWIN_STEP, twin_walked[m][d], twin_count[m][d])};
      for (int d = 0; d < SINGLE_DELAYS; d++)
      single_text = {single_text, entry(d, SINGLE_STEP, single_walked[m][d], single_count[m][d])};
      tb_log::measure($sformatf("walk_fill_twin_walked_again_%s", label), twin_text);
      tb_log::measure($sformatf("walk_fill_single_walked_again_%s", label), single_text);
      tb_log::measure($sformatf("walk_fill_again_%s", label), $sformatf(
                      "%0d reads at most, valid %0d cycles after the handshake at most",
                      again_reads_max[m],
                      again_latency_max[m]
                      ));
      tb_log::measure($sformatf("walk_fill_long_gap_%s", label), $sformatf(
                      "%0d of %0d walked again, valid %0d cycles after the handshake at most",
                      long_walked[m],
                      LONG_SETUPS,
                      long_latency_max[m]
                      ));
    end
  endtask
endclass
