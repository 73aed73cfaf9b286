// lookups per cycle with every request an l1 hit
class tb_l1_hit_rate_test extends tb_case_list;
  localparam int PAGES = 8;
  localparam int WINDOW = 1000;

  int guest[NUM_CORES];
  int host[NUM_CORES];
  longint unsigned guest_va[NUM_CORES][PAGES];
  longint unsigned host_va[NUM_CORES][PAGES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int g;
    foreach (guest[c]) begin
      guest[c] = guest_space(8, 8, PAGE_4K, g);
      host[c]  = host_space(9);
      for (int p = 0; p < PAGES; p++) begin
        guest_va[c][p] = dkt_dpi_map_random(guest[c], PAGE_4K, VS_RWX);
        void'(dkt_dpi_cover(guest[c], guest_va[c][p], PAGE_4K, G_RWX));
        host_va[c][p] = dkt_dpi_map_random(host[c], PAGE_4K, VS_RWX);
        check_address(guest_va[c][p], "an l1 page");
        check_address(host_va[c][p], "an l1 page");
      end
    end
  endfunction

  tb_item hits[$];

  function void queue_requests(int count, bit alternate);
    hits.delete();
    foreach (env.cores[c])
    for (int i = 0; i < count; i++) begin
      bit virt = alternate ? i[0] : 1'b1;
      int page = (i / 2) % PAGES;
      core_req_t req = virt ? request(
          guest[c], guest_va[c][page] + 64'h18, ACC_LOAD
      ) : request(
          host[c], host_va[c][page] + 64'h18, ACC_LOAD
      );
      hits.push_back(send(c, req, $sformatf("page %0d virt %0d", page, virt)));
    end
  endfunction

  // every request is an l1 hit, answered two cycles after its handshake
  function void check_hit_latency(string name);
    longint slowest = 0;
    int late = 0;
    foreach (hits[i]) begin
      longint latency = hits[i].valid_cycle - hits[i].accept_cycle - hits[i].port_stalls;
      if (hits[i].valid_cycle < 0) continue;
      if (latency > slowest) slowest = latency;
      if (latency > 2) late++;
    end
    tb_log::measure({name, "_latency_max"}, $sformatf("%0d", slowest));
    if (late != 0)
      tb_log::error($sformatf(
                    "%s: %0d of %0d l1 hits answered later than 2 cycles after their handshake, the slowest after %0d",
                    name,
                    late,
                    hits.size(),
                    slowest
                    ));
  endfunction

  // accepted requests and answers per cycle over a window in steady state
  task measure(string name, bit alternate);
    longint accepted_start;
    longint answered_start;
    real accept_rate;
    real answer_rate;
    real rate;
    queue_requests(2 * WINDOW + 400, alternate);
    env.wait_cycles(200);
    accepted_start = env.accepted;
    answered_start = env.answered;
    env.wait_cycles(WINDOW);
    accept_rate = real'(env.accepted - accepted_start) / WINDOW;
    answer_rate = real'(env.answered - answered_start) / WINDOW;
    rate = accept_rate < answer_rate ? accept_rate : answer_rate;
    tb_log::measure(name, $sformatf("%0.2f", rate));
    if (rate < 8.0)
      tb_log::error($sformatf(
                    "%s: %0.2f lookups per cycle (accepted %0.2f, answered %0.2f), 8 required",
                    name,
                    rate,
                    accept_rate,
                    answer_rate
                    ));
    drain(name);
    check_hit_latency(name);
  endtask

  virtual task body();
    env.set_rates(100, 100);
    env.bound_checks = 1'b1;

    // one walk per page fills the l1
    foreach (env.cores[c])
      for (int p = 0; p < PAGES; p++) begin
        void'(send(c, request(guest[c], guest_va[c][p], ACC_LOAD), "warm guest page"));
        void'(send(c, request(host[c], host_va[c][p], ACC_LOAD), "warm host page"));
      end
    drain("l1 warm-up");

    measure("l1_hit_lookups_per_cycle", 1'b0);
    measure("l1_hit_lookups_per_cycle_v_alternating", 1'b1);
  endtask
endclass

// l1 miss that hits in the l2, from request handshake to response valid
class tb_l2_hit_latency_test extends tb_case_list;
  int vs;
  longint unsigned warm_va;
  longint unsigned page_va[4];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int g;
    vs = guest_space(9, 9, PAGE_4K, g);
    warm_va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    void'(dkt_dpi_cover(vs, warm_va, PAGE_4K, G_RWX));
    check_address(warm_va, "the warm-up page");
    for (int size = PAGE_4K; size <= PAGE_1G; size++) begin
      page_va[size] = dkt_dpi_map_random(vs, size, VS_RWX);
      check_address(page_va[size], "a latency page");
      if (page_va[size] != NO_ADDRESS && dkt_dpi_cover(vs, page_va[size], size, G_RWX) != 0)
        tb_log::error("test setup: g leaf for a latency page");
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_max = 2;

    // both slices hold the context before the measured requests
    void'(send(0, request(vs, warm_va, ACC_LOAD), "warm-up core 0"));
    void'(send(1, request(vs, warm_va, ACC_LOAD), "warm-up core 1"));
    drain("warm-up");

    for (int size = PAGE_4K; size <= PAGE_1G; size++) begin
      tb_item item;
      longint unsigned other = size == PAGE_4K ? page_va[size] : page_va[size] + 64'h3000;
      longint latency;
      void'(send(0, request(vs, page_va[size] + 64'h40, ACC_LOAD), "walk and fill"));
      drain("walk");
      env.wait_cycles(20);
      item = send(1, request(vs, other + 64'h80, ACC_STORE), "l2 hit");
      item.expect_status(RESP_OK);
      drain("l2 hit");
      latency = item.valid_cycle - item.accept_cycle;
      tb_log::measure($sformatf("l2_hit_latency_%s", size_name(size).tolower()), $sformatf(
                      "%0d", latency));
      if (item.valid_cycle < 0 || latency > 8)
        tb_log::error($sformatf(
                      "l2 hit of a %s page answered after %0d cycles, at most 8 allowed",
                      size_name(
                          size
                      ),
                      latency
                      ));
    end
  endtask
endclass

// memory reads of cold and warm walks; a warm walk finds its leaf table in the vs walk cache
// and its final page in the g-tlb
class tb_walk_reads_test extends tb_case_list;
  typedef struct {
    string name;
    int space;
    longint unsigned cold_va;
    longint unsigned warm_va;
    bit warm;
  } walk_case_t;

  walk_case_t walks[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // the warm page is another leaf of the same leaf table on the same guest-physical page
  function void add_walk(string name, int g_mode, int vs_mode, int vs_size, int g_size, bit warm);
    walk_case_t w;
    int vs;
    int g;
    int span = vs_size == PAGE_4K ? 12 : (vs_size == PAGE_64K ? 16 : 12 + 9 * (vs_size - 1));
    int top = vs_size == PAGE_64K ? 20 : span + 7;
    longint unsigned gpa;
    w.name = name;
    w.warm = warm;
    if (g_mode == 0) begin
      vs = host_space(vs_mode);
      w.cold_va = dkt_dpi_map_random(vs, vs_size, VS_RWX);
    end else begin
      w.cold_va = nested(g_mode, vs_mode, vs_size, g_size, vs, g);
    end
    check_address(w.cold_va, name);
    w.space   = vs;
    w.warm_va = NO_ADDRESS;
    if (warm && w.cold_va != NO_ADDRESS) begin
      gpa = final_gpa(vs, w.cold_va) & ~((64'h1 << span) - 1);
      for (int bit_index = span; bit_index <= top && w.warm_va == NO_ADDRESS; bit_index++)
      if (dkt_dpi_map(vs, w.cold_va ^ (64'h1 << bit_index), gpa, vs_size, VS_RWX) == 0)
        w.warm_va = w.cold_va ^ (64'h1 << bit_index);
      check_address(w.warm_va, {name, " warm page"});
    end
    walks.push_back(w);
  endfunction

  virtual function void build();
    add_walk("sv48_sv48x4_4k", 9, 9, PAGE_4K, PAGE_4K, 1'b1);
    add_walk("sv39_sv39x4_4k", 8, 8, PAGE_4K, PAGE_4K, 1'b1);
    add_walk("sv48_sv48x4_2m_over_4k", 9, 9, PAGE_2M, PAGE_4K, 1'b1);
    add_walk("sv39_sv39x4_1g_over_2m", 8, 8, PAGE_1G, PAGE_2M, 1'b1);
    add_walk("sv48_sv48x4_512g_over_1g", 9, 9, PAGE_512G, PAGE_1G, 1'b0);
    add_walk("sv39_sv39x4_4k_over_1g", 8, 8, PAGE_4K, PAGE_1G, 1'b1);
    add_walk("sv48_sv39x4_64k_over_64k", 8, 9, PAGE_64K, PAGE_64K, 1'b1);
    add_walk("sv48_4k_single_stage", 0, 9, PAGE_4K, PAGE_4K, 1'b0);
    add_walk("sv39_2m_single_stage", 0, 8, PAGE_2M, PAGE_4K, 1'b0);
  endfunction

  task count_walk(tb_item item, string name, int required);
    longint start = env.axi.reads;
    longint per_id[NUM_WALKERS];
    longint most = 0;
    int count;
    foreach (per_id[i]) per_id[i] = env.axi.id_reads[i];
    drain(name);
    count = int'(env.axi.reads - start);
    foreach (per_id[i])
      if (env.axi.id_reads[i] - per_id[i] > most) most = env.axi.id_reads[i] - per_id[i];
    tb_log::measure(name, $sformatf("%0d", count));
    tb_log::info($sformatf(
                 "%s: %0d reads, %0d on one walker id, %0d expected", name, count, most, required));
    if (count != required)
      tb_log::error($sformatf("%s made %0d memory reads, %0d required", name, count, required));
    if (most != longint'(count))
      tb_log::error($sformatf("%s spread its reads over several walker ids", name));
  endtask

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_max = 3;
    foreach (walks[i]) begin
      tb_item item;
      int refs;
      core_req_t req = request(walks[i].space, walks[i].cold_va + 64'h20, ACC_LOAD);

      // the model counts the cold walk from the tables
      void'(model_response(req, dkt_dpi_version(), refs));
      if (walks[i].name == "sv48_sv48x4_4k" && refs != 24)
        tb_log::error($sformatf(
                      "the model counts %0d reads for a cold sv48 over sv48x4 4K walk", refs));
      item = send(0, req, {walks[i].name, " cold walk"});
      item.expect_status(RESP_OK);
      count_walk(item, $sformatf("cold_walk_reads_%s", walks[i].name), refs);
      if (!walks[i].warm || walks[i].warm_va == NO_ADDRESS) continue;

      env.wait_cycles(20);
      item = send(
          0,
          request(
              walks[i].space, walks[i].warm_va + 64'h20, ACC_LOAD
          ),
          {
            walks[i].name, " warm walk"
          }
      );
      item.expect_status(RESP_OK);
      count_walk(item, $sformatf("warm_walk_reads_%s", walks[i].name), 1);
    end
  endtask
endclass
