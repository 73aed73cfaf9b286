class tb_fence_base extends tb_case_list;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // fence of one form in the context of a space
  function core_req_t fence(int space, req_op_e op, bit rs1_x0, longint unsigned rs1, bit rs2_x0,
                            bit broadcast = 1'b0);
    core_req_t req = request(space, 0, ACC_LOAD);
    req.op = op;
    req.rs1 = rs1_x0 ? 64'h0 : rs1;
    req.rs1_x0 = rs1_x0;
    req.rs2_x0 = rs2_x0;
    req.rs2 = op == OP_HFENCE_GVMA ? {2'b00, req.hgatp.id[VMID_W-1:0]} : req.satp.id;
    if (rs2_x0) req.rs2 = '0;
    req.broadcast = broadcast;
    return req;
  endfunction

  function string fence_name(core_req_t req);
    string name;
    case (req.op)
      OP_HFENCE_GVMA: name = "hfence.gvma";
      OP_HFENCE_VVMA: name = "hfence.vvma";
      default: name = req.virt ? "sfence.vma v=1" : "sfence.vma v=0";
    endcase
    name = {name, req.rs1_x0 ? " x0" : (req.op == OP_HFENCE_GVMA ? " gpa" : " va")};
    name = {name, req.rs2_x0 ? " x0" : (req.op == OP_HFENCE_GVMA ? " vmid" : " asid")};
    if (req.broadcast) name = {name, " broadcast"};
    return name;
  endfunction

  function bit context_form(core_req_t req);
    return req.rs1_x0 || req.op == OP_HFENCE_GVMA;
  endfunction

  // flips bits of a table entry and returns the version of the change
  function int flip(longint unsigned addr, longint unsigned bits);
    if (addr == NO_ADDRESS) begin
      tb_log::error("test setup: no page-table entry to change");
      return dkt_dpi_version();
    end
    dkt_dpi_poke(addr, dkt_dpi_peek(addr) ^ bits);
    return dkt_dpi_version();
  endfunction

  // g leaf that maps the final guest-physical page of va
  function longint unsigned g_leaf_addr(int vs, int g, longint unsigned va);
    longint unsigned gpa = final_gpa(vs, va);
    if (gpa == NO_ADDRESS) return NO_ADDRESS;
    return leaf_addr(g, gpa);
  endfunction

  function tb_item send_at(int core, core_req_t req, string name, longint cycle);
    tb_item item = send(core, req, name);
    item.not_before = cycle;
    return item;
  endfunction

  task wait_answered(tb_item item);
    while (!item.answered && !env.hung) @(posedge env.vif.clk);
  endtask

  task wait_accepted(tb_item item);
    while (item.accept_cycle < 0 && !env.hung) @(posedge env.vif.clk);
  endtask

  // the item read addr from memory between its handshake and its response
  function bit walked(tb_item item, longint unsigned addr);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == (addr & ~64'h7) && env.read_cycle[i] >= item.accept_cycle &&
        (item.valid_cycle < 0 || env.read_cycle[i] <= item.valid_cycle))
      return 1'b1;
    return 1'b0;
  endfunction

  function void clear_reads();
    env.read_addr.delete();
    env.read_cycle.delete();
    env.data_cycle.delete();
  endfunction

  function void require_walk(tb_item item, longint unsigned addr, string what);
    if (!walked(item, addr))
      tb_log::error($sformatf(
                    "%s: %s accepted in cycle %0d did not read its leaf at %h, so it was answered from an array the fence should have cleared",
                    what,
                    item.name,
                    item.accept_cycle,
                    addr
                    ));
  endfunction

  function bit is_old(tb_item item, int change_version);
    return item.answered && item.seen_version >= 0 && item.seen_version < change_version;
  endfunction

  // cycles after the fence handshake from which every lookup saw the change, with the last old one
  function int take_effect(tb_item fence_item, tb_item lookups[$], int change_version,
                           output int last_old, output bit seen_t1, output bit seen_t2);
    last_old = -1000;
    seen_t1  = 1'b0;
    seen_t2  = 1'b0;
    foreach (lookups[i]) begin
      longint k = lookups[i].accept_cycle - fence_item.accept_cycle;
      if (k == 1) seen_t1 = 1'b1;
      if (k == 2) seen_t2 = 1'b1;
      if (is_old(lookups[i], change_version) && k > longint'(last_old)) last_old = int'(k);
    end
    return last_old == -1000 ? 0 : last_old + 1;
  endfunction

  function void quiet_memory(int latency);
    env.set_rates(100, 100);
    env.axi.ar_ready_percent = 100;
    env.axi.r_valid_percent = 100;
    env.axi.latency_min = latency;
    env.axi.latency_max = latency;
  endfunction
endclass

// take-effect cycles of every fence form, from lookups of a changed page around the handshake
class tb_fence_take_effect_test extends tb_fence_base;
  localparam int LOOKUPS = 10;
  localparam int FORMS = 20;
  localparam int UPPER = 15;

  int vs;
  int g;
  int host;
  longint unsigned va[FORMS];
  longint unsigned host_va[FORMS];
  int form;

  function new(tb_env test_env);
    super.new(test_env);
    form = 0;
  endfunction

  // a fresh page for each form, so every change is visible through full permissions at the other stage
  virtual function void build();
    vs   = guest_space(9, 9, PAGE_4K, g);
    host = host_space(9);
    // the last forms use pages in the upper half of the address space
    foreach (va[i]) begin
      for (int attempt = 0; attempt < 64; attempt++) begin
        va[i] = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
        if (va[i] == NO_ADDRESS || va[i][63] == (i >= UPPER)) break;
      end
      check_address(va[i], "a guest page");
      if (va[i] != NO_ADDRESS) void'(dkt_dpi_cover(vs, va[i], PAGE_4K, G_RWX));
      for (int attempt = 0; attempt < 64; attempt++) begin
        host_va[i] = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
        if (host_va[i] == NO_ADDRESS || host_va[i][63] == (i >= UPPER)) break;
      end
      check_address(host_va[i], "a host page");
    end
  endfunction

  function core_req_t form_fence(bit guest, req_op_e op, bit rs1_x0, bit rs2_x0, bit broadcast = 0);
    longint unsigned address;
    if (op == OP_HFENCE_GVMA) address = final_gpa(vs, va[form]) >> 2;
    else address = guest ? va[form] : host_va[form];
    return fence(guest ? vs : host, op, rs1_x0, address, rs2_x0, broadcast);
  endfunction

  task measure(bit guest, req_op_e op, bit rs1_x0, bit rs2_x0, bit broadcast = 0);
    core_req_t fence_req = form_fence(guest, op, rs1_x0, rs2_x0, broadcast);
    tb_item fence_item;
    tb_item lookups[$];
    bit g_change = op == OP_HFENCE_GVMA;
    int space = guest ? vs : host;
    longint unsigned page = guest ? va[form] : host_va[form];
    longint unsigned addr = g_change ? g_leaf_addr(vs, g, page) : leaf_addr(space, page);
    core_req_t lookup = request(space, page + 64'h238, ACC_LOAD);
    string name = {fence_name(fence_req), page[63] ? " upper half" : ""};
    int version;
    int figure;
    int last_old;
    bit seen_t1;
    bit seen_t2;
    longint start;
    form++;

    // every core holds the page
    for (int c = 1; c < NUM_CORES; c++) void'(send(c, lookup, "warm"));
    drain({name, " warm-up"});

    version = flip(addr, PTE_WRITE);
    start = env.cycle + 6;
    fence_item = send_at(0, fence_req, name, start);
    for (int c = 1; c < NUM_CORES; c++)
      for (int i = 0; i < LOOKUPS; i++)
        lookups.push_back(send_at(c, lookup, $sformatf("%s lookup %0d", name, i), start - 3));
    drain(name);

    figure = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
    tb_log::measure($sformatf("fence_take_effect %s", name), $sformatf("%0d", figure));
    tb_log::info($sformatf(
                 "%s: handshake in cycle %0d, answered after %0d cycles, last old answer for a lookup at t%s%0d, lookups at t+1 %0d and t+2 %0d",
                 name,
                 fence_item.accept_cycle,
                 fence_item.answer_cycle - fence_item.accept_cycle,
                 last_old < 0 ? "" : "+",
                 last_old,
                 seen_t1,
                 seen_t2
                 ));
    if (!seen_t1 || !seen_t2)
      tb_log::error($sformatf(
                    "%s: no lookup handshaken at t+1 or t+2, take-effect not measured", name));
    if (last_old < -3)
      tb_log::error($sformatf(
                    "%s: no lookup before the fence saw the old tables, not measured", name));
    if (context_form(fence_req) && figure > 2)
      tb_log::error($sformatf(
                    "%s took effect %0d cycles after its handshake, at most 2 allowed", name, figure
                    ));
    foreach (lookups[i])
      if (is_old(lookups[i], version) && lookups[i].accept_cycle > fence_item.answer_cycle)
        tb_log::error($sformatf(
                      "%s: lookup accepted after the fence was answered saw old tables", name));
  endtask

  virtual task body();
    quiet_memory(2);
    env.log_reads = 1'b1;

    measure(1, OP_HFENCE_GVMA, 1, 1);
    measure(1, OP_HFENCE_GVMA, 1, 0);
    measure(1, OP_HFENCE_GVMA, 0, 0);
    measure(1, OP_HFENCE_GVMA, 0, 1);
    measure(1, OP_HFENCE_GVMA, 1, 0, 1);
    measure(1, OP_HFENCE_VVMA, 1, 1);
    measure(1, OP_HFENCE_VVMA, 1, 0);
    measure(1, OP_SFENCE_VMA, 1, 1);
    measure(0, OP_SFENCE_VMA, 1, 1);
    measure(0, OP_SFENCE_VMA, 1, 0);
    measure(1, OP_HFENCE_VVMA, 1, 0, 1);

    // address fences bind from their answer, the figure is printed only
    measure(1, OP_HFENCE_VVMA, 0, 1);
    measure(1, OP_HFENCE_VVMA, 0, 0);
    measure(1, OP_SFENCE_VMA, 0, 0);
    measure(0, OP_SFENCE_VMA, 0, 0);

    // upper-half pages
    measure(1, OP_HFENCE_VVMA, 0, 1);
    measure(1, OP_HFENCE_VVMA, 0, 0);
    measure(0, OP_SFENCE_VMA, 0, 0);
    measure(1, OP_HFENCE_VVMA, 1, 1);
    measure(0, OP_SFENCE_VMA, 1, 1);
  endtask
endclass

// fence handshake swept over an l2-hit refill and over a walk-result delivery, then the page walks
class tb_fence_sweep_test extends tb_fence_base;
  localparam int SPAN = 12;
  localparam int FRESH = 2 * (SPAN + 3) + 1;
  localparam int L2_HIT_LIMIT = 8;

  int vs;
  int g;
  longint unsigned va;
  longint unsigned neighbour;
  longint unsigned fresh[FRESH];
  int fresh_used;
  longint sweeps;
  int raced_hits[2];

  function new(tb_env test_env);
    super.new(test_env);
    sweeps = 0;
    fresh_used = 0;
    raced_hits = '{0, 0};
  endfunction

  virtual function void build();
    vs = guest_space(9, 9, PAGE_4K, g);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(va, "the swept page");
    if (va == NO_ADDRESS) return;
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));

    // the neighbour shares every table, so the swept walk reads only the leaf once it is warm
    neighbour = va ^ 64'h1000;
    if (dkt_dpi_map(vs, neighbour, final_gpa(vs, va) ^ 64'h1000, PAGE_4K, VS_RWX) != 0)
      tb_log::error("test setup: neighbour page");
    void'(dkt_dpi_cover(vs, neighbour, PAGE_4K, G_RWX));

    // l2-hit passes take a page no fence has touched yet
    foreach (fresh[i]) begin
      fresh[i] = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      check_address(fresh[i], "an l2-hit page");
      if (fresh[i] != NO_ADDRESS) void'(dkt_dpi_cover(vs, fresh[i], PAGE_4K, G_RWX));
    end
  endfunction

  function core_req_t form(int index, longint unsigned page);
    return index == 0 ? fence(vs, OP_HFENCE_VVMA, 0, page, 1) : fence(vs, OP_HFENCE_VVMA, 1, 0, 0);
  endfunction

  // one pass: core 1 asks for the page with a fence at offset from its handshake
  task pass(bit l2_hit, int form_index, int offset, bit fenced, output longint data_offset);
    tb_item first;
    tb_item fence_item;
    tb_item next;
    longint unsigned page = l2_hit ? fresh[fresh_used%FRESH] : va;
    longint unsigned leaf = leaf_addr(vs, page);
    core_req_t fence_req = form(form_index, page);
    string name = $sformatf(
        "%s %s offset %0d", l2_hit ? "l2 hit" : "walk", fence_name(fence_req), offset
    );
    longint start;
    int version;
    bit refreshed;
    if (l2_hit) fresh_used++;

    if (l2_hit) begin
      void'(send(2, request(vs, page + 64'h10, ACC_LOAD), "fill the l2"));
      drain({name, " set-up"});

      // the l2 fill is committed after the walk has answered
      env.wait_cycles(20);
    end else begin
      void'(send(0, fence(vs, OP_HFENCE_VVMA, 0, page, 1), "clean-up"));
      drain({name, " clean-up"});
      void'(send(0, request(vs, neighbour, ACC_LOAD), "warm neighbour"));
      drain({name, " set-up"});
    end

    clear_reads();
    version = fenced ? flip(leaf, PTE_WRITE) : dkt_dpi_version();
    start   = env.cycle + 4;
    first   = send_at(1, request(vs, page + 64'h80, ACC_LOAD), {name, " first"}, start);
    if (fenced) fence_item = send_at(3, fence_req, name, start + longint'(offset));
    drain(name);
    data_offset = env.data_cycle.size() > 0 ? env.data_cycle[$] - first.accept_cycle : -1;

    // a fence that lands while the lookup or its result is still in the slice may clear the page
    // first, so the access walks, and only a fence from the l2-hit limit on leaves it alone
    if (l2_hit && data_offset >= 0 &&
        (!fenced || fence_item.accept_cycle - first.accept_cycle >= longint'(L2_HIT_LIMIT)))
      tb_log::error($sformatf(
                    "%s: the first access read memory, so the page was not in the l2", name));
    if (!fenced) return;
    if (l2_hit && data_offset < 0 && fence_item.accept_cycle < first.valid_cycle)
      raced_hits[form_index]++;

    // a walk that read the leaf two or more cycles after the fence may fill
    refreshed = 1'b0;
    foreach (env.read_addr[i])
      if (env.read_addr[i] == leaf && env.read_cycle[i] >= fence_item.accept_cycle + 2)
        refreshed = 1'b1;
    clear_reads();
    next = send(1, request(vs, page + 64'h100, ACC_LOAD), {name, " next"});
    drain({name, " next"});
    if (!refreshed) require_walk(next, leaf, name);
    if (is_old(next, version))
      tb_log::error($sformatf("%s: the access after the fence saw the old tables", name));
    sweeps++;
  endtask

  virtual task body();
    longint data_offset;
    longint response;
    quiet_memory(3);
    env.log_reads = 1'b1;

    // l2 hit answered in cycle 7, each form after an unfenced pass that must hit
    for (int f = 0; f < 2; f++) pass(1, f, 0, 0, data_offset);
    for (int offset = -1; offset <= SPAN; offset++)
      for (int f = 0; f < 2; f++) pass(1, f, offset, 1, data_offset);
    foreach (raced_hits[f]) begin
      string name = fence_name(form(f, 0));
      tb_log::measure($sformatf("fence_sweep_l2_hit_races %s", name), $sformatf("%0d", raced_hits[f]
                      ));
      if (raced_hits[f] == 0)
        tb_log::error(
            $sformatf(
            "no %s landed during an l2-hit refill that still hit, so that race was not tested", name
            ));
    end

    pass(0, 0, 0, 0, data_offset);
    response = data_offset;
    tb_log::info($sformatf(
                 "walk: last read data %0d cycles after the request handshake", data_offset));
    if (data_offset < 0) tb_log::error("walk pass read nothing from memory");
    for (int offset = int'(response) - SPAN / 2; offset <= int'(response) + SPAN / 2; offset++)
      for (int f = 0; f < 2; f++) pass(0, f, offset, 1, data_offset);
    tb_log::measure("fence_sweep_passes", $sformatf("%0d", sweeps));
  endtask
endclass

// 512 hfence.gvma gpa on one vmid with a fill between each, other fences alongside, l2 traffic on
// every core so that the scrubber gets no idle bank cycle of its own
class tb_fence_burst_test extends tb_fence_base;
  localparam int BURST = 512;
  localparam int OTHER_EVERY = 8;
  localparam int TRAFFIC_PAGES = 192;

  int burst_vs;
  int burst_g;
  int other_vs;
  int other_g;
  int traffic_vs;
  int traffic_g;
  longint unsigned target;
  longint unsigned other_target;
  longint unsigned fill_page[8];
  longint unsigned traffic_page[TRAFFIC_PAGES];
  bit traffic_on;
  int measured;

  function new(tb_env test_env);
    super.new(test_env);
    traffic_on = 1'b0;
    measured   = 0;
  endfunction

  function longint unsigned page(int vs);
    longint unsigned va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(va, "a burst page");
    if (va != NO_ADDRESS) void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    return va;
  endfunction

  virtual function void build();
    burst_vs = guest_space(9, 9, PAGE_4K, burst_g);
    other_vs = guest_space(8, 8, PAGE_4K, other_g);
    traffic_vs = guest_space(8, 9, PAGE_4K, traffic_g);
    target = page(burst_vs);
    other_target = page(other_vs);
    foreach (fill_page[i]) fill_page[i] = page(burst_vs);
    foreach (traffic_page[i]) traffic_page[i] = page(traffic_vs);
  endfunction

  // l2 lookups on the cores that do not measure, which thrash their l1 slices
  task traffic();
    while (traffic_on && !env.hung) begin
      foreach (env.cores[c])
      if ((c % 4 == 0 || c % 4 == 3) && env.cores[c].queue.size() == 0 &&
          env.cores[c].in_flight() < 4)
        void'(send(
            c,
            request(
                traffic_vs, traffic_page[rng.below(TRAFFIC_PAGES)] + 64'h8, ACC_LOAD
            ),
            "traffic"
        ));
      @(posedge env.vif.clk);
    end
  endtask

  task measure_one(int fence_core, core_req_t fence_req, int space, longint unsigned va,
                   longint unsigned addr, int lookup_core, output int figure,
                   output longint response);
    tb_item fence_item;
    tb_item lookups[$];
    tb_item warm[2];
    int version;
    int last_old;
    bit seen_t1;
    bit seen_t2;
    longint start;
    core_req_t lookup = request(space, va + 64'h30, ACC_LOAD);

    // both lookup cores hold the page when it changes
    warm[0] = send(lookup_core, lookup, "burst warm");
    warm[1] = send(lookup_core + 1, lookup, "burst warm");
    wait_answered(warm[0]);
    wait_answered(warm[1]);
    version = flip(addr, PTE_WRITE);
    start = env.cycle + 3;
    fence_item = send_at(fence_core, fence_req, fence_name(fence_req), start);
    for (int i = 0; i < 6; i++)
      lookups.push_back(send_at(lookup_core, lookup, "burst lookup", start - 2));
    for (int i = 0; i < 6; i++)
      lookups.push_back(send_at(lookup_core + 1, lookup, "burst lookup", start - 2));
    wait_answered(fence_item);
    foreach (lookups[i]) wait_answered(lookups[i]);
    figure   = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
    response = fence_item.answer_cycle - fence_item.accept_cycle;
    if (seen_t2 && last_old >= -2) measured++;
  endtask

  virtual task body();
    longint unsigned gpa = final_gpa(burst_vs, target);
    longint unsigned target_leaf = g_leaf_addr(burst_vs, burst_g, target);
    longint unsigned other_leaf = g_leaf_addr(other_vs, other_g, other_target);
    int figure;
    int worst = 0;
    int worst_other = 0;
    int late = 0;
    longint response;
    longint slowest = 0;
    longint slowest_other = 0;
    longint start_cycle;
    quiet_memory(2);
    env.axi.latency_max = 6;

    // warm every page, so the traffic hits in the l2
    foreach (traffic_page[i])
      void'(send(i % NUM_CORES, request(traffic_vs, traffic_page[i], ACC_LOAD), "warm traffic"));
    void'(send(1, request(burst_vs, target, ACC_LOAD), "warm target"));
    void'(send(4, request(other_vs, other_target, ACC_LOAD), "warm other"));
    drain("warm-up");

    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    start_cycle = env.cycle;

    for (int i = 0; i < BURST && !env.hung; i++) begin
      tb_item fill;

      // a fill with the current epoch, so every fence has to advance it
      fill = send(0, request(burst_vs, fill_page[i%8] + 64'h10, ACC_LOAD), "fill");
      wait_answered(fill);

      measure_one(0, fence(burst_vs, OP_HFENCE_GVMA, 0, gpa >> 2, 0), burst_vs, target, target_leaf,
                  1, figure, response);
      if (figure > worst) worst = figure;
      if (figure > 2) late++;
      if (response > slowest) slowest = response;

      if (i % OTHER_EVERY == OTHER_EVERY - 1) begin
        measure_one(4, fence(other_vs, OP_HFENCE_GVMA, 1, 0, 0), other_vs, other_target, other_leaf,
                    5, figure, response);
        if (figure > worst_other) worst_other = figure;
        if (figure > 2) late++;
        if (response > slowest_other) slowest_other = response;
      end
    end
    traffic_on = 1'b0;
    drain("burst");

    tb_log::measure("fence_burst_take_effect_max", $sformatf("%0d", worst));
    tb_log::measure("fence_burst_other_vmid_take_effect_max", $sformatf("%0d", worst_other));
    tb_log::measure("fence_burst_answer_max", $sformatf("%0d", slowest));
    tb_log::measure("fence_burst_other_vmid_answer_max", $sformatf("%0d", slowest_other));
    tb_log::info($sformatf(
                 "%0d fences in %0d cycles, %0d of them with an old answer before t+2 and a lookup at t+2",
                 BURST + BURST / OTHER_EVERY,
                 env.cycle - start_cycle,
                 measured
                 ));
    if (measured < (BURST + BURST / OTHER_EVERY) / 2)
      tb_log::error($sformatf("only %0d fences of the burst were measured", measured));
    if (late != 0)
      tb_log::error($sformatf("%0d fences of the burst took effect later than 2 cycles", late));
  endtask
endclass

// every core fences its own vmid in the same cycle, each measured from its own handshake
class tb_fence_all_cores_test extends tb_fence_base;
  localparam int ROUNDS = 8;

  int vs[NUM_CORES];
  int g[NUM_CORES];
  longint unsigned va[NUM_CORES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    foreach (vs[c]) begin
      vs[c] = guest_space(9, 8, PAGE_4K, g[c]);
      va[c] = dkt_dpi_map_random(vs[c], PAGE_4K, VS_RWX);
      check_address(va[c], "a core page");
      if (va[c] != NO_ADDRESS) void'(dkt_dpi_cover(vs[c], va[c], PAGE_4K, G_RWX));
    end
  endfunction

  virtual task body();
    int worst = 0;
    int spread = 0;
    quiet_memory(2);

    for (int round = 0; round < ROUNDS && !env.hung; round++) begin
      tb_item fence_item[NUM_CORES];
      tb_item lookups[NUM_CORES][$];
      int version[NUM_CORES];
      longint start;
      longint first = -1;
      longint last = -1;

      foreach (vs[c]) void'(send(c, request(vs[c], va[c], ACC_LOAD), "warm"));
      drain("warm-up");

      // context fences of every form that takes effect at t+2
      start = env.cycle + 4;
      foreach (vs[c]) begin
        core_req_t req;
        case ((round + c) % 4)
          0: req = fence(vs[c], OP_HFENCE_GVMA, 1, 0, 0);
          1: req = fence(vs[c], OP_HFENCE_VVMA, 1, 0, 1);
          2: req = fence(vs[c], OP_HFENCE_VVMA, 1, 0, 0);
          default: req = fence(vs[c], OP_SFENCE_VMA, 1, 0, 1);
        endcase
        version[c] = flip(leaf_addr(vs[c], va[c]), PTE_WRITE);
        fence_item[c] = send_at(c, req, fence_name(req), start);
        for (int i = 0; i < 4; i++)
        lookups[c].push_back(send_at(c, request(vs[c], va[c] + 64'h8 * i, ACC_LOAD), "lookup", start
                             ));
      end
      drain($sformatf("round %0d", round));

      foreach (vs[c]) begin
        int last_old;
        bit seen_t1;
        bit seen_t2;
        int figure = take_effect(fence_item[c], lookups[c], version[c], last_old, seen_t1, seen_t2);
        if (first < 0 || fence_item[c].accept_cycle < first) first = fence_item[c].accept_cycle;
        if (fence_item[c].accept_cycle > last) last = fence_item[c].accept_cycle;
        if (figure > worst) worst = figure;
        if (!seen_t1)
          tb_log::error($sformatf("core %0d: no lookup at t+1 after its fence, not measured", c));
        if (figure > 2)
          tb_log::error($sformatf(
                        "core %0d %s took effect %0d cycles after its handshake, at most 2 allowed",
                        c,
                        fence_item[c].name,
                        figure
                        ));
      end
      if (int'(last - first) > spread) spread = int'(last - first);
      tb_log::info($sformatf("round %0d: fence handshakes from cycle %0d to %0d", round, first, last
                   ));
    end
    tb_log::measure("fence_all_cores_take_effect_max", $sformatf("%0d", worst));
    tb_log::measure("fence_all_cores_handshake_spread", $sformatf("%0d", spread));
  endtask
endclass

// vs 2M and 1G leaves over g 4K pages, fenced at the base and at an inner page
class tb_fence_split_test extends tb_fence_base;
  localparam int FILLED = 6;
  localparam int ROUNDS = 2;

  int vs;
  int g;
  longint unsigned base[2];
  longint unsigned filled[2][FILLED];
  longint unsigned cold[2][ROUNDS * 2];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function longint unsigned covered(int leaf, longint unsigned page);
    longint unsigned va = base[leaf] + (page << 12);
    if (dkt_dpi_cover(vs, va, PAGE_4K, G_RWX) < 0) begin
      tb_log::error("test setup: g page under a split leaf");
      return NO_ADDRESS;
    end
    return va;
  endfunction

  virtual function void build();
    longint unsigned pages[2] = '{512, 262144};
    vs = guest_space(9, 9, PAGE_4K, g);
    base[0] = dkt_dpi_map_random(vs, PAGE_2M, VS_RWX);
    base[1] = dkt_dpi_map_random(vs, PAGE_1G, VS_RWX);
    check_address(base[0], "the 2M leaf");
    check_address(base[1], "the 1G leaf");
    foreach (base[leaf]) begin
      longint unsigned last = pages[leaf] - 1;
      longint unsigned spots[FILLED] = '{0, 1, 7, last / 3, last / 2 + 3, last};
      foreach (filled[leaf][i]) filled[leaf][i] = covered(leaf, spots[i]);
      foreach (cold[leaf][i]) begin
        int spot = 3 + 64 * (i + 1);
        cold[leaf][i] = covered(leaf, longint'(spot));
      end
    end
  endfunction

  task round(int leaf, int index, bit at_base);
    tb_item walker;
    tb_item fence_item;
    core_req_t after[$];
    int after_core[$];
    longint unsigned leaf_pte = leaf_addr(vs, base[leaf]);
    longint unsigned fenced = at_base ? base[leaf] : filled[leaf][3] + 64'h10;
    string name = $sformatf(
        "vs %s leaf, fence at %s", leaf != 0 ? "1G" : "2M", at_base ? "the base" : "an inner page"
    );
    core_req_t req = fence(vs, OP_HFENCE_VVMA, 0, fenced, at_base);
    int version;
    int reads;

    foreach (filled[leaf][i]) begin
      void'(send(i % NUM_CORES, request(vs, filled[leaf][i] + 64'h20, ACC_LOAD), "fill"));
      void'(send((i + 3) % NUM_CORES, request(vs, filled[leaf][i] + 64'h28, ACC_LOAD), "fill"));
    end
    drain({name, " fill"});

    // a walker on a cold inner page is between reads when the fence lands
    clear_reads();
    walker = send(7, request(vs, cold[leaf][index] + 64'h40, ACC_LOAD), "mid-walk");
    wait_accepted(walker);
    while (env.read_addr.size() == 0 && !walker.answered && !env.hung) @(posedge env.vif.clk);
    reads = env.read_addr.size();
    version = flip(leaf_pte, PTE_WRITE);
    fence_item = send(0, req, {name, " ", fence_name(req)});
    wait_answered(fence_item);
    if (walker.answered || reads == 0)
      tb_log::error($sformatf(
                    "%s: the walker was not between reads when the fence was sent (%0d reads, answered %0d, accepted in cycle %0d, answer valid in cycle %0d)",
                    name,
                    reads,
                    walker.answered,
                    walker.accept_cycle,
                    walker.valid_cycle
                    ));

    // one access a page and one at a time, so each access's own reads are told apart
    foreach (filled[leaf][i]) begin
      after.push_back(request(vs, filled[leaf][i] + 64'h38, ACC_LOAD));
      after_core.push_back((i + 3) % NUM_CORES);
    end
    after.push_back(request(vs, cold[leaf][index] + 64'h48, ACC_LOAD));
    after_core.push_back(7);
    foreach (after[i]) begin
      tb_item item;
      clear_reads();
      item = send(after_core[i], after[i], "after");
      drain({name, " after"});
      if (is_old(item, version))
        tb_log::error($sformatf("%s: page %h saw the old leaf after the fence", name, item.req.rs1
                      ));
      // the walker's restarted walk may fill its page again
      if (i + 1 < after.size())
        require_walk(item, leaf_pte, $sformatf("%s page %h", name, item.req.rs1));
    end
  endtask

  virtual task body();
    quiet_memory(8);
    env.log_reads = 1'b1;
    foreach (base[leaf])
      for (int r = 0; r < ROUNDS; r++) begin
        round(leaf, 2 * r, 1'b1);
        round(leaf, 2 * r + 1, 1'b0);
      end
  endtask
endclass

// a walk poisoned after each of its reads, with its old leaf table reused once the fence is answered
class tb_fence_poison_test extends tb_fence_base;
  localparam int STEPS = 24;

  int vs;
  int g;
  longint unsigned va[STEPS];
  longint unsigned other[STEPS];
  longint unsigned far[STEPS];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function longint unsigned page();
    longint unsigned result = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(result, "a poison page");
    if (result != NO_ADDRESS) void'(dkt_dpi_cover(vs, result, PAGE_4K, G_RWX));
    return result;
  endfunction

  virtual function void build();
    vs = guest_space(8, 8, PAGE_4K, g);
    foreach (va[k]) begin
      va[k] = page();
      other[k] = page();
      far[k] = page();
    end
  endfunction

  // moves va onto the leaf table of other, with a leaf that maps other's page
  function bit repoint(int k);
    longint unsigned pointer = dkt_dpi_pte_addr(vs, va[k], 1);
    longint unsigned other_pointer = dkt_dpi_pte_addr(vs, other[k], 1);
    longint unsigned other_leaf = dkt_dpi_pte_addr(vs, other[k], 0);
    longint unsigned slot = (other_leaf & ~64'hfff) | (((va[k] >> 12) & 64'h1ff) << 3);
    if (pointer == NO_ADDRESS || other_pointer == NO_ADDRESS || other_leaf == NO_ADDRESS) return 0;
    if ((pointer & ~64'hfff) == (other_pointer & ~64'hfff) &&
        ((va[k] >> 21) & 64'h1ff) == ((other[k] >> 21) & 64'h1ff))
      return 0;
    if (dkt_dpi_peek(slot) != 0) return 0;
    dkt_dpi_poke(slot, dkt_dpi_peek(other_leaf) ^ PTE_EXEC);
    dkt_dpi_poke(pointer, dkt_dpi_peek(other_pointer));
    return 1;
  endfunction

  virtual task body();
    int poisoned = 0;
    quiet_memory(10);
    env.log_reads = 1'b1;

    for (int k = 0; k < STEPS && !env.hung; k++) begin
      tb_item walk;
      tb_item fence_item;
      tb_item final_item;
      longint unsigned old_leaf = leaf_addr(vs, va[k]);
      int version;
      string name = $sformatf("poison after read %0d", k + 1);

      clear_reads();
      walk = send(1, request(vs, va[k] + 64'h18, ACC_LOAD), name);
      wait_accepted(walk);
      while (env.read_addr.size() <= k && !walk.answered && !env.hung) @(posedge env.vif.clk);
      if (walk.answered) begin
        tb_log::info($sformatf("walk of page %0d ended after %0d reads", k, env.read_addr.size()));
        drain(name);
        continue;
      end
      if (!repoint(k)) begin
        tb_log::error($sformatf("test setup: %s could not move the page to another table", name));
        drain(name);
        continue;
      end
      version = dkt_dpi_version();
      fence_item = send(2, fence(vs, OP_HFENCE_VVMA, 1, 0, 0), {name, " fence"});
      wait_answered(fence_item);

      // the freed leaf table now maps the page somewhere else
      dkt_dpi_poke(old_leaf, dkt_dpi_peek(leaf_addr(vs, far[k])));
      drain(name);
      poisoned++;
      if (walk.seen_version < version)
        tb_log::error($sformatf("%s: answered with the tables from before the fence", name));

      void'(send(2, fence(vs, OP_HFENCE_VVMA, 1, 0, 0), {name, " second fence"}));
      drain(name);
      final_item = send(1, request(vs, va[k] + 64'h20, ACC_LOAD), {name, " after"});
      drain(name);
      if (final_item.seen_version != dkt_dpi_version())
        tb_log::error($sformatf("%s: the access after both fences did not see the new tables", name
                      ));
    end
    tb_log::measure("fence_poison_steps", $sformatf("%0d", poisoned));
  endtask
endclass

// fence during a forced walk, and the second plan review's cases 1, 2 and 5
class tb_fence_corners_test extends tb_fence_base;
  localparam int SPAN = 8;
  localparam int REMAPS = 6;

  int vs;
  int g;
  longint unsigned forced_va;
  longint unsigned huge_va;
  longint unsigned merge_va;
  longint unsigned merge_neighbour;
  longint unsigned remap_va[REMAPS];
  longint unsigned remap_sibling[REMAPS];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // a 4K page and a sibling in its leaf table, mapped to the next guest page
  function longint unsigned pair(output longint unsigned sibling);
    longint unsigned va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(va, "a corner page");
    sibling = NO_ADDRESS;
    if (va == NO_ADDRESS) return va;
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    sibling = va ^ 64'h1000;
    if (dkt_dpi_map(vs, sibling, final_gpa(vs, va) ^ 64'h1000, PAGE_4K, VS_RWX) != 0) begin
      tb_log::error("test setup: sibling page");
      sibling = NO_ADDRESS;
      return va;
    end
    void'(dkt_dpi_cover(vs, sibling, PAGE_4K, G_RWX));
    return va;
  endfunction

  virtual function void build();
    vs = guest_space(8, 9, PAGE_4K, g);

    // g leaf without write, so a store that hits in the l1 has to walk for the gpa
    forced_va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(forced_va, "the forced-walk page");
    if (forced_va != NO_ADDRESS) void'(dkt_dpi_cover(vs, forced_va, PAGE_4K, G_RWX & ~PTE_WRITE));

    huge_va = dkt_dpi_map_random(vs, PAGE_2M, VS_RWX);
    check_address(huge_va, "the 2M page");
    if (huge_va != NO_ADDRESS) void'(dkt_dpi_cover(vs, huge_va, PAGE_2M, G_RWX));

    merge_va = pair(merge_neighbour);
    foreach (remap_va[k]) remap_va[k] = pair(remap_sibling[k]);
  endfunction

  // fence handshake swept over a forced walk; the store after the fence must see g write
  task forced_walk();
    longint unsigned g_leaf = g_leaf_addr(vs, g, forced_va);
    longint unsigned gpa = final_gpa(vs, forced_va);
    for (int offset = 0; offset <= SPAN; offset++) begin
      tb_item store;
      tb_item fence_item;
      tb_item next;
      int version;
      longint start;
      bit refreshed;
      string name = $sformatf("forced walk, fence at offset %0d", offset);

      if ((dkt_dpi_peek(g_leaf) & PTE_WRITE) != 0) void'(flip(g_leaf, PTE_WRITE));
      void'(send(0, fence(vs, OP_HFENCE_GVMA, 0, gpa >> 2, 0), "clean-up"));
      drain(name);
      void'(send(1, request(vs, forced_va + 64'h8, ACC_LOAD), "fill"));
      drain(name);
      clear_reads();

      version = flip(g_leaf, PTE_WRITE);
      start = env.cycle + 4;
      store = send_at(1, request(vs, forced_va + 64'h10, ACC_STORE), {name, " store"}, start);
      fence_item =
          send_at(2, fence(vs, OP_HFENCE_GVMA, 0, gpa >> 2, 0), name, start + longint'(offset));
      drain(name);

      // a forced walk that read the g leaf two or more cycles after the fence may fill
      refreshed = 1'b0;
      foreach (env.read_addr[i])
      if (env.read_addr[i] == g_leaf && env.read_cycle[i] >= fence_item.accept_cycle + 2)
        refreshed = 1'b1;
      clear_reads();
      next = send(1, request(vs, forced_va + 64'h18, ACC_STORE), {name, " next store"});
      next.expect_status(RESP_OK);
      drain(name);
      if (is_old(next, version))
        tb_log::error($sformatf("%s: the store after the fence saw the old g leaf", name));
      if (!refreshed) require_walk(next, g_leaf, name);
    end
  endtask

  // an address fence on a 2M page while an l2 hit of an inner page is on its way to the slice
  task huge_refill();
    longint unsigned leaf = leaf_addr(vs, huge_va);
    for (int offset = 0; offset <= SPAN + 1; offset++) begin
      tb_item fence_item;
      tb_item next;
      int version;
      longint start;
      bit refreshed;
      string name = $sformatf("2M refill, fence at offset %0d", offset);

      void'(send(0, fence(vs, OP_HFENCE_VVMA, 0, huge_va, 1), "clean-up"));
      drain(name);
      void'(send(0, request(vs, huge_va + 64'h1_0000, ACC_LOAD), "fill the l2"));
      drain(name);
      env.wait_cycles(20);

      version = flip(leaf, PTE_WRITE);
      start   = env.cycle + 4;
      void'(send_at(1, request(vs, huge_va + 64'h2_3000, ACC_LOAD), {name, " inner"}, start));
      fence_item = send_at(2, fence(vs, OP_HFENCE_VVMA, 0, huge_va + 64'h10_0000, 1), name,
                           start + longint'(offset));
      drain(name);

      // the inner request may be looked up again after the fence, and its new walk may fill
      refreshed = 1'b0;
      foreach (env.read_addr[i])
      if (env.read_addr[i] == leaf && env.read_cycle[i] >= fence_item.accept_cycle + 2)
        refreshed = 1'b1;
      clear_reads();
      next = send(1, request(vs, huge_va + 64'h1f_f000, ACC_LOAD), {name, " other inner"});
      drain(name);
      if (is_old(next, version))
        tb_log::error($sformatf("%s: another inner page saw the old 2M leaf", name));
      if (!refreshed) require_walk(next, leaf, name);
    end
  endtask

  // a request made after an address fence must not take the result of a walk that read the old leaf
  task late_merge();
    longint unsigned leaf = leaf_addr(vs, merge_va);
    longint data_offset = -1;
    for (int offset = -4; offset <= SPAN; offset++) begin
      tb_item first;
      tb_item fence_item;
      tb_item same_core;
      tb_item other_core;
      int version;
      longint start;
      string name = $sformatf("late merge, fence at offset %0d from the leaf data", offset);

      void'(send(0, fence(vs, OP_HFENCE_VVMA, 0, merge_va, 1), "clean-up"));
      drain(name);
      void'(send(0, request(vs, merge_neighbour, ACC_LOAD), "warm neighbour"));
      drain(name);

      clear_reads();
      version = flip(leaf, PTE_WRITE);
      start   = env.cycle + 4;
      first   = send_at(1, request(vs, merge_va + 64'h8, ACC_LOAD), {name, " first"}, start);
      if (data_offset < 0) begin
        // timing pass, its fence comes after the walk
        drain(name);
        data_offset = env.data_cycle.size() > 0 ? env.data_cycle[$] - first.accept_cycle : 0;
        tb_log::info($sformatf("late merge: leaf data %0d cycles after the request", data_offset));
        fence_item = send(2, fence(vs, OP_HFENCE_VVMA, 0, merge_va, 1), name);
        drain(name);
        continue;
      end
      fence_item = send_at(2, fence(vs, OP_HFENCE_VVMA, 0, merge_va, 1), name,
                           start + data_offset + longint'(offset));
      wait_answered(fence_item);
      same_core  = send(1, request(vs, merge_va + 64'h10, ACC_LOAD), {name, " same core"});
      other_core = send(3, request(vs, merge_va + 64'h18, ACC_LOAD), {name, " other core"});
      drain(name);
      if (is_old(same_core, version) || is_old(other_core, version))
        tb_log::error($sformatf("%s: a request made after the fence got the old leaf", name));
    end
  endtask

  // hfence.gvma gpa on a vs leaf table page moved to another host page while a walk reads it
  task remap_table();
    for (int k = 0; k < REMAPS && !env.hung; k++) begin
      longint unsigned table_gpa = dkt_dpi_table_gpa(vs, remap_va[k], 0);
      longint unsigned g_leaf = leaf_addr(g, table_gpa);
      longint unsigned old_page = leaf_addr(vs, remap_va[k]) & ~64'hfff;
      longint unsigned new_page = 64'h0000_00ee_0000_0000 + (longint'(k) << 12);
      longint unsigned leaf_offset = leaf_addr(vs, remap_va[k]) & 64'hff8;
      tb_item walk;
      tb_item fence_item;
      tb_item next;
      int version;
      string name = $sformatf("remapped leaf table, fence after read %0d", k + 1);

      if (g_leaf == NO_ADDRESS || table_gpa == NO_ADDRESS) begin
        tb_log::error("test setup: no g leaf for the leaf table");
        continue;
      end
      clear_reads();
      walk = send(1, request(vs, remap_sibling[k] + 64'h8, ACC_LOAD), {name, " walk"});
      wait_accepted(walk);
      while (env.read_addr.size() <= k && !walk.answered && !env.hung) @(posedge env.vif.clk);

      // copy of the table with the page's leaf changed, then the g leaf moved onto it
      for (int i = 0; i < 512; i++) begin
        longint unsigned word = dkt_dpi_peek(old_page + 64'(8 * i));
        if (word != 0) dkt_dpi_poke(new_page + 64'(8 * i), word);
      end
      void'(flip(new_page + leaf_offset, PTE_WRITE));
      dkt_dpi_poke(
          g_leaf, (dkt_dpi_peek(g_leaf
          ) & ~(((64'h1 << PPN_W) - 1) << PTE_PPN_LSB)) | ((new_page >> 12) << PTE_PPN_LSB));
      version = dkt_dpi_version();
      fence_item = send(2, fence(vs, OP_HFENCE_GVMA, 0, table_gpa >> 2, 0), name);
      drain(name);
      next = send(1, request(vs, remap_va[k] + 64'h10, ACC_LOAD), {name, " next"});
      drain(name);
      if (is_old(next, version))
        tb_log::error($sformatf("%s: the page was translated through the old table page", name));
    end
  endtask

  virtual task body();
    quiet_memory(6);
    env.log_reads = 1'b1;
    forced_walk();
    huge_refill();
    late_merge();
    remap_table();
  endtask
endclass

// a continuous address-fence stream with l2 lookups to the banks it probes
class tb_fence_stream_test extends tb_fence_base;
  localparam int PAGES = 128;
  localparam int STREAM_CYCLES = 6000;

  int vs;
  int g;
  longint unsigned region;
  bit stream_on;
  longint fences;

  function new(tb_env test_env);
    super.new(test_env);
    stream_on = 1'b0;
    fences = 0;
  endfunction

  virtual function void build();
    longint unsigned gpa;
    vs = guest_space(8, 8, PAGE_4K, g);
    region = dkt_dpi_map_random(vs, PAGE_2M, VS_RWX);
    check_address(region, "the stream region");
    if (region == NO_ADDRESS) return;

    // the 2M leaf is replaced by 4K pages, so every page shares the region's banks
    gpa = final_gpa(vs, region);
    dkt_dpi_poke(leaf_addr(vs, region), 0);
    for (int i = 0; i < PAGES; i++) begin
      longint unsigned offset = longint'(i) << 12;
      if (dkt_dpi_map(vs, region + offset, gpa + offset, PAGE_4K, VS_RWX) != 0)
        tb_log::error("test setup: stream page");
      void'(dkt_dpi_cover(vs, region + offset, PAGE_4K, G_RWX));
    end
  endfunction

  task stream();
    int page = 0;
    while (stream_on && !env.hung) begin
      if (env.cores[0].queue.size() < 2) begin
        // pages above the looked-up ones, half with va[12] set
        int index = PAGES + page % 256;
        longint unsigned va = region + (longint'(index) << 12);
        void'(send(0, fence(vs, OP_HFENCE_VVMA, 0, va, page % 3 == 0), "stream fence"));
        page++;
        fences++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  virtual task body();
    tb_item lookups[$];
    longint worst = 0;
    longint total = 0;
    longint stop;
    longint first_fence;
    quiet_memory(4);

    for (int i = 0; i < PAGES; i++)
      void'(send(1 + i % 7, request(vs, region + (longint'(i) << 12), ACC_LOAD), "warm"));
    drain("warm-up");

    stream_on = 1'b1;
    fork
      stream();
    join_none
    first_fence = env.cycle;
    stop = env.cycle + longint'(STREAM_CYCLES);
    while (env.cycle < stop && !env.hung) begin
      for (int c = 1; c < NUM_CORES; c++)
      if (env.cores[c].queue.size() < 2)
        lookups.push_back(send(
                          c,
                          request(
                              vs, region + (longint'(rng.below(PAGES)) << 12) + 64'h20, ACC_LOAD
                          ),
                          "stream lookup"
                          ));
      @(posedge env.vif.clk);
    end
    stream_on = 1'b0;
    drain("stream");

    foreach (lookups[i]) begin
      longint latency = lookups[i].valid_cycle - lookups[i].accept_cycle;
      if (latency > worst) worst = latency;
      total += latency;
    end
    tb_log::measure("fence_stream_lookup_latency_max", $sformatf("%0d", worst));
    tb_log::measure("fence_stream_lookups_per_cycle", $sformatf(
                    "%0.2f", real'(lookups.size()) / real'(STREAM_CYCLES)));
    tb_log::info($sformatf(
                 "%0d address fences and %0d lookups in %0d cycles, mean latency %0.1f",
                 fences,
                 lookups.size(),
                 env.cycle - first_fence,
                 real'(total) / real'(lookups.size() > 0 ? lookups.size() : 1)
                 ));
    if (worst > env.response_bound())
      tb_log::error(
          $sformatf(
          "a lookup took %0d cycles under the fence stream, bound %0d", worst, env.response_bound()
          ));
  endtask
endclass

// random traffic with fences of every form on every core, and table changes each covered by a fence
class tb_fence_random_test extends tb_random_test;
  int fence_percent;
  int change_every;
  tb_item cover_fence;
  longint changes;
  longint random_fences;
  longint next_change;

  function new(tb_env test_env);
    super.new(test_env);
    requests = 20000;
    error_ppm = 10000;
    fence_percent = 3;
    change_every = 40;
    cover_fence = null;
    changes = 0;
    random_fences = 0;
    next_change = 0;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("fence_percent=%d", fence_percent));
    void'($value$plusargs("change_every=%d", change_every));
  endfunction

  // Requests, fences and changes are drawn from the model's own target and context lists, which
  // only the model's world builder fills, so the testbench-built world of the parent is not used.
  virtual function void build();
    int built = dkt_dpi_build_world(vms, maps_per_space, pages_per_map);
    if (built < 1000) tb_log::error($sformatf("test setup: only %0d targets built", built));
  endfunction

  function core_req_t as_fence(core_req_t req, req_op_e op, bit rs1_x0, bit rs2_x0,
                               longint unsigned address);
    req.op = op;
    req.rs1_x0 = rs1_x0;
    req.rs2_x0 = rs2_x0;
    req.rs1 = rs1_x0 ? 64'h0 : address;
    req.rs2 = rs2_x0 ? '0 : (op == OP_HFENCE_GVMA ? {2'b00, req.hgatp.id[VMID_W-1:0]} : req.satp.id);
    req.broadcast = rng.percent(20);
    return req;
  endfunction

  function core_req_t random_fence(int c);
    request_bits_t bits;
    core_req_t req;
    req_op_e op;
    dkt_dpi_random_request(c, bits);
    req = unpack_request(bits);
    case (rng.below(
        3
    ))
      0: op = OP_SFENCE_VMA;
      1: op = OP_HFENCE_VVMA;
      default: op = OP_HFENCE_GVMA;
    endcase
    return as_fence(
        req, op, rng.percent(50), rng.percent(50), op == OP_HFENCE_GVMA ? req.rs1 >> 2 : req.rs1
    );
  endfunction

  // flips write on one leaf of a random target, on every entry of a napot range, when the
  // fence covers it; a corrupted pointer can lead the builder's walk into another space's table
  function bit change_leaf(longint unsigned addr, core_req_t fence_req);
    longint unsigned pte;
    longint unsigned first;
    int count;
    if (addr == NO_ADDRESS) return 0;
    pte = dkt_dpi_peek(addr);
    if ((pte & PTE_VALID) == 0 || (pte & PTE_READ) == 0) return 0;
    first = addr;
    count = 1;

    // A corrupted N bit can sit on one entry of a range whose other entries are other leaves,
    // so each entry is checked and flipped on its own value rather than copied from the first.
    if ((pte & PTE_NAPOT) != 0) begin
      first = addr & ~64'h7f;
      count = 16;
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned entry = first + 64'(8 * k);
      if (dkt_dpi_covers(pack_request(fence_req), entry, dkt_dpi_peek(entry) ^ PTE_WRITE) == 0)
        return 0;
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned entry = first + 64'(8 * k);
      dkt_dpi_poke(entry, dkt_dpi_peek(entry) ^ PTE_WRITE);
    end
    return 1;
  endfunction

  function bit make_change();
    int space;
    int g_space;
    longint va;
    int kind = dkt_dpi_target(rng.below(dkt_dpi_target_count()), space, g_space, va);
    core_req_t req = request(space, longint'(va), ACC_LOAD);
    bit g_change = kind == SPACE_VS && req.hgatp.mode != 0 && (req.satp.mode == 0 || rng.percent(
        40
    ));
    core_req_t fence_req;
    int core = rng.below(NUM_CORES);

    if (g_change) begin
      longint unsigned gpa = req.satp.mode == 0 ? longint'(va) : final_gpa(space, longint'(va));
      if (gpa == NO_ADDRESS) return 0;
      fence_req = as_fence(req, OP_HFENCE_GVMA, rng.percent(40), rng.percent(30), gpa >> 2);
      if (!change_leaf(leaf_addr(g_space, gpa), fence_req)) return 0;
    end else begin
      if (req.satp.mode == 0) return 0;
      fence_req = as_fence(
          req,
          kind == SPACE_HOST ? OP_SFENCE_VMA : (rng.percent(
              50
          ) ? OP_HFENCE_VVMA : OP_SFENCE_VMA),
          rng.percent(
              40
          ),
          rng.percent(
              40
          ),
          longint'(va)
      );
      if (!change_leaf(leaf_addr(space, longint'(va)), fence_req)) return 0;
    end
    cover_fence = send(core, fence_req, $sformatf("covering fence %0d", changes));
    changes++;
    return 1;
  endfunction

  function void feed_mixed(int depth);
    foreach (env.cores[c])
    while (env.cores[c].queue.size() < depth && issued < requests) begin
      if (rng.percent(fence_percent)) begin
        void'(send(c, random_fence(c), $sformatf("fence %0d", random_fences)));
        random_fences++;
      end else begin
        request_bits_t bits;
        dkt_dpi_random_request(c, bits);
        void'(send(c, unpack_request(bits), $sformatf("request %0d", issued)));
      end
      issued++;
    end

    // the next change waits until the fence of the last one has been answered
    if (issued >= next_change && (cover_fence == null || cover_fence.answered)) begin
      if (cover_fence != null && dkt_dpi_uncovered() != 0)
        tb_log::error(
            $sformatf(
            "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));
      for (int attempt = 0; attempt < 8; attempt++) if (make_change()) break;
      next_change = issued + longint'(change_every);
    end
  endfunction

  virtual task body();
    env.axi.latency_min = 1;
    env.axi.latency_max = 12;
    env.randomize_rates();
    while (issued < requests && !env.hung) begin
      feed_mixed(2);
      if (env.cycle % 4096 == 0) env.randomize_rates();
      @(posedge env.vif.clk);
    end
    drain("random traffic with fences");
    if (dkt_dpi_uncovered() != 0)
      tb_log::error(
          $sformatf(
          "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));
    tb_log::info($sformatf(
                 "%0d random fences, %0d table changes with their fences, %0d reads answered with an error",
                 random_fences,
                 changes,
                 env.axi.error_replies
                 ));
    if (env.sb.checked != requests + changes)
      tb_log::error($sformatf(
                    "%0d requests issued, %0d answered", requests + changes, env.sb.checked));
  endtask
endclass

// every fence form swept over the last reads and the fills of a walk, with the leaf changed once the
// walker has read it
class tb_fence_fill_race_test extends tb_fence_base;
  localparam int FORMS = 16;
  localparam int GROUP = 2;
  localparam int LEAD = 2;
  localparam int FILL_TAIL = 32;
  localparam int SETTLE = 40;

  typedef struct {
    req_op_e op;
    bit guest;
    bit rs1_x0;
    bit rs2_x0;
    bit broadcast;
  } form_t;

  form_t forms[FORMS];
  int vs;
  int g;
  int host;
  longint unsigned page[FORMS];
  longint unsigned neighbour[FORMS];
  longint passes;
  longint raced;
  int group;
  int leaf_size;
  string label;

  function form_t make(req_op_e op, bit guest, bit rs1_x0, bit rs2_x0, bit broadcast = 1'b0);
    form_t form;
    form.op = op;
    form.guest = guest;
    form.rs1_x0 = rs1_x0;
    form.rs2_x0 = rs2_x0;
    form.broadcast = broadcast;
    return form;
  endfunction

  function new(tb_env test_env);
    super.new(test_env);
    passes = 0;
    raced = 0;
    group = -1;
    leaf_size = PAGE_4K;
    label = "fence_fill_race";
    forms = '{
        make(OP_HFENCE_GVMA, 1, 1, 1),
        make(OP_HFENCE_GVMA, 1, 1, 0),
        make(OP_HFENCE_GVMA, 1, 0, 0),
        make(OP_HFENCE_GVMA, 1, 0, 1),
        make(OP_HFENCE_VVMA, 1, 1, 1),
        make(OP_HFENCE_VVMA, 1, 1, 0),
        make(OP_HFENCE_VVMA, 1, 0, 1),
        make(OP_HFENCE_VVMA, 1, 0, 0),
        make(OP_SFENCE_VMA, 1, 1, 1),
        make(OP_SFENCE_VMA, 1, 0, 0),
        make(OP_SFENCE_VMA, 0, 1, 1),
        make(OP_SFENCE_VMA, 0, 1, 0),
        make(OP_SFENCE_VMA, 0, 0, 1),
        make(OP_SFENCE_VMA, 0, 0, 0),
        make(OP_HFENCE_GVMA, 1, 1, 0, 1),
        make(OP_HFENCE_VVMA, 1, 0, 0, 1)
    };
  endfunction

  // +group=k runs forms 2k and 2k+1 only, so that the sweep can be split over several runs
  virtual function void configure();
    void'($value$plusargs("group=%d", group));
  endfunction

  // a page for each form and a neighbour in its leaf table
  virtual function void build();
    longint unsigned span;
    case (leaf_size)
      PAGE_64K: span = 64'h1_0000;
      PAGE_2M:  span = 64'h20_0000;
      PAGE_1G:  span = 64'h4000_0000;
      default:  span = 64'h1000;
    endcase
    vs   = guest_space(8, 8, PAGE_4K, g);
    host = host_space(8);
    foreach (page[f]) begin
      int space = forms[f].guest ? vs : host;
      longint unsigned target;
      page[f] = dkt_dpi_map_random(space, leaf_size, VS_RWX);
      check_address(page[f], "a swept page");
      if (page[f] == NO_ADDRESS) continue;
      if (forms[f].guest) void'(dkt_dpi_cover(vs, page[f], leaf_size, G_RWX));
      neighbour[f] = page[f] ^ span;
      target = final_gpa(space, page[f]) ^ span;
      if (dkt_dpi_map(space, neighbour[f], target, leaf_size, VS_RWX) != 0)
        tb_log::error("test setup: neighbour page");
      if (forms[f].guest) void'(dkt_dpi_cover(vs, neighbour[f], leaf_size, G_RWX));
    end
  endfunction

  function int space_of(int f);
    return forms[f].guest ? vs : host;
  endfunction

  function core_req_t form_fence(int f, bit broadcast);
    longint unsigned address = page[f];
    if (forms[f].op == OP_HFENCE_GVMA) address = final_gpa(vs, page[f]) >> 2;
    return fence(space_of(f), forms[f].op, forms[f].rs1_x0, address, forms[f].rs2_x0, broadcast);
  endfunction

  // hfence.gvma covers a change of the g leaf, every other form one of its own leaf
  function longint unsigned changed_leaf(int f);
    if (forms[f].op == OP_HFENCE_GVMA) return g_leaf_addr(vs, g, page[f]);
    return leaf_addr(space_of(f), page[f]);
  endfunction

  function longint first_read(longint unsigned addr, longint from);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == addr && env.read_cycle[i] >= from) return env.read_cycle[i];
    return -1;
  endfunction

  // an unfenced pass gives the leaf read and the answer, and shows the l2 fill inside the window
  task timing(int f, bit warm, output longint leaf_read, output longint answer);
    int space = space_of(f);
    longint unsigned leaf = changed_leaf(f);
    string name = $sformatf(
        "%s%s timing", fence_name(form_fence(f, forms[f].broadcast)), warm ? " warm" : " cold"
    );
    tb_item first;
    tb_item check;

    prepare(f, warm, name);
    first = send(1, request(space, page[f] + 64'h80, ACC_LOAD), {name, " first"});
    drain(name);
    leaf_read = first_read(leaf, first.accept_cycle);
    if (leaf_read >= 0) leaf_read -= first.accept_cycle;
    answer = first.valid_cycle - first.accept_cycle;
    if (leaf_read < 0) tb_log::error($sformatf("test setup: %s read no leaf at %h", name, leaf));

    // the fill check is looked up in the l2 about 8 cycles after its handshake
    clear_reads();
    check = send_at(
        4,
        request(
            space, page[f] + 64'hc0, ACC_LOAD
        ),
        {
          name, " fill check"
        },
        first.valid_cycle + longint'(FILL_TAIL) - 8
    );
    drain(name);
    if (env.read_addr.size() != 0)
      tb_log::error($sformatf(
                    "test setup: %s: the page was not in the l2 for a lookup handshaken %0d cycles after the answer (%0d reads), so the sweep ends before the fill",
                    name,
                    check.accept_cycle - first.valid_cycle,
                    env.read_addr.size()
                    ));
  endtask

  // the form itself clears the page, and a context form leaves its epoch unused
  task prepare(int f, bit warm, string name);
    env.wait_cycles(SETTLE);
    void'(send(0, form_fence(f, 1'b0), {name, " clean-up"}));
    drain({name, " clean-up"});
    if (warm) begin
      void'(send(0, request(space_of(f), neighbour[f], ACC_LOAD), {name, " warm neighbour"}));
      drain({name, " warm-up"});
      env.wait_cycles(SETTLE);
    end
    clear_reads();
  endtask

  task pass(int f, bit warm, int offset);
    int space = space_of(f);
    longint unsigned leaf = changed_leaf(f);
    core_req_t fence_req = form_fence(f, forms[f].broadcast);
    string name = $sformatf(
        "%s%s offset %0d", fence_name(fence_req), warm ? " warm" : " cold", offset
    );
    tb_item first;
    tb_item fence_item;
    tb_item next;
    longint start;
    int version;
    bit old_read;
    bit refreshed;

    prepare(f, warm, name);
    start = env.cycle + 4;
    first = send_at(1, request(space, page[f] + 64'h80, ACC_LOAD), {name, " first"}, start);
    fence_item = send_at(3, fence_req, name, start + longint'(offset));

    // the change lands after the walker read the leaf, or two cycles before the fence if that is earlier
    old_read = 1'b0;
    version = -1;
    while (version < 0 && !env.hung) begin
      @(posedge env.vif.clk);
      if (first_read(leaf, start) >= 0) old_read = 1'b1;
      if (old_read || env.cycle + 2 >= start + longint'(offset)) version = flip(leaf, PTE_WRITE);
    end
    drain(name);
    if (fence_item.accept_cycle < 0) return;

    refreshed = first_read(leaf, fence_item.accept_cycle + 2) >= 0;
    if (old_read && !refreshed) raced++;
    clear_reads();
    next = send(1, request(space, page[f] + 64'h100, ACC_LOAD), {name, " next"});
    drain({name, " next"});
    if (!refreshed) require_walk(next, leaf, name);
    if (is_old(next, version))
      tb_log::error($sformatf("%s: the access after the fence saw the old tables", name));
    passes++;
  endtask

  virtual task body();
    quiet_memory(3);
    env.log_reads = 1'b1;
    foreach (forms[f])
      for (int w = 0; w < 2 && !env.hung && (group < 0 || f / GROUP == group); w++) begin
        bit warm = w[0];
        longint leaf_read;
        longint answer;

        // the first timing pass settles the walk caches that other forms left behind
        timing(f, warm, leaf_read, answer);
        timing(f, warm, leaf_read, answer);
        tb_log::info($sformatf(
                     "%s%s: leaf read %0d and answer %0d cycles after the request",
                     fence_name(
                         form_fence(f, forms[f].broadcast)
                     ),
                     warm ? " warm" : " cold",
                     leaf_read,
                     answer
                     ));
        if (leaf_read < 0) continue;
        for (
            longint offset = leaf_read - longint'(LEAD);
            offset <= answer + longint'(FILL_TAIL) && !env.hung;
            offset++
        )
        pass(f, warm, int'(offset));
      end
    tb_log::measure({label, "_passes"}, $sformatf("%0d", passes));
    tb_log::measure({label, "_old_leaf_read_before_fence"}, $sformatf("%0d", raced));
  endtask
endclass

// the same sweep over 2M pages in the l2 banks and 1G pages in the 1G array
class tb_fence_fill_size_test extends tb_fence_fill_race_test;
  function new(tb_env test_env);
    super.new(test_env);
    label = "fence_fill_size";
  endfunction

  virtual function void configure();
    super.configure();
    leaf_size = PAGE_2M;
    if ($test$plusargs("huge")) leaf_size = PAGE_1G;
  endfunction
endclass

// fences with x0 operands on all eight cores in the same cycle, each core on its own vm and host
class tb_fence_x0_all_cores_test extends tb_fence_base;
  localparam int FORMS = 14;
  localparam int LOOKUPS = 4;

  int vs[NUM_CORES];
  int g[NUM_CORES];
  int host[NUM_CORES];
  longint unsigned va[NUM_CORES];
  longint unsigned host_va[NUM_CORES];
  int late;
  int measured;
  int worst;

  function new(tb_env test_env);
    super.new(test_env);
    late = 0;
    measured = 0;
    worst = 0;
  endfunction

  virtual function void build();
    foreach (vs[c]) begin
      vs[c] = guest_space(8 + c % 2, 8 + c / 4, PAGE_4K, g[c]);
      host[c] = host_space(8 + c % 2);
      va[c] = dkt_dpi_map_random(vs[c], PAGE_4K, VS_RWX);
      host_va[c] = dkt_dpi_map_random(host[c], PAGE_4K, VS_RWX);
      check_address(va[c], "a guest page");
      check_address(host_va[c], "a host page");
      if (va[c] != NO_ADDRESS) void'(dkt_dpi_cover(vs[c], va[c], PAGE_4K, G_RWX));
    end
  endfunction

  function core_req_t form_fence(int c, int form);
    longint unsigned gpa = final_gpa(vs[c], va[c]) >> 2;
    case (form)
      0: return fence(vs[c], OP_HFENCE_GVMA, 1, 0, 1);
      1: return fence(vs[c], OP_HFENCE_GVMA, 1, 0, 0);
      2: return fence(vs[c], OP_HFENCE_GVMA, 0, gpa, 1);
      3: return fence(vs[c], OP_HFENCE_VVMA, 1, 0, 1);
      4: return fence(vs[c], OP_HFENCE_VVMA, 1, 0, 0);
      5: return fence(vs[c], OP_HFENCE_VVMA, 0, va[c], 1);
      6: return fence(vs[c], OP_SFENCE_VMA, 1, 0, 1);
      7: return fence(vs[c], OP_SFENCE_VMA, 1, 0, 0);
      8: return fence(host[c], OP_SFENCE_VMA, 1, 0, 1);
      9: return fence(host[c], OP_SFENCE_VMA, 1, 0, 0);
      10: return fence(host[c], OP_SFENCE_VMA, 0, host_va[c], 1);
      11: return fence(vs[c], OP_SFENCE_VMA, 0, va[c], 1);
      12: return fence(vs[c], OP_HFENCE_GVMA, 1, 0, 1, 1);
      default: return fence(host[c], OP_SFENCE_VMA, 1, 0, 1, 1);
    endcase
  endfunction

  task round(string label, int forms[NUM_CORES]);
    tb_item fence_item[NUM_CORES];
    tb_item lookups[NUM_CORES][$];
    int version[NUM_CORES];
    longint start;

    foreach (vs[c]) begin
      void'(send(c, request(vs[c], va[c], ACC_LOAD), "warm guest"));
      void'(send(c, request(host[c], host_va[c], ACC_LOAD), "warm host"));
    end
    drain({label, " warm-up"});

    start = env.cycle + 4;
    foreach (vs[c]) begin
      core_req_t req = form_fence(c, forms[c]);
      bit guest = req.virt;
      longint unsigned page = guest ? va[c] : host_va[c];
      longint unsigned leaf = req.op == OP_HFENCE_GVMA ? g_leaf_addr(
          vs[c], g[c], va[c]
      ) : leaf_addr(
          guest ? vs[c] : host[c], page
      );
      version[c] = flip(leaf, PTE_WRITE);
      fence_item[c] = send_at(c, req, fence_name(req), start);
      for (int i = 0; i < LOOKUPS; i++)
      lookups[c].push_back(send_at(
                           c,
                           request(
                               guest ? vs[c] : host[c], page + 64'h8 * i, ACC_LOAD
                           ),
                           $sformatf(
                               "%s lookup %0d", fence_name(req), i
                           ),
                           start
                           ));
    end
    drain(label);

    foreach (vs[c]) begin
      int last_old;
      bit seen_t1;
      bit seen_t2;
      int figure = take_effect(fence_item[c], lookups[c], version[c], last_old, seen_t1, seen_t2);
      if (seen_t2) measured++;
      if (context_form(fence_item[c].req) && figure > worst) worst = figure;
      if (context_form(fence_item[c].req) && figure > 2) begin
        late++;
        tb_log::error($sformatf(
                      "%s: core %0d %s took effect %0d cycles after its handshake, at most 2 allowed",
                      label,
                      c,
                      fence_item[c].name,
                      figure
                      ));
      end
      foreach (lookups[c][i])
      if (is_old(
              lookups[c][i], version[c]
          ) && lookups[c][i].accept_cycle > fence_item[c].answer_cycle)
        tb_log::error($sformatf(
                      "%s: core %0d lookup accepted after its %s was answered saw old tables",
                      label,
                      c,
                      fence_item[c].name
                      ));
    end
  endtask

  virtual task body();
    quiet_memory(2);
    env.log_reads = 1'b0;

    // every core the same form, then every core a different one
    for (int form = 0; form < FORMS && !env.hung; form++) begin
      int forms[NUM_CORES];
      foreach (forms[c]) forms[c] = form;
      round($sformatf("all cores form %0d", form), forms);
    end
    for (int shift = 0; shift < FORMS && !env.hung; shift++) begin
      int forms[NUM_CORES];
      foreach (forms[c]) forms[c] = (shift + c) % FORMS;
      round($sformatf("mixed forms from %0d", shift), forms);
    end
    tb_log::measure("fence_x0_all_cores_take_effect_max", $sformatf("%0d", worst));
    tb_log::measure("fence_x0_all_cores_late", $sformatf("%0d", late));
    tb_log::measure("fence_x0_all_cores_measured", $sformatf("%0d", measured));
    if (measured < FORMS * NUM_CORES)
      tb_log::error($sformatf("only %0d fences had a lookup at t+2", measured));
  endtask
endclass

// reset while fences are in flight, then a fence and a translation offered in the first cycle after
class tb_fence_reset_test extends tb_fence_base;
  localparam int ROUNDS = 24;
  localparam int FORMS = 8;

  int vs[NUM_CORES];
  int g[NUM_CORES];
  longint unsigned va[NUM_CORES];
  longint unsigned cold[NUM_CORES][ROUNDS];
  longint unsigned changed[NUM_CORES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    foreach (vs[c]) begin
      vs[c] = guest_space(9, 8 + c % 2, PAGE_4K, g[c]);
      va[c] = dkt_dpi_map_random(vs[c], PAGE_4K, VS_RWX);
      check_address(va[c], "a core page");
      if (va[c] != NO_ADDRESS) void'(dkt_dpi_cover(vs[c], va[c], PAGE_4K, G_RWX));
      foreach (cold[c][r]) begin
        cold[c][r] = dkt_dpi_map_random(vs[c], PAGE_4K, VS_RWX);
        check_address(cold[c][r], "a cold page");
        if (cold[c][r] != NO_ADDRESS) void'(dkt_dpi_cover(vs[c], cold[c][r], PAGE_4K, G_RWX));
      end
    end
  endfunction

  function core_req_t form_fence(int c, int form, bit allow_broadcast);
    longint unsigned gpa = final_gpa(vs[c], va[c]) >> 2;
    bit broadcast = allow_broadcast && form % 3 == 0;
    case (form % FORMS)
      0: return fence(vs[c], OP_HFENCE_GVMA, 1, 0, 1, broadcast);
      1: return fence(vs[c], OP_HFENCE_GVMA, 1, 0, 0, broadcast);
      2: return fence(vs[c], OP_HFENCE_GVMA, 0, gpa, 0, broadcast);
      3: return fence(vs[c], OP_HFENCE_VVMA, 1, 0, 1, broadcast);
      4: return fence(vs[c], OP_HFENCE_VVMA, 1, 0, 0, broadcast);
      5: return fence(vs[c], OP_HFENCE_VVMA, 0, va[c], 1, broadcast);
      6: return fence(vs[c], OP_HFENCE_VVMA, 0, va[c], 0, broadcast);
      default: return fence(vs[c], OP_SFENCE_VMA, 1, 0, 1, broadcast);
    endcase
  endfunction

  function longint unsigned covered_leaf(int c, core_req_t req);
    if (req.op == OP_HFENCE_GVMA) return g_leaf_addr(vs[c], g[c], va[c]);
    return leaf_addr(vs[c], va[c]);
  endfunction

  task round(int r);
    tb_item fences[NUM_CORES];
    tb_item after[NUM_CORES][2];
    int delay = r % 12;
    int taken = 0;
    longint reset_cycle;
    string name = $sformatf("round %0d", r);

    foreach (vs[c]) void'(send(c, request(vs[c], va[c], ACC_LOAD), "warm"));
    drain({name, " warm-up"});

    // cold walks first, then fences of every core with the change each covers and lookups behind them
    foreach (vs[c]) void'(send(c, request(vs[c], cold[c][r] + 64'h20, ACC_LOAD), "cold walk"));
    while (env.axi.outstanding < NUM_CORES / 2 && !env.hung) @(posedge env.vif.clk);
    foreach (vs[c]) begin
      core_req_t req = form_fence(c, r + c, 1'b1);
      changed[c] = covered_leaf(c, req);
      void'(flip(changed[c], PTE_WRITE));
      fences[c] = send(c, req, {name, " ", fence_name(req)});
      for (int i = 0; i < 3; i++)
      void'(send(c, request(vs[c], va[c] + 64'h8 * i, ACC_LOAD), "lookup"));
    end

    // reset asserted inside cycle t+1+delay, where t is the first fence handshake
    wait_accepted(fences[0]);
    repeat (delay) @(posedge env.vif.clk);
    repeat (rng.range(2, 7)) #1;
    env.vif.rst_n = 1'b0;
    env.reset_count++;
    reset_cycle = env.cycle;
    tb_log::info($sformatf(
                 "%s: reset in cycle t+%0d of the first fence, %0d reads outstanding",
                 name,
                 reset_cycle - fences[0].accept_cycle,
                 env.axi.outstanding
                 ));

    // requests not yet offered are withdrawn, every core offers new ones from the first cycle after reset
    foreach (env.cores[c]) begin
      core_req_t req = form_fence(c, r + c + 1, 1'b1);
      core_req_t translation = request(vs[c], va[c] + 64'h40, ACC_LOAD);
      env.cores[c].queue.delete();
      env.cores[c].current = null;
      if (c % 2 == 0) begin
        after[c][0] = send(c, req, {name, " fence after reset"});
        after[c][1] = send(c, translation, {name, " translation after reset"});
      end else begin
        after[c][0] = send(c, translation, {name, " translation after reset"});
        after[c][1] = send(c, req, {name, " fence after reset"});
      end
    end
    env.set_rates(100, 100);
    repeat (rng.range(1, 3)) @(posedge env.vif.clk);
    env.release_reset();
    #(SAMPLE_DELAY);
    foreach (after[c]) if (after[c][0].accept_cycle >= 0) taken++;
    if (taken != 0)
      tb_log::error($sformatf(
                    "%s: %0d cores had a request taken in the first cycle after reset, where ready stays low",
                    name,
                    taken
                    ));
    drain({name, " after reset"});

    // every array is empty after reset, so each translation reads its leaf and sees the new tables
    foreach (after[c])
      for (int i = 0; i < 2; i++)
        if (!after[c][i].answered)
          tb_log::error($sformatf("%s: core %0d %s not answered", name, c, after[c][i].name));
        else if (after[c][i].req.op == OP_TRANSLATE) begin
          require_walk(after[c][i], changed[c], $sformatf("%s core %0d", name, c));
          if (after[c][i].seen_version != dkt_dpi_version())
            tb_log::error($sformatf(
                          "%s: core %0d translation after reset saw table version %0d, current %0d",
                          name,
                          c,
                          after[c][i].seen_version,
                          dkt_dpi_version()
                          ));
        end
  endtask

  virtual task body();
    quiet_memory(10);
    env.log_reads = 1'b1;
    for (int r = 0; r < ROUNDS && !env.hung; r++) begin
      clear_reads();
      round(r);
    end
    tb_log::measure("fence_reset_rounds", $sformatf("%0d", env.reset_count - 1));
  endtask
endclass
