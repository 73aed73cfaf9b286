// one context's epoch driven onto its floor while one L2 bank is kept busy, with other fences going on
class tb_floor_park_test extends tb_fence_base;
  localparam int BUSY_PAGES = 128;
  localparam int FLOOR_PAGES = 16;
  localparam int FIRST_BUSY_CORE = 0;
  localparam int LAST_BUSY_CORE = 2;
  localparam int FIRST_FILL_CORE = 3;
  localparam int LAST_FILL_CORE = 4;
  localparam int CHECK_CORE = 5;
  localparam int OTHER_CORE = 6;
  localparam int FLOOR_CORE = 7;
  localparam int CHECK_LOOKUPS = 10;

  int floor_vs;
  int floor_g;
  int busy_vs;
  int busy_g;
  int other_vs;
  int other_g;
  longint unsigned floor_page[FLOOR_PAGES];
  longint unsigned busy_page[BUSY_PAGES];
  longint unsigned other_page;

  // plusargs
  int parks_wanted;
  int fence_limit;
  int period;
  int other_gap;
  int floor_leaf;
  int floor_g_mode;

  bit running;
  bit parked_now;

  // floor fences
  int floor_fences;
  int parked_fences;
  longint park_wait_max;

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
    period = 36;
    other_gap = 40;
    floor_leaf = PAGE_2M;
    floor_g_mode = 0;
    running = 1'b0;
    parked_now = 1'b0;
    floor_fences = 0;
    parked_fences = 0;
    park_wait_max = 0;
    other_fences = 0;
    other_during_park = 0;
    other_done_during_park = 0;
    other_take_effect_max = 0;
    other_answer_max = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("parks=%d", parks_wanted));
    void'($value$plusargs("fence_limit=%d", fence_limit));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("other_gap=%d", other_gap));
    void'($value$plusargs("floor_leaf=%d", floor_leaf));
    void'($value$plusargs("floor_g_mode=%d", floor_g_mode));
  endfunction

  function void map_page(int vs, longint unsigned va, longint unsigned gpa, int size, string what);
    if (dkt_dpi_map(vs, va, gpa, size, VS_RWX) != 0 || dkt_dpi_cover(vs, va, size, G_RWX) < 0)
      tb_log::error({"test setup: ", what});
  endfunction

  // The busy pages share VA bits 16 and 12, so they meet in one 4K bank, and the floor pages
  // take another combination of those bits, so their lookups and fills go to another bank.
  virtual function void build();
    longint unsigned region = 64'h1_0000_0000;
    longint unsigned gpa = 64'h2_0000_0000;
    int count = 0;

    busy_vs = guest_space(9, 9, PAGE_4K, busy_g);
    for (int index = 0; index < 512 && count < BUSY_PAGES; index++) begin
      longint unsigned va = region | (longint'(index) << 12);
      if (va[16] || va[12]) continue;
      busy_page[count] = va;
      map_page(busy_vs, va, gpa + (longint'(count) << 12), PAGE_4K, "busy page");
      count++;
    end

    // A superpage leaf over a bare G stage shortens each walk of the floor vm, which sets how
    // fast its epoch can move. A 4K floor page takes bits that keep it out of the busy bank.
    floor_vs = guest_space(floor_g_mode, 8, PAGE_4K, floor_g);
    if (floor_leaf == PAGE_4K) begin
      count = 0;
      for (int index = 0; index < 512 && count < FLOOR_PAGES; index++) begin
        longint unsigned va = region | (longint'(index) << 12);
        if (!va[16] || !va[12]) continue;
        floor_page[count] = va;
        map_page(floor_vs, va, gpa + (longint'(count) << 12), PAGE_4K, "floor page");
        count++;
      end
    end else begin
      int shift = floor_leaf == PAGE_1G ? 30 : 21;
      for (int index = 0; index < FLOOR_PAGES; index++) begin
        floor_page[index] = (longint'(index) + 64'h10) << shift;
        map_page(floor_vs, floor_page[index], (longint'(index) + 64'h20) << shift, floor_leaf,
                 "floor page");
      end
    end

    other_vs   = guest_space(8, 8, PAGE_4K, other_g);
    other_page = region | 64'h1_1000;
    map_page(other_vs, other_page, gpa, PAGE_4K, "page of the other vm");
  endfunction

  // l2 hits on the busy bank, past the reach of each l1 slice
  task busy_traffic();
    int next[NUM_CORES];
    foreach (next[c]) next[c] = c * 17;
    while (running && !env.hung) begin
      for (int c = FIRST_BUSY_CORE; c <= LAST_BUSY_CORE; c++)
      if (env.cores[c].queue.size() < 2) begin
        void'(send(c, request(busy_vs, busy_page[next[c]] + 64'h8, ACC_LOAD), "busy"));
        next[c] = (next[c] + 1) % BUSY_PAGES;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // walks of the floor vm, one at a time on each of two cores
  task floor_lookups();
    int page_index = 0;
    while (running && !env.hung) begin
      for (int c = FIRST_FILL_CORE; c <= LAST_FILL_CORE; c++)
      if (env.cores[c].queue.size() == 0 && env.cores[c].in_flight() == 0) begin
        void'(send(c, request(floor_vs, floor_page[page_index], ACC_LOAD), "floor lookup"));
        page_index = (page_index + 1) % FLOOR_PAGES;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // A context fence of the floor vm every period cycles. A fence restarts the walks of the vm
  // that are in flight, and they fill under the new epoch before the next fence, so nearly
  // every fence that is not parked advances the epoch. Only one fence is outstanding at a time.
  task floor_stream();
    tb_item fence_item;
    longint blocked_before;

    while (running && !env.hung && floor_fences < fence_limit) begin
      blocked_before = tb_probe::blocked_fences;
      fence_item = send(FLOOR_CORE, fence(floor_vs, OP_HFENCE_VVMA, 1, 0, 0), "floor fence");
      floor_fences++;
      if (floor_fences % 256 == 0)
        tb_log::info(
            $sformatf(
            "%0d floor fences, %0d context epoch steps", floor_fences, most(tb_probe::context_steps)
            ));
      wait_answered(fence_item);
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
      while (env.cycle < fence_item.accept_cycle + longint'(period) && !env.hung)
      @(posedge env.vif.clk);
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

    env.set_rates(100, 100);
    env.axi.ar_ready_percent = 100;
    env.axi.r_valid_percent = 100;
    env.axi.latency_min = 1;
    env.axi.latency_max = 2;

    // every busy page in the l2
    foreach (busy_page[i])
      void'(send(FIRST_BUSY_CORE + i % 3, request(busy_vs, busy_page[i], ACC_LOAD), "busy warm"));
    foreach (floor_page[i])
      void'(send(FIRST_FILL_CORE, request(floor_vs, floor_page[i], ACC_LOAD), "floor warm"));
    drain("warm-up");

    running = 1'b1;
    start_cycle = env.cycle;
    fork
      busy_traffic();
      floor_lookups();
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
    tb_log::measure("floor_park_parked_fences", $sformatf("%0d", parked_fences));
    tb_log::measure("floor_park_blocked_statuses", $sformatf("%0d", tb_probe::blocked_fences));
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
