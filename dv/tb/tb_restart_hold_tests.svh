// one run of the fetch, store and load case on a page of its own
class tb_hold_case;
  string name;
  bit directed;
  int vs;
  longint unsigned va;
  longint unsigned leaf;
  int latency;
  int offset;

  tb_item fetch;
  tb_item store;
  tb_item load;
  tb_item fences[$];

  // cycles, -1 where not seen
  longint start;
  longint first;
  longint store_read;
  longint load_read;
  longint load_planned;

  // load lookups at the slice port, counted from before the load was sent
  longint forced_at_fence;
  longint lookups_at_fence;
  longint lookups;
  bit open_at_fence;
  bit reached;

  // restart hold over the case
  longint hold_high;
  longint hold_first;
  longint hold_last;

  function new(string label);
    name = label;
    directed = 1'b0;
    store_read = -1;
    load_read = -1;
    load_planned = -1;
    forced_at_fence = 0;
    lookups_at_fence = 0;
    lookups = 0;
    open_at_fence = 1'b0;
    reached = 1'b0;
    hold_high = 0;
    hold_first = -1;
    hold_last = -1;
  endfunction
endclass

// tests that place requests cycle by cycle
class tb_cycle_base extends tb_fence_base;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // A request pushed here is offered from the next cycle, because the drive of this one is done.
  task settle();
    @(posedge env.vif.clk);
    #(DRIVE_DELAY + 1);
  endtask
endclass

// The VS leaf has R and X without W, and the G leaf of the final page X and U without R or W.
// A fetch translates, a store ends its walk at the VS leaf and a load passes the VS check and
// faults in the G stage.
class tb_restart_hold_base extends tb_cycle_base;
  localparam longint unsigned VS_LEAF = PTE_READ | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned G_LEAF = PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
  localparam int STORE_PAGE_FAULT = 15;
  localparam int LOAD_GUEST_PAGE_FAULT = 21;

  // cores of the case, the probe fences go to the core of the fetch once it is answered
  localparam int FETCH_CORE = 0;
  localparam int STORE_CORE = 1;
  localparam int LOAD_CORE = 2;
  localparam int FENCE_CORE = 3;
  localparam int PROBE_CORE = 0;

  // placement in cycles
  localparam int STORE_LEAD = 4;
  localparam int FENCE_DELAY = 11;
  localparam int PROBE_GAP = 20;
  localparam int SETTLE = 32;

  // fence admission bound of the port rules
  localparam int PROBE_WAIT = 13;

  tb_hold_case cases[$];
  int probe_space;
  longint unsigned probe_va;

  // cycles in which the restart hold was high
  longint high_cycles[$];
  bit high_at[longint];

  // probe fences
  bit probing;
  bit probe_running;
  longint probes;
  longint probes_late;
  longint probe_wait_max;

  function new(tb_env test_env);
    super.new(test_env);
    probing = 1'b0;
    probe_running = 1'b0;
    probes = 0;
    probes_late = 0;
    probe_wait_max = 0;
  endfunction

  // pages
  function tb_hold_case case_page(string name, longint unsigned vs_attr, longint unsigned g_attr);
    tb_hold_case run = new(name);
    int g;
    run.vs = guest_space(9, 9, PAGE_4K, g);
    run.va = dkt_dpi_map_random(run.vs, PAGE_4K, vs_attr);
    check_address(run.va, "a page of the case");
    if (run.va != NO_ADDRESS && dkt_dpi_cover(run.vs, run.va, PAGE_4K, g_attr) < 0)
      tb_log::error("test setup: no G leaf for the final page of the case");
    run.leaf = leaf_addr(run.vs, run.va);
    return run;
  endfunction

  function void probe_page();
    probe_space = host_space(9);
    probe_va = dkt_dpi_map_random(probe_space, PAGE_4K, VS_RWX);
    check_address(probe_va, "the page of the probe fences");
  endfunction

  // the hold monitor has counted the level of the cycle before
  task watch_hold();
    longint seen = tb_hold_probe::hold_cycles;
    forever begin
      settle();
      if (tb_hold_probe::hold_cycles != seen) begin
        high_cycles.push_back(env.cycle - 1);
        high_at[env.cycle-1] = 1'b1;
      end
      seen = tb_hold_probe::hold_cycles;
    end
  endtask

  function void hold_over(tb_hold_case run, longint from, longint to);
    run.hold_high  = 0;
    run.hold_first = -1;
    run.hold_last  = -1;
    foreach (high_cycles[i])
    if (high_cycles[i] >= from && high_cycles[i] <= to) begin
      if (run.hold_first < 0) run.hold_first = high_cycles[i];
      run.hold_last = high_cycles[i];
      run.hold_high++;
    end
  endfunction

  function bit held(longint cycle);
    return high_at.exists(cycle);
  endfunction

  // memory reads of one entry
  function longint read_after(longint unsigned addr, longint after);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == (addr & ~64'h7) && env.read_cycle[i] > after) return env.read_cycle[i];
    return -1;
  endfunction

  // an sfence.vma of a host page, which no translation of the case can meet
  task probe_stream();
    probe_running = 1'b1;
    while (probing && !env.hung) begin
      longint offered = env.cycle + 1;
      longint waited;
      tb_item item = send_at(
          PROBE_CORE,
          fence(
              probe_space, OP_SFENCE_VMA, 1'b0, probe_va, 1'b0
          ),
          "probe fence",
          offered
      );
      while (item.accept_cycle < 0 && !env.hung) settle();
      waited = item.accept_cycle - offered;
      probes++;
      if (waited > probe_wait_max) probe_wait_max = waited;
      if (waited > longint'(PROBE_WAIT)) begin
        probes_late++;
        tb_log::error($sformatf(
                      "probe fence offered on core %0d in cycle %0d was taken %0d cycles later, more than the %0d of fence admission",
                      PROBE_CORE,
                      offered,
                      waited,
                      PROBE_WAIT
                      ));
      end
      while (!item.answered && !env.hung) settle();
      repeat (PROBE_GAP) if (probing) settle();
    end
    probe_running = 1'b0;
  endtask

  task stop_probes();
    probing = 1'b0;
    while (probe_running && !env.hung) settle();
  endtask

  function core_req_t covering_fence(tb_hold_case run);
    return fence(run.vs, OP_HFENCE_VVMA, 1'b0, run.va, 1'b0);
  endfunction

  // fetch, store and load of the case, up to the handshake of the load
  task start_case(tb_hold_case run, longint store_to_leaf, int directed_load,
                  output longint forced_base, output longint lookups_base);
    quiet_memory(run.latency);
    clear_reads();
    run.start = env.cycle;

    run.fetch = send(FETCH_CORE, request(run.vs, run.va + 64'h10, ACC_EXEC), {run.name, ", fetch"});
    run.fetch.expect_status(RESP_OK);
    while (run.fetch.valid_cycle < 0 && !env.hung) settle();
    run.first = run.fetch.valid_cycle;

    run.store = send_at(
        STORE_CORE,
        request(
            run.vs, run.va + 64'h28, ACC_STORE
        ),
        {
          run.name, ", store"
        },
        run.first + longint'(STORE_LEAD)
    );
    run.store.expect_status(RESP_PAGE_FAULT);
    while (run.store.accept_cycle < 0 && !env.hung) settle();

    forced_base = tb_probe::forced_walks[LOAD_CORE];
    lookups_base = tb_probe::l2_lookups[LOAD_CORE];
    run.load_planned = run.directed ? run.first + longint'(directed_load) :
        run.store.accept_cycle + store_to_leaf + longint'(run.offset);
    run.load = send_at(
        LOAD_CORE,
        request(
            run.vs, run.va + 64'h40, ACC_LOAD
        ),
        {
          run.name, ", load"
        },
        run.load_planned
    );
    run.load.expect_status(RESP_GUEST_PAGE_FAULT);

    while (!env.hung && run.store.valid_cycle < 0 && read_after(
        run.leaf, run.store.accept_cycle - 1
    ) < 0)
      settle();
    run.store_read = read_after(run.leaf, run.store.accept_cycle - 1);
    while (run.load.accept_cycle < 0 && !env.hung) settle();
  endtask

  // the first read of the VS leaf that the store's walk did not make
  function longint load_read(tb_hold_case run);
    longint after = run.store_read >= 0 && run.store_read >= run.load.accept_cycle ?
        run.store_read : run.load.accept_cycle - 1;
    return read_after(run.leaf, after);
  endfunction

  task wait_load_read(tb_hold_case run);
    while (!env.hung && run.load.valid_cycle < 0 && load_read(run) < 0) settle();
    run.load_read = load_read(run);
  endtask

  function void check_answers(tb_hold_case run);
    longint unsigned gpa = final_gpa(run.vs, run.load.req.rs1);
    if (!run.store.answered || !run.load.answered) return;
    if (run.store.resp.status != RESP_PAGE_FAULT || int'(run.store.resp.cause) != STORE_PAGE_FAULT)
      tb_log::error($sformatf(
                    "%s: the store was answered %s cause %0d, where cause %0d is expected",
                    run.name,
                    run.store.resp.status.name(),
                    run.store.resp.cause,
                    STORE_PAGE_FAULT
                    ));
    if (run.load.resp.status != RESP_GUEST_PAGE_FAULT ||
        int'(run.load.resp.cause) != LOAD_GUEST_PAGE_FAULT || run.load.resp.gpa != gpa ||
        run.load.resp.implicit_access)
      tb_log::error($sformatf(
                    "%s: the load was answered %s cause %0d gpa %h implicit %0d, where cause %0d with gpa %h is expected",
                    run.name,
                    run.load.resp.status.name(),
                    run.load.resp.cause,
                    run.load.resp.gpa,
                    run.load.resp.implicit_access,
                    LOAD_GUEST_PAGE_FAULT,
                    gpa
                    ));
  endfunction

  function string at(tb_hold_case run, longint cycle);
    if (cycle < 0) return "-";
    return $sformatf("c%s%0d", cycle >= run.first ? "+" : "", cycle - run.first);
  endfunction

  function string fence_cycles(tb_hold_case run);
    string text = "";
    foreach (run.fences[f]) text = {text, " ", at(run, run.fences[f].accept_cycle)};
    return text == "" ? " none" : text;
  endfunction

  function string answer_cycles(tb_hold_case run, tb_item item, string what);
    if (item == null) return "";
    return $sformatf(
        "%s taken %s answered %s, ", what, at(run, item.accept_cycle), at(run, item.valid_cycle)
    );
  endfunction

  function void show(tb_hold_case run);
    string text = $sformatf("%s: memory %0d, c=%0d, ", run.name, run.latency, run.first);
    text = {text, answer_cycles(run, run.store, "store")};
    text = {text, answer_cycles(run, run.load, "load")};
    text = {
      text,
      $sformatf(
          "leaf reads %s and %s, fences taken%s, ",
          at(
              run, run.store_read
          ),
          at(
              run, run.load_read
          ),
          fence_cycles(
              run
          )
      )
    };
    text = {
      text,
      $sformatf(
          "load lookups %0d (%0d forced at the fence), hold %0d cycles %s to %s",
          run.lookups,
          run.forced_at_fence,
          run.hold_high,
          at(
              run, run.hold_first
          ),
          at(
              run, run.hold_last
          )
      )
    };
    tb_log::info(text);
  endfunction
endclass

// One covering hfence.vvma meets the load slot while its forced walk for the G-stage fault runs.
class tb_hold_one_fence_test extends tb_restart_hold_base;
  localparam int DIRECTED_LATENCY = 22;
  localparam int DIRECTED_LOAD = 38;
  localparam int DIRECTED_FENCE = 85;
  localparam int LATENCY_LOW = 20;
  localparam int LATENCY_HIGH = 49;
  localparam int OFFSET_HIGH = 35;
  localparam int MIN_REACHED = 1;

  int sweep_cases;
  bit with_probes;

  // cycles from the store's handshake to its read of the VS leaf
  longint store_to_leaf;

  function new(tb_env test_env);
    super.new(test_env);
    sweep_cases   = 59;
    with_probes   = 1'b1;
    store_to_leaf = 24;
  endfunction

  virtual function void configure();
    int probes_on;
    void'($value$plusargs("cases=%d", sweep_cases));
    if ($value$plusargs("probes=%d", probes_on)) with_probes = probes_on != 0;
  endfunction

  virtual function void build();
    tb_hold_case run = case_page("directed case", VS_LEAF, G_LEAF);
    run.directed = 1'b1;
    run.latency  = DIRECTED_LATENCY;
    run.offset   = -1;
    cases.push_back(run);
    for (int i = 1; i <= sweep_cases; i++) begin
      int latency = rng.range(LATENCY_LOW, LATENCY_HIGH);
      int offset = rng.range(0, OFFSET_HIGH);
      run = case_page(
          $sformatf(
              "case %0d (memory %0d, load %0d after the store's leaf read)", i, latency, offset
          ),
          VS_LEAF,
          G_LEAF
      );
      run.latency = latency;
      run.offset = offset;
      cases.push_back(run);
    end
    probe_page();
  endfunction

  task run_case(tb_hold_case run);
    longint forced_base;
    longint lookups_base;
    longint fence_time;
    tb_item fence_item;

    start_case(run, store_to_leaf, DIRECTED_LOAD, forced_base, lookups_base);
    if (run.directed) begin
      fence_time = run.first + longint'(DIRECTED_FENCE);
    end else begin
      wait_load_read(run);
      fence_time = run.load_read >= 0 ? run.load_read + longint'(FENCE_DELAY) : env.cycle + 1;
    end

    fence_item = send_at(FENCE_CORE, covering_fence(run), {run.name, ", hfence.vvma"}, fence_time);
    run.fences.push_back(fence_item);
    while (fence_item.accept_cycle < 0 && !env.hung) settle();
    if (with_probes) begin
      probing = 1'b1;
      fork
        probe_stream();
      join_none
    end

    // the load at the take-effect edge of the fence
    while (env.cycle < fence_item.accept_cycle + 3 && !env.hung) settle();
    run.forced_at_fence = tb_probe::forced_walks[LOAD_CORE] - forced_base;
    run.lookups_at_fence = tb_probe::l2_lookups[LOAD_CORE] - lookups_base;
    run.open_at_fence = run.load.valid_cycle < 0 ||
        run.load.valid_cycle > fence_item.accept_cycle + 2;

    while (!run.load.answered && !env.hung) settle();
    stop_probes();
    drain(run.name);
    repeat (SETTLE) settle();

    if (run.directed && run.store_read >= 0)
      store_to_leaf = run.store_read - run.store.accept_cycle;
    if (run.directed) run.load_read = load_read(run);
    run.lookups = tb_probe::l2_lookups[LOAD_CORE] - lookups_base;
    run.reached = run.open_at_fence && run.forced_at_fence >= 1 &&
        run.lookups > run.lookups_at_fence;
    hold_over(run, run.start, env.cycle);
    check_answers(run);
    show(run);
    if (run.hold_high != 0)
      tb_log::error($sformatf(
                    "%s: restart hold high for %0d cycles (%s to %s) with one covering fence, taken in cycle %s",
                    run.name,
                    run.hold_high,
                    at(
                        run, run.hold_first
                    ),
                    at(
                        run, run.hold_last
                    ),
                    at(
                        run, fence_item.accept_cycle
                    )
                    ));
  endtask

  virtual task body();
    int reached = 0;
    int held_cases = 0;
    longint hold_cycles = 0;
    int placed = 0;
    int offset_low = OFFSET_HIGH;
    int offset_high = 0;
    env.log_reads = 1'b1;
    fork
      watch_hold();
    join_none

    foreach (cases[i]) begin
      if (env.hung) break;
      run_case(cases[i]);
      if (cases[i].reached) reached++;
      if (cases[i].hold_high != 0) held_cases++;
      hold_cycles += cases[i].hold_high;
      if (!cases[i].directed && cases[i].store_read >= 0) begin
        int seen = int'(cases[i].load.accept_cycle - cases[i].store_read);
        if (seen == cases[i].offset) placed++;
        if (seen < offset_low) offset_low = seen;
        if (seen > offset_high) offset_high = seen;
      end
    end

    tb_log::info($sformatf(
                 "store leaf read %0d cycles after its handshake, %0d of %0d loads taken at the planned offset, offsets seen %0d to %0d",
                 store_to_leaf,
                 placed,
                 cases.size() - 1,
                 offset_low,
                 offset_high
                 ));
    tb_log::measure("hold_one_fence_cases", $sformatf("%0d", cases.size()));
    tb_log::measure("hold_one_fence_reached", $sformatf("%0d", reached));
    tb_log::measure("hold_one_fence_directed_reached", $sformatf("%0d", cases[0].reached));
    tb_log::measure("hold_one_fence_hold_cases", $sformatf("%0d", held_cases));
    tb_log::measure("hold_one_fence_hold_cycles", $sformatf("%0d", hold_cycles));
    tb_log::measure("hold_one_fence_probe_fences", $sformatf("%0d", probes));
    tb_log::measure("hold_one_fence_probe_wait_max", $sformatf("%0d", probe_wait_max));
    if (reached < MIN_REACHED)
      tb_log::error($sformatf(
                    "test setup: no case of %0d had a load slot with a forced walk met by the fence",
                    cases.size()
                    ));
  endtask
endclass

// Covering fences one after another reach one outstanding miss until the hold stops them.
class tb_hold_fences_test extends tb_restart_hold_base;
  localparam int STREAM_LIMIT = 12;
  localparam int FALL_LIMIT = 4;

  // the load is taken about when the store's VS leaf returns
  localparam int LOAD_BEFORE_DATA = 12;

  int latencies[3];
  longint store_to_leaf;
  int raised;
  int fences_held;
  longint hold_max;
  longint fall_max;

  function new(tb_env test_env);
    super.new(test_env);
    latencies = '{20, 33, 49};
    store_to_leaf = 24;
    raised = 0;
    fences_held = 0;
    hold_max = 0;
    fall_max = 0;
  endfunction

  virtual function void build();
    foreach (latencies[l]) begin
      tb_hold_case run = case_page(
          $sformatf("cold load under a fence stream, memory %0d", latencies[l]), VS_RWX, G_RWX
      );
      run.latency = latencies[l];
      cases.push_back(run);
      run = case_page(
          $sformatf(
              "load with a forced walk under a fence stream, memory %0d", latencies[l]
          ),
          VS_LEAF,
          G_LEAF
      );
      run.directed = 1'b1;
      run.latency = latencies[l];
      cases.push_back(run);
    end
  endfunction

  // covering fences until the load is answered, each offered a gap after the last one's answer
  task fence_stream(tb_hold_case run, longint first_time, longint forced_base,
                    longint lookups_base);
    longint offered = first_time;
    int gap = rng.range(16, 40);
    while (!run.load.answered && !env.hung && run.fences.size() < STREAM_LIMIT) begin
      tb_item item = send_at(
          FENCE_CORE,
          covering_fence(
              run
          ),
          $sformatf(
              "%s, hfence.vvma %0d", run.name, run.fences.size()
          ),
          offered
      );
      run.fences.push_back(item);
      while (item.accept_cycle < 0 && !env.hung) settle();
      if (run.fences.size() == 1) begin
        while (env.cycle < item.accept_cycle + 3 && !env.hung) settle();
        run.forced_at_fence  = tb_probe::forced_walks[LOAD_CORE] - forced_base;
        run.lookups_at_fence = tb_probe::l2_lookups[LOAD_CORE] - lookups_base;
      end
      while (!item.answered && !env.hung) settle();
      repeat (gap) if (!run.load.answered) settle();
      offered = env.cycle + 1;
    end
    while (!run.load.answered && !env.hung) settle();
    run.lookups = tb_probe::l2_lookups[LOAD_CORE] - lookups_base;
  endtask

  task run_cold(tb_hold_case run);
    longint forced_base = tb_probe::forced_walks[LOAD_CORE];
    longint lookups_base = tb_probe::l2_lookups[LOAD_CORE];
    quiet_memory(run.latency);
    clear_reads();
    run.start = env.cycle;
    run.load  = send(LOAD_CORE, request(run.vs, run.va + 64'h40, ACC_LOAD), {run.name, ", load"});
    run.load.expect_status(RESP_OK);
    while (run.load.accept_cycle < 0 && !env.hung) settle();
    run.first = run.load.accept_cycle;
    fence_stream(run, run.load.accept_cycle + longint'(rng.range(8, 120)), forced_base,
                 lookups_base);
  endtask

  task run_again(tb_hold_case run);
    longint forced_base;
    longint lookups_base;
    start_case(run, store_to_leaf,
               STORE_LEAD + int'(store_to_leaf) + run.latency - LOAD_BEFORE_DATA, forced_base,
               lookups_base);
    wait_load_read(run);
    fence_stream(run, run.load_read >= 0 ? run.load_read + longint'(FENCE_DELAY) : env.cycle + 1,
                 forced_base, lookups_base);
  endtask

  function void check_stream(tb_hold_case run);
    longint answer = run.load.answer_cycle;
    int waited = 0;
    hold_over(run, run.start, env.cycle);
    show(run);
    if (!run.load.answered) return;
    if (run.hold_high == 0) begin
      tb_log::error($sformatf(
                    "%s: restart hold never rose with %0d covering fences taken while the load was outstanding",
                    run.name,
                    run.fences.size()
                    ));
      return;
    end
    raised++;
    if (run.hold_high > hold_max) hold_max = run.hold_high;
    if (run.hold_last - answer > fall_max) fall_max = run.hold_last - answer;
    if (run.hold_first <= run.load.accept_cycle)
      tb_log::error($sformatf(
                    "%s: restart hold high in cycle %0d, before the load was taken in cycle %0d",
                    run.name,
                    run.hold_first,
                    run.load.accept_cycle
                    ));
    if (run.hold_last > answer + longint'(FALL_LIMIT))
      tb_log::error($sformatf(
                    "%s: restart hold still high in cycle %0d, %0d cycles after the load was answered in cycle %0d",
                    run.name,
                    run.hold_last,
                    run.hold_last - answer,
                    answer
                    ));
    if (run.hold_last - run.hold_first + 1 != run.hold_high)
      tb_log::error($sformatf(
                    "%s: restart hold rose more than once, %0d cycles high between cycles %0d and %0d",
                    run.name,
                    run.hold_high,
                    run.hold_first,
                    run.hold_last
                    ));
    foreach (run.fences[f]) begin
      tb_item item = run.fences[f];
      if (held(item.accept_cycle))
        tb_log::error($sformatf(
                      "%s: core fence taken in cycle %0d while the restart hold was high",
                      run.name,
                      item.accept_cycle
                      ));
      if (held(item.not_before)) waited++;
    end
    fences_held += waited;
  endfunction

  virtual task body();
    env.log_reads = 1'b1;
    fork
      watch_hold();
    join_none
    foreach (cases[i]) begin
      if (env.hung) break;
      if (cases[i].directed) run_again(cases[i]);
      else run_cold(cases[i]);
      drain(cases[i].name);
      repeat (SETTLE) settle();
      if (cases[i].directed) begin
        if (cases[i].store_read >= 0)
          store_to_leaf = cases[i].store_read - cases[i].store.accept_cycle;
        check_answers(cases[i]);
      end
      check_stream(cases[i]);
    end

    tb_log::measure("hold_fences_cases", $sformatf("%0d", cases.size()));
    tb_log::measure("hold_fences_raised", $sformatf("%0d", raised));
    tb_log::measure("hold_fences_hold_cycles_max", $sformatf("%0d", hold_max));
    tb_log::measure("hold_fences_fall_after_answer_max", $sformatf("%0d", fall_max));
    tb_log::measure("hold_fences_offered_while_held", $sformatf("%0d", fences_held));
  endtask
endclass
