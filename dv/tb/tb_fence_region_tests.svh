// restart hold and fence relookups, counted at the relookup unit
class tb_hold_probe;
  static longint hold_cycles = 0;
  static longint relookups   = 0;

  static function void sample (logic hold, int count);
    if (hold) hold_cycles++;
    relookups += longint'(count);
  endfunction
endclass

// address fences on pages outside the 1G or 512G region of the misses they meet
class tb_fence_region_test extends tb_fence_base;
  localparam int SPACES = 3;
  localparam int PAGES = 128;
  localparam int WARM_PAGES = PAGES / 2;
  localparam int MEMORY_LATENCY = 24;
  localparam int MIN_MET = 200;

  int spaces[SPACES];
  bit guest[SPACES];
  int span_shift[SPACES];
  longint unsigned base[SPACES];
  tb_item lookups[$];
  tb_item fences[$];
  longint sent[NUM_CORES];
  bit stream_on;

  function new(tb_env test_env);
    super.new(test_env);
    stream_on = 1'b0;
  endfunction

  // a 2M region of 4K pages, so every looked-up page lies in one region of either span
  function longint unsigned small_pages(int space, bit is_guest);
    longint unsigned region;
    longint unsigned target;
    region = dkt_dpi_map_random(space, PAGE_2M, VS_RWX);
    check_address(region, "a 2M region");
    if (region == NO_ADDRESS) return NO_ADDRESS;
    target = final_gpa(space, region);
    dkt_dpi_poke(leaf_addr(space, region), 0);
    for (int i = 0; i < PAGES; i++) begin
      longint unsigned offset = longint'(i) << 12;
      if (dkt_dpi_map(space, region + offset, target + offset, PAGE_4K, VS_RWX) != 0)
        tb_log::error("test setup: 4K page");
      if (is_guest && dkt_dpi_cover(space, region + offset, PAGE_4K, G_RWX) < 0)
        tb_log::error("test setup: g-stage page");
    end
    return region;
  endfunction

  virtual function void build();
    int g;

    // Sv39 over Sv39x4, Sv48 over Sv48x4, and host Sv39
    spaces[0] = guest_space(8, 8, PAGE_4K, g);
    spaces[1] = guest_space(9, 9, PAGE_4K, g);
    spaces[2] = host_space(8);
    guest = '{1'b1, 1'b1, 1'b0};
    span_shift = '{30, 39, 30};
    foreach (spaces[s]) base[s] = small_pages(spaces[s], guest[s]);
  endfunction

  // Fence addresses differ from the region in bits just above the span, below the sign bit,
  // so they stay canonical.
  function longint unsigned far_address(int s, int step);
    int away = 1 + step % 7;
    int page = step % PAGES;
    longint unsigned flip = longint'(away) << span_shift[s];
    return (base[s] ^ flip) + (longint'(page) << 12);
  endfunction

  function core_req_t far_fence(int s, int step);
    bit rs2_x0 = step % 2 == 1;
    req_op_e op;
    if (!guest[s]) op = OP_SFENCE_VMA;
    else op = (step / 2) % 2 == 0 ? OP_HFENCE_VVMA : OP_SFENCE_VMA;
    return fence(spaces[s], op, 1'b0, far_address(s, step), rs2_x0);
  endfunction

  task stream();
    int step = 0;
    while (stream_on && !env.hung) begin
      if (env.cores[0].queue.size() < 2) begin
        int s = step % SPACES;
        core_req_t req = far_fence(s, step / SPACES);
        fences.push_back(send(0, req, fence_name(req)));
        step++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  function tb_item look(int core, int s, int page);
    tb_item item;
    item = send(core, request(spaces[s], base[s] + (longint'(page) << 12) + 64'h40, ACC_LOAD),
                "lookup");
    sent[core]++;
    return item;
  endfunction

  task wait_lookups();
    longint stop = env.cycle + 4 * env.response_bound() + 20000;
    foreach (lookups[i])
      while (!lookups[i].answered && !env.hung) begin
        @(posedge env.vif.clk);
        if (env.cycle > stop) begin
          env.hung = 1'b1;
          tb_log::error("lookups under the fence stream not answered");
          env.report_outstanding();
        end
      end
  endtask

  // a lookup met the fence when it was outstanding at the fence's take-effect edge
  function int overlapped(tb_item fence_item);
    int count = 0;
    longint effect = fence_item.accept_cycle + 2;
    foreach (lookups[i])
    if (lookups[i].req.satp == fence_item.req.satp && lookups[i].req.hgatp == fence_item.req.hgatp
        && lookups[i].req.virt == fence_item.req.virt && lookups[i].accept_cycle <= effect
        && lookups[i].valid_cycle > effect)
      count++;
    return count;
  endfunction

  virtual task body();
    longint lookups_before[NUM_CORES];
    longint hold_before;
    longint relookups_before;
    int met = 0;
    int met_lookups = 0;
    quiet_memory(MEMORY_LATENCY);

    // the first half of every region sits in the l2, from core 1
    foreach (spaces[s])
      for (int p = 0; p < WARM_PAGES; p++)
        void'(send(1, request(spaces[s], base[s] + (longint'(p) << 12), ACC_LOAD), "warm"));
    drain("warm-up");

    foreach (lookups_before[c]) lookups_before[c] = tb_probe::l2_lookups[c];
    hold_before = tb_hold_probe::hold_cycles;
    relookups_before = tb_hold_probe::relookups;

    // Cores 2 to 7 look up every page once, l2 hits and walks interleaved, and core 1 the cold
    // half. No core repeats a page, so each lookup makes exactly one l2 request.
    stream_on = 1'b1;
    fork
      stream();
    join_none
    // A core keeps to one guest space and the host space, so its two current contexts never
    // change and no lookup waits for a context resolve.
    for (int p = 0; p < PAGES; p++)
      for (int c = 2; c < NUM_CORES; c++) begin
        int page = (p + 17 * c) % PAGES;
        lookups.push_back(look(c, c % 2, page));
        lookups.push_back(look(c, 2, page));
      end
    for (int p = WARM_PAGES; p < PAGES; p++) foreach (spaces[s]) lookups.push_back(look(1, s, p));
    wait_lookups();
    stream_on = 1'b0;
    drain("fence stream");

    // checks
    foreach (fences[f]) begin
      int count = overlapped(fences[f]);
      if (count > 0) begin
        met++;
        met_lookups += count;
      end
    end
    for (int c = 1; c < NUM_CORES; c++)
      if (tb_probe::l2_lookups[c] - lookups_before[c] != sent[c])
        tb_log::error($sformatf(
                      "core %0d made %0d l2 lookups for %0d translations, so fences on other regions sent misses back",
                      c,
                      tb_probe::l2_lookups[c] - lookups_before[c],
                      sent[c]
                      ));
    if (tb_hold_probe::relookups != relookups_before)
      tb_log::error($sformatf(
                    "%0d fence relookups counted toward the restart hold",
                    tb_hold_probe::relookups - relookups_before
                    ));
    if (tb_hold_probe::hold_cycles != hold_before)
      tb_log::error($sformatf(
                    "restart hold raised for %0d cycles under fences on other regions",
                    tb_hold_probe::hold_cycles - hold_before
                    ));
    if (met < MIN_MET)
      tb_log::error($sformatf(
                    "only %0d of %0d fences took effect while a lookup of their context was outstanding",
                    met,
                    fences.size()
                    ));

    tb_log::measure("fence_region_fences", $sformatf("%0d", fences.size()));
    tb_log::measure("fence_region_fences_met", $sformatf("%0d", met));
    tb_log::measure("fence_region_hold_cycles", $sformatf(
                    "%0d", tb_hold_probe::hold_cycles - hold_before));
    tb_log::measure("fence_region_relookups", $sformatf(
                    "%0d", tb_hold_probe::relookups - relookups_before));
    tb_log::info($sformatf(
                 "%0d lookups, %0d fences, %0d of them met %0d outstanding lookups of their context",
                 lookups.size(),
                 fences.size(),
                 met,
                 met_lookups
                 ));
  endtask
endclass
