module tb_l2;
  import dkt_pkg::*;
  import dkt_l2_pkg::*;

  localparam int ROUNDS = 200;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RESULT_WAIT = 20;
  localparam int PAGES = L2_HUGE_ENTRIES + 1;
  localparam int PAGE_INDEX_W = $clog2(PAGES);

  localparam int COLLECT_CYCLES = 20000;
  localparam int COLLECT_DRAIN = 2000;
  localparam int COLLECT_BOUND = 400;

  typedef struct packed {
    logic [PAGE_INDEX_W-1:0] page;
    logic [SLOT_W-1:0] slot;
  } asked_t;

  // a lookup held by the collector, with the probe results still to come
  typedef struct {
    bit busy;
    bit forced;
    int since;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    l2_sizes_t sizes_left;
    bit huge_left;
    bit hit;
    l2_hit_t payload;
  } collect_lookup_t;

  logic clk;
  logic rst_n;
  string test_name;
  int unsigned seed;
  int errors;
  int cycles;

  logic [NUM_CORES-1:0] accept;
  l2_accept_t [NUM_CORES-1:0] accept_info;
  logic [NUM_CORES-1:0] result_valid;
  huge_result_t [NUM_CORES-1:0] result;
  logic fill_valid;
  l2_fill_op_t fill;
  ctx_select_t kill;
  va_probe_t va_probe;

  // collector ports
  logic [NUM_CORES-1:0] collect_accept;
  l2_accept_t [NUM_CORES-1:0] collect_info;
  logic [L2_BANKS-1:0] bank_valid;
  l2_result_t [L2_BANKS-1:0] bank_result;
  logic [NUM_CORES-1:0] huge_valid;
  huge_result_t [NUM_CORES-1:0] huge_result;
  logic [NUM_CORES-1:0] collect_resp_valid;
  l2_resp_t [NUM_CORES-1:0] collect_resp;
  logic [MISS_LANES-1:0] miss_valid;
  logic [MISS_LANES-1:0] miss_ready;
  miss_req_t [MISS_LANES-1:0] miss;
  collect_lookup_t lookups[NUM_CORES][L1_SLOTS];

  // pages of the current round and what each core asked for
  logic [HUGE_PAGE_W-1:0] page_of[PAGES];
  tlb_data_t data_of[PAGES];
  logic [VMID_IDX_W-1:0] vmid_idx;
  logic [CTX_IDX_W-1:0] ctx_idx;
  asked_t asked[NUM_CORES][$];
  huge_result_t answers[NUM_CORES][$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", cycles);
      $finish;
    end
  end

  dkt_l2_huge u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .accept_i      (accept),
    .accept_info_i (accept_info),
    .result_valid_o(result_valid),
    .result_o      (result),
    .fill_valid_i  (fill_valid),
    .fill_i        (fill),
    .vs_epoch_i    ('0),
    .ctx_epoch_i   ('0),
    .kill_i        (kill),
    .va_probe_i    (va_probe)
  );

  dkt_l2_collect u_collect (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .accept_i     (collect_accept),
    .accept_info_i(collect_info),
    .bank_valid_i (bank_valid),
    .bank_result_i(bank_result),
    .huge_valid_i (huge_valid),
    .huge_result_i(huge_result),
    .resp_valid_o (collect_resp_valid),
    .resp_o       (collect_resp),
    .miss_valid_o (miss_valid),
    .miss_ready_i (miss_ready),
    .miss_o       (miss)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $error("%s", message);
    end
  endtask

  always @(negedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (rst_n && result_valid[core]) begin
        answers[core].push_back(result[core]);
      end
    end
  end

  function automatic tlb_data_t random_data();
    tlb_data_t data;
    data = tlb_data_t'({$urandom, $urandom, $urandom});
    data.size = SIZE_1G;
    data.vs_size = SIZE_1G;
    data.global_map = 1'b0;
    return data;
  endfunction

  // distinct 1G pages, one context for the round
  task automatic new_pages();
    vmid_idx = VMID_IDX_W'($urandom);
    ctx_idx  = CTX_IDX_W'($urandom);
    for (int index = 0; index < PAGES; index++) begin
      logic fresh;
      do begin
        page_of[index] = HUGE_PAGE_W'($urandom);
        fresh = 1'b1;
        for (int other = 0; other < index; other++) begin
          fresh &= page_of[other] != page_of[index];
        end
      end while (!fresh);
      data_of[index] = random_data();
    end
  endtask

  task automatic kill_all();
    kill.valid = 1'b1;
    kill.vmid_mask = '1;
    kill.ctx_mask = '1;
    @(negedge clk);
    kill = '0;
  endtask

  // present a fill and, where a core's page index is not negative, its lookup in one cycle
  task automatic cycle(int fill_page, int look[NUM_CORES]);
    fill_valid = fill_page >= 0;
    fill = '0;
    if (fill_page >= 0) begin
      fill.fill.vpn = {page_of[fill_page], SHIFT_1G'(0)};
      fill.fill.vmid_idx = vmid_idx;
      fill.fill.ctx_idx = ctx_idx;
      fill.fill.data = data_of[fill_page];
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      accept[core] = look[core] >= 0;
      accept_info[core] = '0;
      if (look[core] >= 0) begin
        asked_t lookup;
        lookup.page = PAGE_INDEX_W'(look[core]);
        lookup.slot = SLOT_W'($urandom);
        accept_info[core].slot = lookup.slot;
        accept_info[core].vpn = {page_of[look[core]], SHIFT_1G'($urandom)};
        accept_info[core].vmid_idx = vmid_idx;
        accept_info[core].ctx_idx = ctx_idx;
        asked[core].push_back(lookup);
      end
    end
    @(negedge clk);
    fill_valid = 1'b0;
    accept = '0;
  endtask

  // wait for every answer and count the hits of each page, failing on wrong data
  task automatic collect(output int hits[PAGES]);
    int waited;
    hits   = '{default: 0};
    waited = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      while (answers[core].size() < asked[core].size() && waited < RESULT_WAIT) begin
        @(negedge clk);
        waited++;
      end
      if (answers[core].size() != asked[core].size()) begin
        fail($sformatf(
             "core %0d: %0d answers for %0d lookups", core, answers[core].size(), asked[core].size()
             ));
      end
      while (asked[core].size() != 0 && answers[core].size() != 0) begin
        asked_t lookup;
        huge_result_t answer;
        logic [PAGE_INDEX_W-1:0] page;
        lookup = asked[core].pop_front();
        answer = answers[core].pop_front();
        page   = lookup.page;
        if (answer.slot != lookup.slot) begin
          fail($sformatf(
               "core %0d: answer for slot %0d, asked by slot %0d", core, answer.slot, lookup.slot));
        end
        if (answer.hit) begin
          hits[page]++;
          if (answer.payload.data != data_of[page]) begin
            fail($sformatf(
                 "core %0d: page %h hit with data %h, filled %h",
                 core,
                 page_of[page],
                 answer.payload.data,
                 data_of[page]
                 ));
          end
        end
      end
      asked[core].delete();
      answers[core].delete();
    end
  endtask

  // Fill every entry, then look every page up from some core in each cycle of a stream, so that
  // no entry is less recently used than another, and fill one more page inside that stream. The
  // new page must hit afterwards, and exactly one of the old pages must be gone.
  task automatic run_huge_victim();
    int none[NUM_CORES];
    int every[NUM_CORES];
    int hits[PAGES];
    int stream;
    int fill_at;
    none = '{default: -1};
    for (int round = 0; round < ROUNDS; round++) begin
      kill_all();
      new_pages();
      for (int index = 0; index < L2_HUGE_ENTRIES; index++) begin
        cycle(index, none);
      end

      // every old page from one core each, in a shuffled order
      for (int core = 0; core < NUM_CORES; core++) begin
        every[core] = core % L2_HUGE_ENTRIES;
      end
      every.shuffle();
      cycle(-1, every);
      collect(hits);
      for (int index = 0; index < L2_HUGE_ENTRIES; index++) begin
        if (hits[index] == 0) begin
          fail($sformatf("round %0d: page %h missed before the extra fill", round, page_of[index]));
        end
      end

      stream  = $urandom_range(4, 8);
      fill_at = $urandom_range(2, stream - 1);
      for (int step = 0; step < stream; step++) begin
        every.shuffle();
        cycle(step == fill_at ? L2_HUGE_ENTRIES : -1, every);
      end
      collect(hits);

      for (int core = 0; core < NUM_CORES; core++) begin
        every[core] = core % L2_HUGE_ENTRIES;
      end
      cycle(-1, every);
      cycle(-1, '{default: L2_HUGE_ENTRIES});
      collect(hits);
      if (hits[L2_HUGE_ENTRIES] != NUM_CORES) begin
        fail($sformatf(
             "round %0d: the extra page %h hit %0d of %0d lookups",
             round,
             page_of[L2_HUGE_ENTRIES],
             hits[L2_HUGE_ENTRIES],
             NUM_CORES
             ));
      end
      begin
        int kept;
        kept = 0;
        for (int index = 0; index < L2_HUGE_ENTRIES; index++) begin
          kept += hits[index] != 0;
        end
        if (kept != L2_HUGE_ENTRIES - 1) begin
          fail($sformatf(
               "round %0d: %0d of %0d old pages kept after the extra fill",
               round,
               kept,
               L2_HUGE_ENTRIES
               ));
        end
      end
    end
  endtask

  function automatic void idle_collect();
    collect_accept = '0;
    collect_info = '0;
    bank_valid = '0;
    bank_result = '0;
    huge_valid = '0;
    huge_result = '0;
    miss_ready = '0;
  endfunction

  // collector: new lookups, probe results and lane backpressure of one cycle
  task automatic drive_collect(bit traffic, int now);
    idle_collect();
    miss_ready = MISS_LANES'($urandom) | MISS_LANES'($urandom);

    // results only reach lookups of earlier cycles, one per bank and one 1G result per core
    for (int bank = 0; bank < L2_BANKS; bank++) begin
      int core;
      int slot;
      int size;

      if ($urandom_range(1) == 0) continue;
      core = $urandom_range(NUM_CORES - 1);
      slot = $urandom_range(L1_SLOTS - 1);
      size = $urandom_range(NUM_SIZES - 1);
      if (!lookups[core][slot].busy || lookups[core][slot].since >= now) continue;
      if (!lookups[core][slot].sizes_left[size]) continue;
      lookups[core][slot].sizes_left[size] = 1'b0;
      bank_valid[bank] = 1'b1;
      bank_result[bank].core = CORE_W'(core);
      bank_result[bank].slot = SLOT_W'(slot);
      bank_result[bank].size = page_size_e'(size);
      bank_result[bank].hit = $urandom_range(5) == 0;
      bank_result[bank].payload = lookups[core][slot].payload;
      lookups[core][slot].hit |= bank_result[bank].hit;
    end

    for (int core = 0; core < NUM_CORES; core++) begin
      int slot;

      if ($urandom_range(1) == 0) continue;
      slot = $urandom_range(L1_SLOTS - 1);
      if (!lookups[core][slot].busy || lookups[core][slot].since >= now) continue;
      if (!lookups[core][slot].huge_left) continue;
      lookups[core][slot].huge_left = 1'b0;
      huge_valid[core] = 1'b1;
      huge_result[core].slot = SLOT_W'(slot);
      huge_result[core].hit = $urandom_range(19) == 0;
      huge_result[core].payload = lookups[core][slot].payload;
      lookups[core][slot].hit |= huge_result[core].hit;
    end

    if (!traffic) return;
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot;

      if ($urandom_range(2) != 0) continue;
      slot = $urandom_range(L1_SLOTS - 1);
      if (lookups[core][slot].busy) continue;
      lookups[core][slot] = '{
          busy: 1'b1,
          forced: $urandom_range(1) == 0,
          since: now,
          vpn: VPN_W'({$urandom, $urandom}),
          vmid_idx: VMID_IDX_W'($urandom),
          ctx_idx: CTX_IDX_W'($urandom),
          sizes_left: l2_sizes_t'($urandom),
          huge_left: 1'b1,
          hit: 1'b0,
          payload: l2_hit_t'({$urandom, $urandom, $urandom, $urandom})
      };
      // a forced lookup reads no bank
      if (lookups[core][slot].forced) begin
        lookups[core][slot].sizes_left = '0;
        lookups[core][slot].huge_left  = 1'b0;
      end
      collect_accept[core] = 1'b1;
      collect_info[core].slot = SLOT_W'(slot);
      collect_info[core].vpn = lookups[core][slot].vpn;
      collect_info[core].vmid_idx = lookups[core][slot].vmid_idx;
      collect_info[core].ctx_idx = lookups[core][slot].ctx_idx;
      collect_info[core].sizes = l2_sizes_t'($urandom);
      if (!lookups[core][slot].forced) collect_info[core].sizes = lookups[core][slot].sizes_left;
      collect_info[core].force_walk = lookups[core][slot].forced;
      collect_info[core].epoch = tlb_epoch_t'($urandom);
    end
  endtask

  // Every lookup leaves as exactly one hit or one miss once its last result is in, and a
  // forced one as a miss that still carries its force flag.
  task automatic run_collect_force();
    int now;
    int forced_misses;
    int plain_misses;
    int hits;
    int busy;

    foreach (lookups[core, slot]) lookups[core][slot].busy = 1'b0;
    forced_misses = 0;
    plain_misses = 0;
    hits = 0;

    for (now = 0; now < COLLECT_CYCLES + COLLECT_DRAIN; now++) begin
      drive_collect(now < COLLECT_CYCLES, now);
      #1;

      for (int core = 0; core < NUM_CORES; core++) begin
        collect_lookup_t lookup;

        if (!collect_resp_valid[core]) continue;
        lookup = lookups[core][collect_resp[core].slot];
        if (!lookup.busy || lookup.since >= now) begin
          fail($sformatf("core %0d slot %0d: hit without a lookup", core, collect_resp[core].slot));
        end else if (!lookup.hit || lookup.sizes_left != '0 || lookup.huge_left) begin
          fail($sformatf(
               "core %0d slot %0d: hit answered before its results", core, collect_resp[core].slot
               ));
        end else if (collect_resp[core].data != lookup.payload.data
                     || collect_resp[core].epoch != lookup.payload.epoch) begin
          fail($sformatf("core %0d slot %0d: hit payload differs", core, collect_resp[core].slot));
        end
        lookups[core][collect_resp[core].slot].busy = 1'b0;
        hits++;
      end

      for (int lane = 0; lane < MISS_LANES; lane++) begin
        collect_lookup_t lookup;

        if (!(miss_valid[lane] && miss_ready[lane])) continue;
        lookup = lookups[miss[lane].core][miss[lane].slot];
        if (int'(miss[lane].core) % MISS_LANES != lane) begin
          fail($sformatf("lane %0d: miss of core %0d", lane, miss[lane].core));
        end
        if (!lookup.busy) begin
          fail($sformatf(
               "lane %0d: miss of core %0d slot %0d without a lookup",
               lane,
               miss[lane].core,
               miss[lane].slot
               ));
          continue;
        end
        if (lookup.hit || lookup.sizes_left != '0 || lookup.huge_left) begin
          fail($sformatf(
               "lane %0d: core %0d slot %0d missed with a hit or a result to come",
               lane,
               miss[lane].core,
               miss[lane].slot
               ));
        end
        if (miss[lane].force_walk != lookup.forced) begin
          fail($sformatf(
               "lane %0d: core %0d slot %0d miss force_walk %0b, lookup %0b",
               lane,
               miss[lane].core,
               miss[lane].slot,
               miss[lane].force_walk,
               lookup.forced
               ));
        end
        if (miss[lane].vpn != lookup.vpn || miss[lane].vmid_idx != lookup.vmid_idx
            || miss[lane].ctx_idx != lookup.ctx_idx) begin
          fail($sformatf(
               "lane %0d: core %0d slot %0d miss key differs from its lookup",
               lane,
               miss[lane].core,
               miss[lane].slot
               ));
        end
        lookups[miss[lane].core][miss[lane].slot].busy = 1'b0;
        if (lookup.forced) forced_misses++;
        else plain_misses++;
      end

      busy = 0;
      foreach (lookups[core, slot]) begin
        if (!lookups[core][slot].busy) continue;
        busy++;
        if (now - lookups[core][slot].since > COLLECT_BOUND) begin
          fail($sformatf("core %0d slot %0d: no answer in %0d cycles", core, slot, COLLECT_BOUND));
          lookups[core][slot].busy = 1'b0;
        end
      end
      @(negedge clk);
      if (now >= COLLECT_CYCLES && busy == 0) break;
    end

    idle_collect();
    if (busy != 0) fail($sformatf("%0d lookups still held after the drain", busy));
    $display("forced misses %0d, other misses %0d, hits %0d", forced_misses, plain_misses, hits);
    if (forced_misses < 1000 || plain_misses < 1000 || hits < 1000) begin
      fail("too few forced misses, other misses or hits");
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycles = 0;
    errors = 0;
    accept = '0;
    accept_info = '0;
    fill_valid = 1'b0;
    fill = '0;
    kill = '0;
    va_probe = '0;
    idle_collect();

    tb_unit_pkg::read_test_args("huge_victim", test_name, seed);
    void'($urandom(seed));
    $display("running %s with seed %0d", test_name, seed);

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "huge_victim": run_huge_victim();
      "collect_force": run_collect_force();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    tb_unit_pkg::finish_test(errors);
  end

endmodule
