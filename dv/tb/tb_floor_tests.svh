// one context's epoch driven onto its floor while address fences of another vm keep one L2 bank
// busy, with fences of a third vm going on
class tb_floor_park_test extends tb_fence_base;
  localparam int FLOOD_PAGES = 64;
  localparam int FLOOR_PAGES = 16;
  localparam int FIRST_FLOOD_CORE = 0;
  localparam int LAST_FLOOD_CORE = 2;
  localparam int FIRST_FILL_CORE = 3;
  localparam int LAST_FILL_CORE = 4;
  localparam int CHECK_CORE = 5;
  localparam int OTHER_CORE = 6;
  localparam int FLOOR_CORE = 7;
  localparam int CHECK_LOOKUPS = 10;

  int floor_vs;
  int floor_g;
  int flood_vs;
  int flood_g;
  int other_vs;
  int other_g;
  longint unsigned floor_page[FLOOR_PAGES];
  longint unsigned flood_page[FLOOD_PAGES];
  longint unsigned other_page;

  // plusargs
  int parks_wanted;
  int fence_limit;
  int fence_gap;
  int flood_depth;
  int other_gap;

  bit running;
  bit parked_now;

  // floor fences
  int floor_fences;
  int parked_fences;
  longint park_wait_max;
  longint flood_fences;

  // fences of the other vm
  int other_fences;
  int other_during_park;
  int other_done_during_park;
  int other_take_effect_max;
  longint other_answer_max;

  function new(tb_env test_env);
    super.new(test_env);
    parks_wanted = 2;
    fence_limit = 4000;
    fence_gap = 0;
    flood_depth = 8;
    other_gap = 40;
    running = 1'b0;
    parked_now = 1'b0;
    floor_fences = 0;
    parked_fences = 0;
    park_wait_max = 0;
    flood_fences = 0;
    other_fences = 0;
    other_during_park = 0;
    other_done_during_park = 0;
    other_take_effect_max = 0;
    other_answer_max = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("parks=%d", parks_wanted));
    void'($value$plusargs("fence_limit=%d", fence_limit));
    void'($value$plusargs("fence_gap=%d", fence_gap));
    void'($value$plusargs("flood_depth=%d", flood_depth));
    void'($value$plusargs("other_gap=%d", other_gap));
  endfunction

  function void map_page(int vs, longint unsigned va, longint unsigned gpa, int size, string what);
    if (dkt_dpi_map(vs, va, gpa, size, VS_RWX) != 0 || dkt_dpi_cover(vs, va, size, G_RWX) < 0)
      tb_log::error({"test setup: ", what});
  endfunction

  // Every page lies in one 2M region. The flood pages have VA bits 16 and 12 clear and the floor
  // pages have both set, so their 4K entries sit in two different banks of the L2.
  virtual function void build();
    longint unsigned region = 64'h1_0000_0000;
    longint unsigned gpa = 64'h2_0000_0000;
    longint unsigned hpa = 64'h3_0000_0000;
    int flood_count = 0;
    int floor_count = 0;

    flood_vs = guest_space(9, 8, PAGE_4K, flood_g);
    floor_vs = guest_space(9, 0, PAGE_4K, floor_g);
    for (int index = 0; index < 512; index++) begin
      longint unsigned va = region | (longint'(index) << 12);
      if (!va[16] && !va[12] && flood_count < FLOOD_PAGES) begin
        flood_page[flood_count] = va;
        map_page(flood_vs, va, gpa + (longint'(flood_count) << 12), PAGE_4K, "flood page");
        flood_count++;
      end
      // a bare vs stage with the g leaf in the g-tlb makes a walk that reads no memory
      if (va[16] && va[12] && floor_count < FLOOR_PAGES) begin
        floor_page[floor_count] = va;
        if (dkt_dpi_map(floor_vs, va, hpa + (longint'(floor_count) << 12), PAGE_4K, G_RWX) != 0)
          tb_log::error("test setup: floor page");
        floor_count++;
      end
    end

    other_vs   = guest_space(8, 8, PAGE_4K, other_g);
    other_page = region | 64'h1_1000;
    map_page(other_vs, other_page, gpa, PAGE_4K, "page of the other vm");
  endfunction

  // Address fences of the flood vm probe one bank of the L2 nearly every cycle. A probe goes
  // ahead of a scrub set until the set has aged, and ahead of every scrub set that is not urgent.
  task flood_stream();
    int next = 0;
    while (running && !env.hung) begin
      for (int c = FIRST_FLOOD_CORE; c <= LAST_FLOOD_CORE; c++)
      if (env.cores[c].queue.size() == 0 && env.cores[c].in_flight() < flood_depth) begin
        void'(send(c, fence(flood_vs, OP_HFENCE_VVMA, 0, flood_page[next], 0), "flood fence"));
        next = (next + 1) % FLOOD_PAGES;
        flood_fences++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // A context fence of the floor vm, then one lookup on each fill core handshaken two cycles
  // after it. The lookups miss and walk under the new epoch, and the next fence follows the
  // first answer, so nearly every fence that is not parked advances the epoch.
  task floor_stream();
    tb_item fence_item;
    tb_item fills[$];
    longint blocked_before;
    int page_index = 0;

    while (running && !env.hung && floor_fences < fence_limit) begin
      bit filled = 1'b0;
      blocked_before = tb_probe::blocked_fences;
      fence_item = send(FLOOR_CORE, fence(floor_vs, OP_HFENCE_VVMA, 1, 0, 0), "floor fence");
      floor_fences++;
      if (floor_fences % 256 == 0)
        tb_log::info($sformatf(
                     "%0d floor fences, %0d context epoch steps, %0d sweeps",
                     floor_fences,
                     most(
                         tb_probe::context_steps
                     ),
                     tb_probe::sweeps
                     ));
      wait_accepted(fence_item);

      for (int c = FIRST_FILL_CORE; c <= LAST_FILL_CORE; c++)
      if (env.cores[c].idle()) begin
        fills.push_back(send_at(
                        c,
                        request(
                            floor_vs, floor_page[page_index] + 64'h8, ACC_LOAD
                        ),
                        "floor lookup",
                        fence_item.accept_cycle + 2
                        ));
        page_index = (page_index + 1) % FLOOR_PAGES;
      end
      while (!env.hung && !(fence_item.answered && (filled || fills.size() == 0))) begin
        foreach (fills[i]) filled |= fills[i].answered;
        @(posedge env.vif.clk);
      end
      fills.delete();
      parked_now = 1'b0;
      if (env.hung) break;

      if (tb_probe::blocked_fences != blocked_before) begin
        longint wait_cycles = fence_item.answer_cycle - fence_item.accept_cycle;
        parked_fences++;
        if (wait_cycles > park_wait_max) park_wait_max = wait_cycles;
        tb_log::info($sformatf(
                     "floor fence %0d parked: handshake %0d, %0d blocked statuses, answered after %0d cycles",
                     floor_fences,
                     fence_item.accept_cycle,
                     tb_probe::blocked_fences - blocked_before,
                     wait_cycles
                     ));
        if (parked_fences >= parks_wanted) break;
      end
      repeat (fence_gap) @(posedge env.vif.clk);
    end
  endtask

  // context fences of another vm, each after a leaf change and measured from its own handshake
  task other_stream();
    core_req_t lookup = request(other_vs, other_page + 64'h20, ACC_LOAD);
    longint unsigned vs_leaf = leaf_addr(other_vs, other_page);
    longint unsigned g_leaf = g_leaf_addr(other_vs, other_g, other_page);

    while (running && !env.hung) begin
      tb_item warm;
      tb_item fence_item;
      tb_item lookups[$];
      bit g_form = other_fences % 2 == 1;
      bit during_park;
      int version;
      int figure;
      int last_old;
      bit seen_t1;
      bit seen_t2;
      longint start;

      warm = send(CHECK_CORE, lookup, "other warm");
      wait_answered(warm);
      version = flip(g_form ? g_leaf : vs_leaf, PTE_WRITE);
      start = env.cycle + 3;
      fence_item = send_at(
          OTHER_CORE,
          g_form ? fence(
              other_vs, OP_HFENCE_GVMA, 1, 0, 0
          ) : fence(
              other_vs, OP_HFENCE_VVMA, 1, 0, 0
          ),
          "other fence",
          start
      );
      for (int i = 0; i < CHECK_LOOKUPS; i++)
      lookups.push_back(send_at(CHECK_CORE, lookup, "other lookup", start - 2));
      wait_accepted(fence_item);
      during_park = parked_now;
      wait_answered(fence_item);
      if (during_park && parked_now) other_done_during_park++;
      foreach (lookups[i]) wait_answered(lookups[i]);
      if (env.hung) break;

      other_fences++;
      figure = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
      if (figure > other_take_effect_max) other_take_effect_max = figure;
      if (figure > 2)
        tb_log::error($sformatf(
                      "%s of the other vm in cycle %0d took effect %0d cycles after its handshake",
                      fence_name(
                          fence_item.req
                      ),
                      fence_item.accept_cycle,
                      figure
                      ));
      if (fence_item.answer_cycle - fence_item.accept_cycle > other_answer_max)
        other_answer_max = fence_item.answer_cycle - fence_item.accept_cycle;
      if (during_park) other_during_park++;
      repeat (other_gap) @(posedge env.vif.clk);
    end
  endtask

  virtual task body();
    longint start_cycle;
    longint blocked_seen = 0;

    quiet_memory(1);
    env.axi.latency_max = 2;

    // every flood page in the l2, and every floor page in the g-tlb
    foreach (flood_page[i])
      void'(send(
          FIRST_FLOOD_CORE + i % 3, request(flood_vs, flood_page[i], ACC_LOAD), "flood warm"
      ));
    foreach (floor_page[i])
      void'(send(FIRST_FILL_CORE, request(floor_vs, floor_page[i], ACC_LOAD), "floor warm"));
    drain("warm-up");

    running = 1'b1;
    start_cycle = env.cycle;
    fork
      flood_stream();
      other_stream();
    join_none

    // the floor stream, and a watcher that marks a park
    fork
      floor_stream();
      while (running && !env.hung) begin
        @(posedge env.vif.clk);
        if (tb_probe::blocked_fences != blocked_seen) begin
          blocked_seen = tb_probe::blocked_fences;
          parked_now   = 1'b1;
        end
      end
    join_any
    running = 1'b0;
    drain("floor park");

    tb_log::info($sformatf(
                 "%0d floor fences in %0d cycles, %0d context epoch steps, %0d wraps, %0d blocked statuses, %0d epoch steps other than +1",
                 floor_fences,
                 env.cycle - start_cycle,
                 most(
                     tb_probe::context_steps
                 ),
                 most(
                     tb_probe::context_wraps
                 ),
                 tb_probe::blocked_fences,
                 tb_probe::odd_steps
                 ));
    tb_log::info($sformatf(
                 "%0d fences of the other vm, %0d handshaken while a floor fence was parked, %0d of them answered before it",
                 other_fences,
                 other_during_park,
                 other_done_during_park
                 ));
    tb_log::info($sformatf(
                 "%0d address fences of the flood vm, %0d sweeps, the longest %0d cycles",
                 flood_fences,
                 tb_probe::sweeps,
                 tb_probe::sweep_max
                 ));
    tb_log::measure("floor_park_parked_fences", $sformatf("%0d", parked_fences));
    tb_log::measure("floor_park_blocked_statuses", $sformatf("%0d", tb_probe::blocked_fences));
    tb_log::measure(
        "floor_park_cycles_per_step", $sformatf(
        "%0.1f", real'(env.cycle - start_cycle) / real'(most(tb_probe::context_steps) + 1)));
    tb_log::measure("floor_park_sweep_max", $sformatf("%0d", tb_probe::sweep_max));
    tb_log::measure("floor_park_wait_max", $sformatf("%0d", park_wait_max));
    tb_log::measure("floor_park_other_take_effect_max", $sformatf("%0d", other_take_effect_max));
    tb_log::measure("floor_park_other_answer_max", $sformatf("%0d", other_answer_max));
    tb_log::measure("floor_park_other_during_park", $sformatf("%0d", other_done_during_park));

    if (parked_fences == 0)
      tb_log::error($sformatf(
                    "no floor fence was parked in %0d fences and %0d context epoch steps",
                    floor_fences,
                    most(
                        tb_probe::context_steps
                    )
                    ));
    else if (other_done_during_park == 0)
      tb_log::error(
          "no fence of the other vm was handshaken and answered while a floor fence was parked");
    if (tb_probe::odd_steps != 0)
      tb_log::error($sformatf("%0d epoch steps other than +1", tb_probe::odd_steps));
  endtask

  function longint most(longint values[CTX_ENTRIES]);
    longint value = 0;
    foreach (values[i]) if (values[i] > value) value = values[i];
    return value;
  endfunction
endclass
