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

// The floor vm's context is fenced as soon as a fill note of its current epoch reaches dkt_ctx,
// in bursts that follow quiet sweeps, so that its epoch climbs as fast as the used bit allows.
class tb_floor_note_park_test extends tb_floor_park_test;
  localparam int SKIP_EVERY = 8;
  localparam longint NOTE_WAIT_LIMIT = 200;

  longint quiet_sweeps;
  int burst_limit;
  int floor_ctx;

  // floor fences by outcome
  int advanced;
  int skipped;
  int unchecked;

  // bursts
  int bursts;
  longint best_steps;
  longint best_cycles;
  longint steps_max;

  function new(tb_env test_env);
    super.new(test_env);
    fence_limit = 3000;
    quiet_sweeps = 2;
    burst_limit = 600;
    floor_ctx = -1;
    advanced = 0;
    skipped = 0;
    unchecked = 0;
    bursts = 0;
    best_steps = 0;
    best_cycles = 0;
    steps_max = 0;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("quiet_sweeps=%d", quiet_sweeps));
    void'($value$plusargs("burst=%d", burst_limit));
  endfunction

  // wakes after the monitors of the edge, so a fence sent now is offered in this cycle
  task next_cycle();
    @(posedge env.vif.clk);
    #0;
  endtask

  function bit note_between(longint first, longint last);
    for (longint cycle = first; cycle <= last; cycle++)
    if (tb_probe::note_in(floor_ctx, cycle)) return 1'b1;
    return 1'b0;
  endfunction

  // One fence of the floor vm. A note strictly between the last advance and the status cycle
  // must make the fence advance, and no note there must leave the epoch. A note in the status
  // cycle of an advance carries the old epoch, so it decides nothing.
  task floor_fence(inout longint last_status, inout bit last_advanced, output bit blocked,
                   output tb_item item);
    longint steps_before = tb_probe::context_steps[floor_ctx];
    longint blocked_before = tb_probe::blocked_fences;
    longint status;
    bit must_advance;
    bit may_advance;
    bit stepped;

    item = send(FLOOR_CORE, fence(floor_vs, OP_HFENCE_VVMA, 1, 0, 0), "floor fence");
    floor_fences++;
    while (!env.hung && item.accept_cycle < 0) next_cycle();
    status = item.accept_cycle + 2;
    while (!env.hung && env.cycle <= status + 1) next_cycle();

    blocked = tb_probe::blocked_fences != blocked_before;
    stepped = tb_probe::context_steps[floor_ctx] != steps_before;
    must_advance = note_between(last_advanced ? last_status + 1 : last_status, status - 1);
    may_advance = must_advance || (last_advanced && note_between(last_status, last_status));
    if (blocked) begin
      last_status   = status;
      last_advanced = 1'b0;
      return;
    end
    if (tb_probe::context_steps[floor_ctx] - steps_before > 1 || (must_advance && !stepped) ||
        (!may_advance && stepped))
      tb_log::error($sformatf(
                    "floor fence in cycle %0d: %0d context epoch steps, a fill note of the current epoch %s",
                    item.accept_cycle,
                    tb_probe::context_steps[floor_ctx] - steps_before,
                    must_advance ? "came before it" : "did not come before it"
                    ));
    if (must_advance) advanced++;
    else if (!may_advance) skipped++;
    else unchecked++;
    last_status   = status;
    last_advanced = stepped;
  endtask

  task park_stream();
    int page_index = 0;
    longint last_status = 0;
    bit last_advanced = 1'b0;

    while (running && !env.hung && floor_fences < fence_limit) begin
      longint sweeps_mark = tb_probe::sweeps;
      longint burst_start;
      longint steps_start;
      int burst_fences = 0;
      bit parked = 1'b0;
      tb_item item;

      // quiet sweeps bring the floor up to the epoch
      while (running && !env.hung && tb_probe::sweeps < sweeps_mark + quiet_sweeps) next_cycle();
      burst_start = env.cycle;
      steps_start = tb_probe::context_steps[floor_ctx];
      bursts++;

      while (running && !env.hung && !parked && burst_fences < burst_limit &&
             floor_fences < fence_limit) begin
        longint waited = 0;

        floor_fence(last_status, last_advanced, parked, item);
        burst_fences++;

        // now and then a second fence with no fill since the advance, which must not advance
        if (!parked && last_advanced && burst_fences % SKIP_EVERY == 0) begin
          floor_fence(last_status, last_advanced, parked, item);
          burst_fences++;
        end
        if (parked) break;

        for (int c = FIRST_FILL_CORE; c <= LAST_FILL_CORE; c++)
        if (env.cores[c].queue.size() == 0 && env.cores[c].in_flight() == 0) begin
          void'(send_at(
              c,
              request(
                  floor_vs, floor_page[page_index] + 64'h8, ACC_LOAD
              ),
              "floor lookup",
              last_status
          ));
          page_index = (page_index + 1) % FLOOR_PAGES;
        end

        while (running && !env.hung && tb_probe::last_note_cycle[floor_ctx] <= last_status &&
               waited < NOTE_WAIT_LIMIT) begin
          next_cycle();
          waited++;
        end
      end

      begin
        longint steps = tb_probe::context_steps[floor_ctx] - steps_start;
        longint cycles = env.cycle - burst_start;
        if (steps > 0 && (best_steps == 0 || cycles * best_steps < best_cycles * steps)) begin
          best_steps  = steps;
          best_cycles = cycles;
        end
        if (steps > steps_max) steps_max = steps;
        tb_log::info($sformatf(
                     "burst %0d: %0d floor fences, %0d context epoch steps in %0d cycles, %0d parked",
                     bursts,
                     burst_fences,
                     steps,
                     cycles,
                     int'(parked)
                     ));
      end

      if (parked) begin
        longint wait_cycles;
        parked_now = 1'b1;
        wait_answered(item);
        parked_now  = 1'b0;
        wait_cycles = item.answer_cycle - item.accept_cycle;
        parked_fences++;
        if (wait_cycles > park_wait_max) park_wait_max = wait_cycles;
        if (wait_cycles > env.response_bound())
          tb_log::error($sformatf(
                        "parked floor fence of cycle %0d answered after %0d cycles, beyond the response bound %0d",
                        item.accept_cycle,
                        wait_cycles,
                        env.response_bound()
                        ));
        last_advanced = 1'b1;
        last_status   = item.answer_cycle;
        if (parked_fences >= parks_wanted) break;
      end
    end
  endtask

  virtual task body();
    longint start_cycle;
    tb_item item;

    quiet_memory(1);
    env.axi.latency_max = 2;

    foreach (flood_page[i])
      void'(send(
          FIRST_FLOOD_CORE + i % 3, request(flood_vs, flood_page[i], ACC_LOAD), "flood warm"
      ));
    foreach (floor_page[i])
      void'(send(FIRST_FILL_CORE, request(floor_vs, floor_page[i], ACC_LOAD), "floor warm"));
    drain("warm-up");

    // the floor context is the one whose note follows a fence and a walk of the floor vm
    item = send(FLOOR_CORE, fence(floor_vs, OP_HFENCE_VVMA, 1, 0, 0), "floor fence");
    wait_answered(item);
    item = send(FIRST_FILL_CORE, request(floor_vs, floor_page[0], ACC_LOAD), "floor lookup");
    wait_answered(item);
    repeat (20) @(posedge env.vif.clk);
    floor_ctx = tb_probe::last_note_ctx;
    if (floor_ctx < 0) begin
      tb_log::error("no fill note of the floor vm reached the context tables");
      return;
    end

    running = 1'b1;
    start_cycle = env.cycle;
    fork
      flood_stream();
      other_stream();
    join_none
    park_stream();
    running = 1'b0;
    drain("floor note park");

    tb_log::info($sformatf(
                 "%0d floor fences in %0d cycles and %0d bursts: %0d advanced after a note, %0d left without one, %0d not decided, %0d parked",
                 floor_fences,
                 env.cycle - start_cycle,
                 bursts,
                 advanced,
                 skipped,
                 unchecked,
                 parked_fences
                 ));
    tb_log::info($sformatf(
                 "%0d context epoch steps, %0d wraps, %0d sweeps, the longest %0d cycles, scrubber urgent in %0d cycles, restart hold in %0d cycles",
                 tb_probe::context_steps[floor_ctx],
                 tb_probe::context_wraps[floor_ctx],
                 tb_probe::sweeps,
                 tb_probe::sweep_max,
                 tb_probe::urgent_cycles,
                 tb_hold_probe::hold_cycles
                 ));
    tb_log::info($sformatf(
                 "%0d fences of the other vm, %0d handshaken while a floor fence was parked, %0d of them answered before it",
                 other_fences,
                 other_during_park,
                 other_done_during_park
                 ));
    tb_log::measure("floor_note_park_parked_fences", $sformatf("%0d", parked_fences));
    tb_log::measure("floor_note_park_cycles_per_step", $sformatf(
                    "%0.1f", real'(best_cycles) / real'(best_steps > 0 ? best_steps : 1)));
    tb_log::measure("floor_note_park_burst_steps_max", $sformatf("%0d", steps_max));
    tb_log::measure("floor_note_park_wait_max", $sformatf("%0d", park_wait_max));
    tb_log::measure("floor_note_park_other_take_effect_max", $sformatf("%0d", other_take_effect_max
                    ));

    if (advanced == 0) tb_log::error("no floor fence followed a fill note of the current epoch");
    if (skipped == 0) tb_log::error("no floor fence came without a fill note since the advance");
    if (parked_fences == 0)
      tb_log::error($sformatf(
                    "no floor fence was parked in %0d fences and %0d bursts", floor_fences, bursts
                    ));
    else if (other_done_during_park == 0)
      tb_log::error(
          "no fence of the other vm was handshaken and answered while a floor fence was parked");
    if (tb_probe::odd_steps != 0)
      tb_log::error($sformatf("%0d epoch steps other than +1", tb_probe::odd_steps));
  endtask
endclass
