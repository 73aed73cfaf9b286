// one core's answers stay the same whatever order other cores ask for the same pages in
class tb_meet_core_order_test extends tb_fence_base;
  localparam int PAGES = 6;
  localparam int PASSES = 6;

  int vs;
  int g;
  longint unsigned page_va[PAGES];
  core_resp_t first_seen[PAGES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // pages whose leaves give a different outcome for each access type
  virtual function void build();
    longint unsigned vs_attr[PAGES] = '{
        VS_RWX,
        PTE_READ | PTE_ACCESSED,
        PTE_EXEC | PTE_ACCESSED,
        VS_RWX | PTE_USER,
        VS_RWX,
        PTE_READ | PTE_WRITE | PTE_ACCESSED
    };
    longint unsigned g_attr[PAGES] = '{
        G_RWX,
        G_RWX,
        G_RWX,
        G_RWX,
        G_RWX & ~PTE_WRITE,
        G_RWX & ~PTE_EXEC
    };
    vs = guest_space(9, 9, PAGE_4K, g);
    foreach (page_va[k]) begin
      page_va[k] = dkt_dpi_map_random(vs, PAGE_4K, vs_attr[k]);
      check_address(page_va[k], "an order page");
      if (page_va[k] != NO_ADDRESS) void'(dkt_dpi_cover(vs, page_va[k], PAGE_4K, g_attr[k]));
    end
  endfunction

  function core_req_t fixed_request(int k);
    core_req_t req = request(vs, page_va[k] + 64'(8 * k), access_e'(k % 3));
    req.priv_s = k != 3;
    return req;
  endfunction

  function core_req_t other_request(int k);
    core_req_t req = request(vs, page_va[k] + 64'(8 * rng.below(512)), access_e'(rng.below(3)));
    req.priv_s = rng.percent(60);
    req.sum = rng.percent(50);
    req.mxr = rng.percent(30);
    req.hlvx = req.access == ACC_LOAD && rng.percent(20);
    return req;
  endfunction

  function void shuffle(ref int order[PAGES]);
    for (int i = PAGES - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_min = 1;
    env.axi.latency_max = 6;

    for (int pass = 0; pass < PASSES && !env.hung; pass++) begin
      tb_item mine[PAGES];
      int order[PAGES];
      longint start;
      string name = $sformatf("pass %0d", pass);

      // every pass starts cold
      void'(send(7, fence(vs, OP_HFENCE_GVMA, 1, 0, 0), "clean-up"));
      drain({name, " clean-up"});

      start = env.cycle + 4;
      foreach (page_va[k])
      mine[k] = send_at(0, fixed_request(k), $sformatf("%s core 0 page %0d", name, k), start);
      foreach (order[k]) order[k] = pass % 2 == 0 ? k : PAGES - 1 - k;
      if (pass >= 2) shuffle(order);
      for (int c = 1; c <= 2; c++) begin
        for (int j = 0; j < PAGES; j++)
        void'(send_at(
            c,
            other_request(
                order[j]
            ),
            $sformatf(
                "%s core %0d page %0d", name, c, order[j]
            ),
            start + longint'(rng.below(
                2 * c + 1))
        ));
        shuffle(order);
      end
      drain(name);

      foreach (mine[k]) begin
        core_resp_t seen = mine[k].resp;
        seen.id = '0;
        if (!mine[k].answered) continue;
        if (pass == 0) first_seen[k] = seen;
        else if (seen != first_seen[k])
          tb_log::error($sformatf(
                        "%s: core 0 page %0d answered %s, the first pass answered %s",
                        name,
                        k,
                        describe_response(
                            seen
                        ),
                        describe_response(
                            first_seen[k]
                        )
                        ));
      end
    end
  endtask
endclass

// an id is offered again in the cycle in which its response is accepted
class tb_meet_id_reuse_test extends tb_fence_base;
  localparam int DRIVEN = 4;
  localparam int HOT_PAGES = 6;
  localparam int COLD_PAGES = 64;
  localparam int MIN_REUSED = 200;

  int vs;
  int g;
  int host;
  longint unsigned hot_va[HOT_PAGES];
  longint unsigned cold_va[COLD_PAGES];
  longint unsigned host_va[HOT_PAGES];

  // requests of the driven cores, held until their handshake
  tb_item offered[DRIVEN];
  bit offered_reused[DRIVEN];
  tb_item taken[DRIVEN];
  longint taken_cycle[DRIVEN];
  int left[DRIVEN];

  int reuse_offers;
  int reuse_taken;
  int reuse_fence;
  bit stop;

  function new(tb_env test_env);
    super.new(test_env);
    reuse_offers = 0;
    reuse_taken = 0;
    reuse_fence = 0;
    stop = 1'b0;
  endfunction

  virtual function void build();
    vs   = guest_space(9, 8, PAGE_4K, g);
    host = host_space(8);
    foreach (hot_va[k]) begin
      hot_va[k] = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      check_address(hot_va[k], "a hot page");
      if (hot_va[k] != NO_ADDRESS) void'(dkt_dpi_cover(vs, hot_va[k], PAGE_4K, G_RWX));
      host_va[k] = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
      check_address(host_va[k], "a host page");
    end
    foreach (cold_va[k]) begin
      cold_va[k] = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      check_address(cold_va[k], "a cold page");
      if (cold_va[k] != NO_ADDRESS) void'(dkt_dpi_cover(vs, cold_va[k], PAGE_4K, G_RWX));
    end
  endfunction

  // mostly l1 hits, so responses come back two cycles after their requests
  function core_req_t next_request();
    int pick = rng.below(100);
    if (pick < 4) return fence(vs, OP_HFENCE_VVMA, 0, cold_va[rng.below(COLD_PAGES)], 0);
    if (pick < 5) return fence(host, OP_SFENCE_VMA, 0, host_va[rng.below(HOT_PAGES)], 1);
    if (pick < 15) return request(vs, cold_va[rng.below(COLD_PAGES)], ACC_LOAD);
    if (pick < 40) return request(host, host_va[rng.below(HOT_PAGES)], access_e'(rng.below(3)));
    return request(
        vs, hot_va[rng.below(HOT_PAGES)] + 64'(8 * rng.below(512)), access_e'(rng.below(3))
    );
  endfunction

  // the same steps as the env's handshake sampling, run after its response sampling
  function void enter(int c);
    tb_core_agent agent = env.cores[c];
    tb_item item = taken[c];
    item.accept_cycle = taken_cycle[c];
    item.version_low = env.sb.version_floor;
    item.stall_mark = env.stall_cycles;
    item.port_stall_mark = agent.port_stalls;
    if (agent.outstanding[item.req.id] != null)
      tb_log::error(
          $sformatf(
          "core %0d: id %0d taken while its earlier request is still outstanding", c, item.req.id));
    agent.outstanding[item.req.id] = item;
    env.sb.accept(item);
    env.accepted++;
    env.last_progress = env.cycle;
    taken[c] = null;
  endfunction

  function void offer(int c);
    tb_core_agent agent = env.cores[c];
    int free_ids[$];
    int id = -1;
    bit reused = 1'b0;

    // the id whose response the core accepts in this cycle comes first
    if (env.vif.core_resp_valid[c] && agent.resp_ready &&
        agent.outstanding[env.vif.core_resp[c].id] != null) begin
      id = int'(env.vif.core_resp[c].id);
      reused = 1'b1;
    end else begin
      foreach (agent.outstanding[i]) if (agent.outstanding[i] == null) free_ids.push_back(i);
      if (free_ids.size() > 0) id = free_ids[rng.below(free_ids.size())];
    end
    if (id < 0) return;

    offered[c] = new(next_request(), reused ? "reused id" : "request");
    offered[c].req.id = REQ_ID_W'(id);
    offered[c].core = c;
    offered_reused[c] = reused;
    if (reused) begin
      reuse_offers++;
      if (agent.outstanding[id].req.op != OP_TRANSLATE || offered[c].req.op != OP_TRANSLATE)
        reuse_fence++;
    end
    left[c]--;
  endfunction

  task drive_cores();
    while (!stop) begin
      @(posedge env.vif.clk);
      for (int c = 0; c < DRIVEN; c++) if (taken[c] != null) enter(c);

      // after the env has driven its own cores
      #(DRIVE_DELAY + 1);
      for (int c = 0; c < DRIVEN; c++) begin
        if (offered[c] == null && left[c] > 0 && !env.hung) offer(c);
        else offered_reused[c] = 1'b0;
        env.vif.core_req_valid[c] = offered[c] != null;
        env.vif.core_req[c] = offered[c] != null ? offered[c].req : '0;
      end

      #1;
      for (int c = 0; c < DRIVEN; c++)
      if (offered[c] != null && env.vif.core_req_ready[c]) begin
        if (offered_reused[c]) reuse_taken++;
        taken[c] = offered[c];
        taken_cycle[c] = env.cycle;
        offered[c] = null;
      end
    end
  endtask

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_min = 1;
    env.axi.latency_max = 8;

    // warm the hot pages
    for (int c = 0; c < DRIVEN; c++)
      foreach (hot_va[k]) begin
        void'(send(c, request(vs, hot_va[k], ACC_LOAD), "warm"));
        void'(send(c, request(host, host_va[k], ACC_LOAD), "warm"));
      end
    drain("warm-up");

    for (int c = 0; c < DRIVEN; c++) begin
      env.cores[c].ready_percent = 60 + 10 * c;
      left[c] = 1500;
    end
    fork
      drive_cores();
    join_none
    while (!env.hung) begin
      bit busy = 1'b0;
      for (int c = 0; c < DRIVEN; c++)
      if (left[c] > 0 || offered[c] != null || taken[c] != null) busy = 1'b1;
      if (!busy) break;
      @(posedge env.vif.clk);
    end
    @(posedge env.vif.clk);
    stop = 1'b1;
    drain("id reuse");

    tb_log::info($sformatf(
                 "%0d requests offered with the id of the response accepted in the same cycle, %0d of them taken in that cycle, %0d with a fence on either side",
                 reuse_offers,
                 reuse_taken,
                 reuse_fence
                 ));
    if (reuse_taken < MIN_REUSED)
      tb_log::error($sformatf(
                    "only %0d requests were taken in the cycle their id was freed, at least %0d wanted",
                    reuse_taken,
                    MIN_REUSED
                    ));
    if (reuse_fence == 0) tb_log::error("no fence met a reused id");
  endtask
endclass

// a translation handshaken after an address fence's response was accepted sees the fence
class tb_meet_address_answer_test extends tb_fence_base;
  localparam int FORMS = 5;
  localparam int HOLDS = 3;
  localparam int TAIL = 6;

  int vs;
  int g;
  int host;
  longint unsigned va[FORMS];
  int hold_cycles[HOLDS] = '{0, 3, 25};

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    vs   = guest_space(9, 9, PAGE_4K, g);
    host = host_space(9);
    foreach (va[f]) begin
      bit guest = f < 3;
      va[f] = dkt_dpi_map_random(guest ? vs : host, PAGE_4K, VS_RWX);
      check_address(va[f], "a fenced page");
      if (guest && va[f] != NO_ADDRESS) void'(dkt_dpi_cover(vs, va[f], PAGE_4K, G_RWX));
    end
  endfunction

  function core_req_t form_fence(int f);
    case (f)
      0: return fence(vs, OP_HFENCE_VVMA, 0, va[f], 0);
      1: return fence(vs, OP_HFENCE_VVMA, 0, va[f], 1);
      2: return fence(vs, OP_SFENCE_VMA, 0, va[f], 0);
      3: return fence(host, OP_SFENCE_VMA, 0, va[f], 0);
      default: return fence(host, OP_SFENCE_VMA, 0, va[f], 1);
    endcase
  endfunction

  task pass(int f, int hold);
    core_req_t fence_req = form_fence(f);
    int space = f < 3 ? vs : host;
    core_req_t lookup = request(space, va[f] + 64'h1f8, ACC_LOAD);
    tb_item fence_item;
    tb_item lookups[$];
    int version;
    int old_before = 0;
    int next_cycle = 0;
    bit own_sent = 1'b0;
    longint start;
    string name = $sformatf("%s, response held %0d cycles", fence_name(fence_req), hold);

    // every core holds the page in its l1, and the l2 holds it
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, "warm"));
    drain({name, " warm-up"});

    version = flip(leaf_addr(space, va[f]), PTE_WRITE);
    if (hold > 0) env.cores[0].ready_percent = 0;
    start = env.cycle + 4;
    fence_item = send_at(0, fence_req, name, start);

    // lookups from every other core in every cycle until past the answer, and one from the fencing core
    while (!env.hung && !(fence_item.answered && env.cycle > fence_item.answer_cycle + longint'(TAIL))) begin
      for (int c = 1; c < NUM_CORES; c++)
      if (env.cores[c].queue.size() == 0)
        lookups.push_back(send(c, lookup, $sformatf("%s lookup", name)));
      if (hold > 0 && fence_item.valid_cycle >= 0 && env.cycle >= fence_item.valid_cycle + longint'(hold))
        env.cores[0].ready_percent = 100;
      if (fence_item.answered && !own_sent) begin
        lookups.push_back(send(0, lookup, $sformatf("%s fencing core lookup", name)));
        own_sent = 1'b1;
      end
      @(posedge env.vif.clk);
    end
    drain(name);
    env.cores[0].ready_percent = 100;

    foreach (lookups[i]) begin
      tb_item item = lookups[i];
      if (item.accept_cycle == fence_item.answer_cycle + 1) next_cycle++;
      if (item.accept_cycle > fence_item.answer_cycle) begin
        if (!item.answered || is_old(item, version) || item.resp.status != RESP_OK)
          tb_log::error($sformatf(
                        "%s: core %0d lookup handshaken %0d cycles after the fence response was accepted saw %s",
                        name,
                        item.core,
                        item.accept_cycle - fence_item.answer_cycle,
                        item.answered ? describe_response(
                            item.resp
                        ) : "no answer"
                        ));
      end else if (is_old(item, version)) begin
        old_before++;
      end
    end
    tb_log::info($sformatf(
                 "%s: handshake in cycle %0d, response valid after %0d cycles and accepted after %0d, %0d old answers before, %0d lookups handshaken in the next cycle",
                 name,
                 fence_item.accept_cycle,
                 fence_item.valid_cycle - fence_item.accept_cycle,
                 fence_item.answer_cycle - fence_item.accept_cycle,
                 old_before,
                 next_cycle
                 ));
    if (hold > 0 && fence_item.answer_cycle - fence_item.valid_cycle < longint'(hold))
      tb_log::error($sformatf("%s: the fence response was not held", name));
    if (next_cycle == 0)
      tb_log::error(
          $sformatf(
          "%s: no lookup handshaken in the cycle after the fence response was accepted", name));
  endtask

  virtual task body();
    quiet_memory(4);
    for (int f = 0; f < FORMS; f++) for (int h = 0; h < HOLDS; h++) pass(f, hold_cycles[h]);
  endtask
endclass

// an axi error ends its walk with an access fault, unless a fence restarted the walk first
class tb_meet_error_restart_test extends tb_fence_base;
  localparam int SITES = 3;
  localparam int FORMS = 3;
  localparam int LATENCY = 30;

  int vs[SITES*FORMS];
  int g[SITES*FORMS];
  longint unsigned va[SITES*FORMS];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // a vm of its own for each pass, so every walk is cold
  virtual function void build();
    foreach (va[p]) va[p] = nested(9, 9, PAGE_4K, PAGE_4K, vs[p], g[p]);
  endfunction

  function longint unsigned site_addr(int p, int site);
    case (site)
      0: return leaf_addr(vs[p], va[p]);
      1: return g_leaf_addr(vs[p], g[p], va[p]);
      default: return dkt_dpi_pte_addr(vs[p], va[p], 2);
    endcase
  endfunction

  function core_req_t form_fence(int p, int form);
    case (form)
      0: return fence(vs[p], OP_HFENCE_VVMA, 1, 0, 0);
      1: return fence(vs[p], OP_HFENCE_VVMA, 0, va[p], 0);
      default: return fence(vs[p], OP_HFENCE_GVMA, 0, final_gpa(vs[p], va[p]) >> 2, 0);
    endcase
  endfunction

  function int site_reads(longint unsigned addr, longint first_cycle, longint last_cycle);
    int count = 0;
    foreach (env.read_addr[i])
    if (env.read_addr[i] == addr && env.read_cycle[i] >= first_cycle && env.read_cycle[i] <= last_cycle)
      count++;
    return count;
  endfunction

  // every request attached to the failing walk gets the fault, and the next request walks again
  task attached(int p, longint unsigned addr, string name);
    tb_item first[3];
    tb_item again;
    longint start = env.cycle + 4;
    quiet_memory(3);
    clear_reads();
    foreach (first[k]) begin
      first[k] = send_at(
          k + 1,
          request(
              vs[p], va[p] + 64'(8 * k), access_e'(k)
          ),
          $sformatf(
              "%s attached %0d", name, k
          ),
          start
      );
      first[k].expect_status(RESP_ACCESS_FAULT);
    end
    drain({name, " attached"});
    if (site_reads(addr, start, env.cycle) == 0)
      tb_log::error($sformatf("%s: the walks never read the failing entry", name));
    again = send(4, request(vs[p], va[p] + 64'h40, ACC_LOAD), {name, " next request"});
    again.expect_status(RESP_ACCESS_FAULT);
    drain({name, " next request"});
    require_walk(again, addr, {name, " next request"});
  endtask

  // the error beat arrives after a covering fence took effect, and the error is gone by then
  task restarted(int p, int form, longint unsigned addr, string name);
    tb_item walk;
    tb_item fence_item;
    longint read_cycle = -1;
    int reads;
    quiet_memory(LATENCY);
    clear_reads();
    walk = send(1, request(vs[p], va[p] + 64'h80, ACC_LOAD), {name, " walk"});
    walk.expect_status(RESP_OK);
    while (read_cycle < 0 && !walk.answered && !env.hung) begin
      @(posedge env.vif.clk);
      foreach (env.read_addr[i]) if (env.read_addr[i] == addr) read_cycle = env.read_cycle[i];
    end
    dkt_dpi_set_error(addr, 0);
    fence_item = send(2, form_fence(p, form), {name, " ", fence_name(form_fence(p, form))});
    drain({name, " restarted walk"});

    reads = site_reads(addr, walk.accept_cycle, walk.valid_cycle);
    tb_log::info($sformatf(
                 "%s: failing read in cycle %0d, fence handshake in cycle %0d, %0d reads of the entry, answer %s",
                 name,
                 read_cycle,
                 fence_item.accept_cycle,
                 reads,
                 describe_response(
                     walk.resp
                 )
                 ));
    if (read_cycle < 0) tb_log::error($sformatf("%s: the walk never read the failing entry", name));
    else if (fence_item.accept_cycle + 2 >= read_cycle + longint'(LATENCY))
      tb_log::error($sformatf("%s: the fence came after the error beat, nothing measured", name));
    if (reads < 2)
      tb_log::error(
          $sformatf(
          "%s: the entry was read %0d times, the restarted walk must read it again", name, reads));
  endtask

  virtual task body();
    env.log_reads = 1'b1;
    for (int site = 0; site < SITES; site++)
      for (int form = 0; form < FORMS && !env.hung; form++) begin
        int p = site * FORMS + form;
        longint unsigned addr = site_addr(p, site);
        string name = $sformatf(
            "%s entry, %s",
            site == 0 ? "vs leaf" : site == 1 ? "g leaf" : "vs level 2",
            fence_name(
                form_fence(p, form)
            )
        );
        if (addr == NO_ADDRESS) begin
          tb_log::error({"test setup: no entry for ", name});
          continue;
        end
        dkt_dpi_set_error(addr, 2 + form % 2);
        attached(p, addr, name);
        restarted(p, form, addr, name);
      end
  endtask
endclass

// no translation cached before a reset is used after it, and every walk after it is cold
class tb_meet_reset_empty_test extends tb_fence_base;
  localparam int SPACES = 3;
  localparam int ROUNDS = 3;
  localparam int COLD_PAGES = 24;

  int space[SPACES];
  int g[SPACES];
  bit guest[SPACES];
  longint unsigned va[SPACES];
  longint unsigned cold_va[SPACES][COLD_PAGES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // a 4K nested page, a 1G nested page and a host page, each in a space of its own
  virtual function void build();
    va[0] = nested(9, 9, PAGE_4K, PAGE_4K, space[0], g[0]);
    va[1] = nested(9, 9, PAGE_1G, PAGE_1G, space[1], g[1]);
    space[2] = host_space(8);
    g[2] = -1;
    va[2] = dkt_dpi_map_random(space[2], PAGE_4K, VS_RWX);
    check_address(va[2], "a host page");
    guest = '{1'b1, 1'b1, 1'b0};
    foreach (cold_va[s, k]) begin
      cold_va[s][k] = dkt_dpi_map_random(space[s], PAGE_4K, VS_RWX);
      check_address(cold_va[s][k], "a cold page");
      if (guest[s] && cold_va[s][k] != NO_ADDRESS)
        void'(dkt_dpi_cover(space[s], cold_va[s][k], PAGE_4K, G_RWX));
    end
  endfunction

  function core_req_t clean_up(int s);
    if (guest[s]) return fence(space[s], OP_HFENCE_GVMA, 1, 0, 0);
    return fence(space[s], OP_SFENCE_VMA, 1, 0, 0);
  endfunction

  task round(int r);
    int version[SPACES];
    string name = $sformatf("round %0d", r);

    // every core and array holds the three pages
    for (int c = 0; c < NUM_CORES; c++)
      foreach (va[s]) void'(send(c, request(space[s], va[s] + 64'(8 * c), ACC_LOAD), "warm"));
    drain({name, " warm-up"});

    // leaves change with no fence, so only an empty array explains the new answer
    foreach (va[s]) version[s] = flip(leaf_addr(space[s], va[s]), PTE_WRITE);

    // cold walks and an unrelated address fence in flight when reset is asserted
    env.axi.latency_min = 10;
    env.axi.latency_max = 40;
    for (int c = 0; c < NUM_CORES - 1; c++)
      for (int k = 0; k < 3; k++) begin
        int s = (c + k) % SPACES;
        void'(send(
            c, request(space[s], cold_va[s][(r*8+c+k)%COLD_PAGES] + 64'h10, ACC_LOAD), "cold walk"
        ));
      end
    void'(send(
        NUM_CORES - 1,
        fence(
            space[0], OP_HFENCE_VVMA, 0, cold_va[0][COLD_PAGES-1-r], 0
        ),
        "fence in flight"
    ));
    while (env.axi.outstanding < 6 && !env.hung) @(posedge env.vif.clk);
    repeat (rng.range(0, 5)) @(posedge env.vif.clk);
    tb_log::info($sformatf("%s: reset with %0d reads outstanding", name, env.axi.outstanding));
    env.assert_reset(rng.range(2, 7));
    foreach (env.cores[c]) begin
      env.cores[c].queue.delete();
      env.cores[c].current = null;
    end
    repeat (rng.range(1, 4)) @(posedge env.vif.clk);
    env.release_reset();
    env.wait_cycles(2);

    // one request at a time, each a cold walk of the model's length
    quiet_memory(3);
    foreach (va[s]) begin
      int refs;
      longint reads = env.axi.reads;
      tb_item item;
      core_req_t req = request(space[s], va[s] + 64'h100, ACC_LOAD);
      clear_reads();
      item = send((s * 3 + r) % NUM_CORES, req, $sformatf("%s page %0d after reset", name, s));
      item.expect_status(RESP_OK);
      drain(item.name);
      void'(model_response(req, dkt_dpi_version(), refs));
      require_walk(item, leaf_addr(space[s], va[s]), item.name);
      if (is_old(item, version[s]))
        tb_log::error($sformatf(
                      "%s: answered with the translation cached before the reset", item.name));
      if (env.axi.reads - reads != longint'(refs))
        tb_log::error($sformatf(
                      "%s: %0d memory reads, the model's cold walk makes %0d",
                      item.name,
                      env.axi.reads - reads,
                      refs
                      ));
    end

    // the changes are bound before the next round
    foreach (va[s]) void'(send(0, clean_up(s), "clean-up"));
    drain({name, " clean-up"});
  endtask

  virtual task body();
    env.log_reads = 1'b1;
    for (int r = 0; r < ROUNDS && !env.hung; r++) round(r);
  endtask
endclass

// context fences keep their two cycles while other cores overflow both context tables
class tb_meet_context_evict_test extends tb_fence_base;
  localparam int GUESTS = 72;
  localparam int HOSTS = 64;
  localparam int ROUNDS = 16;
  localparam int STREAM = 6;
  localparam int LOOKUPS = 12;

  int spaces[$];
  longint unsigned pages[$];
  int fenced;
  int fenced_g;
  longint unsigned fenced_va;
  int next_space[STREAM];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // more vmids and contexts than the tables hold, one page each
  virtual function void build();
    int g;
    for (int v = 0; v < GUESTS; v++) begin
      int vs = guest_space(8, 0, PAGE_4K, g);
      longint unsigned va = dkt_dpi_map_random(vs, PAGE_4K, G_RWX);
      check_address(va, "a guest page");
      spaces.push_back(vs);
      pages.push_back(va);
    end
    for (int h = 0; h < HOSTS; h++) begin
      int host = host_space(8);
      longint unsigned va = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
      check_address(va, "a host page");
      spaces.push_back(host);
      pages.push_back(va);
    end
    fenced_va = nested(9, 9, PAGE_4K, PAGE_4K, fenced, fenced_g);
  endfunction

  function core_req_t form_fence(int round);
    case (round % 4)
      0: return fence(fenced, OP_HFENCE_VVMA, 1, 0, 0);
      1: return fence(fenced, OP_HFENCE_VVMA, 1, 0, 1);
      2: return fence(fenced, OP_HFENCE_GVMA, 1, 0, 0);
      default: return fence(fenced, OP_SFENCE_VMA, 1, 0, 1);
    endcase
  endfunction

  function longint unsigned changed_leaf(int round);
    if (round % 4 == 2) return g_leaf_addr(fenced, fenced_g, fenced_va);
    return leaf_addr(fenced, fenced_va);
  endfunction

  // every request of the stream cores names a context that is not current in its slice
  function void feed();
    for (int c = 0; c < STREAM; c++)
    if (env.cores[c].queue.size() < 2) begin
      int s = next_space[c];
      next_space[c] = (next_space[c] + 1) % spaces.size();
      void'(send(c, request(spaces[s], pages[s] + 64'(8 * c), ACC_LOAD), "context stream"));
    end
  endfunction

  function longint epoch_steps();
    longint sum = 0;
    foreach (tb_probe::vs_steps[v]) sum += tb_probe::vs_steps[v] + tb_probe::g_steps[v];
    return sum;
  endfunction

  virtual task body();
    core_req_t lookup = request(fenced, fenced_va + 64'h48, ACC_LOAD);
    longint steps;
    int slowest = 0;
    quiet_memory(2);
    foreach (next_space[c]) next_space[c] = c * spaces.size() / STREAM;

    // every context once, so the tables are full before the first fence
    for (int k = 0; k < spaces.size(); k++)
      void'(send(k % STREAM, request(spaces[k], pages[k], ACC_LOAD), "fill"));
    drain("table fill");
    steps = epoch_steps();

    for (int round = 0; round < ROUNDS && !env.hung; round++) begin
      core_req_t fence_req = form_fence(round);
      string name = $sformatf("%s under context evictions", fence_name(fence_req));
      tb_item fence_item;
      tb_item lookups[$];
      int version;
      int figure;
      int last_old;
      bit seen_t1;
      bit seen_t2;
      longint start;

      void'(send(NUM_CORES - 2, lookup, "warm"));
      drain({name, " warm-up"});
      // the g leaf changes its memory type, so the w bit of the vs leaf alone decides w
      version = flip(changed_leaf(round), round % 4 == 2 ? 64'h1 << PTE_PBMT_LSB : PTE_WRITE);

      // the stream runs before, during and after the fence
      start = env.cycle + 40;
      fence_item = send_at(NUM_CORES - 1, fence_req, name, start);
      for (int i = 0; i < LOOKUPS; i++)
      lookups.push_back(send_at(
                        NUM_CORES - 2, lookup, $sformatf("%s lookup %0d", name, i), start - 3));
      while (!env.hung && !(fence_item.answered && env.cycle > start + 40)) begin
        feed();
        @(posedge env.vif.clk);
      end
      drain(name);

      figure = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
      if (figure > slowest) slowest = figure;
      tb_log::info($sformatf(
                   "%s: handshake in cycle %0d, last old answer at t%s%0d, lookups at t+1 %0d and t+2 %0d",
                   name,
                   fence_item.accept_cycle,
                   last_old < 0 ? "" : "+",
                   last_old,
                   seen_t1,
                   seen_t2
                   ));
      if (!seen_t2 || last_old < -3)
        tb_log::error(
            $sformatf(
            "%s: no lookup at t+2 or no old answer before the fence, take-effect not measured", name
            ));
      if (figure > 2)
        tb_log::error(
            $sformatf(
            "%s took effect %0d cycles after its handshake, at most 2 allowed", name, figure));
    end

    tb_log::info($sformatf(
                 "%0d contexts over %0d vmids, %0d vmid epoch steps after the tables filled, %0d fences",
                 spaces.size() + 1,
                 GUESTS + 2,
                 epoch_steps() - steps,
                 ROUNDS
                 ));
    tb_log::measure("meet_context_evict_take_effect", $sformatf("%0d", slowest));
    if (epoch_steps() - steps <= longint'(2 * ROUNDS))
      tb_log::error("cover: no vmid entry was evicted while the fences ran");
  endtask
endclass

// two g-stage tables under one vmid and two host tables under one asid, each with its own root,
// translate alike addresses apart
class tb_meet_vmid_roots_test extends tb_fence_base;
  localparam int ROOTS = 2;
  localparam int PAGES = 16;

  int g[ROOTS];
  int bare[ROOTS];
  int nested_space[ROOTS];
  int host[ROOTS];
  longint unsigned host_va[PAGES];
  longint unsigned gpa[PAGES];
  longint unsigned va[ROOTS][PAGES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int vmid = next_vmid;
    longint unsigned root_gpa[ROOTS];
    longint unsigned root_hpa[ROOTS];
    next_vmid++;
    foreach (host[k]) host[k] = dkt_dpi_space(SPACE_HOST, 9, -1, next_asid);
    next_asid++;
    foreach (g[k]) begin
      g[k] = dkt_dpi_space(SPACE_G, 9, -1, vmid);
      bare[k] = dkt_dpi_space(SPACE_VS, 0, g[k], 0);
      nested_space[k] = dkt_dpi_space(SPACE_VS, 9, g[k], next_asid);
      next_asid++;
      dkt_dpi_set_pool(nested_space[k], PAGE_4K);
    end

    // nested pages of each root
    foreach (va[k, n]) begin
      va[k][n] = dkt_dpi_map_random(nested_space[k], PAGE_4K, VS_RWX);
      check_address(va[k][n], "a nested page");
      if (va[k][n] != NO_ADDRESS) void'(dkt_dpi_cover(nested_space[k], va[k][n], PAGE_4K, G_RWX));
    end

    // the vs roots share a guest-physical page, which each g-stage root maps to its own host page
    root_gpa[0] = dkt_dpi_table_gpa(nested_space[0], va[0][0], 3) & ~64'hfff;
    root_gpa[1] = dkt_dpi_table_gpa(nested_space[1], va[1][0], 3) & ~64'hfff;
    root_hpa[0] = dkt_dpi_pte_addr(nested_space[0], va[0][0], 3) & ~64'hfff;
    root_hpa[1] = dkt_dpi_pte_addr(nested_space[1], va[1][0], 3) & ~64'hfff;
    if (root_gpa[0] != root_gpa[1] || root_hpa[0] == root_hpa[1])
      tb_log::error($sformatf(
                    "test setup: the vs roots do not share a guest-physical page (gpa %h %h, hpa %h %h)",
                    root_gpa[0],
                    root_gpa[1],
                    root_hpa[0],
                    root_hpa[1]
                    ));

    // one guest-physical page, two host pages
    foreach (gpa[n]) begin
      gpa[n] = dkt_dpi_map_random(g[0], PAGE_4K, G_RWX);
      check_address(gpa[n], "a g-stage page");
      if (gpa[n] == NO_ADDRESS) continue;
      if (dkt_dpi_map(g[1], gpa[n], 64'h7_0000_0000 + 64'(n) * 64'h1000, PAGE_4K, G_RWX) != 0)
        tb_log::error($sformatf("test setup: g-stage page %0d not mapped under the second root", n
                      ));
    end

    // host pages under one asid and two roots
    foreach (host_va[n]) begin
      host_va[n] = dkt_dpi_map_random(host[0], PAGE_4K, VS_RWX);
      check_address(host_va[n], "a host page");
      if (host_va[n] == NO_ADDRESS) continue;
      if (dkt_dpi_map(
              host[1], host_va[n], 64'h7_1000_0000 + 64'(n) * 64'h1000, PAGE_4K, VS_RWX
          ) != 0)
        tb_log::error($sformatf("test setup: host page %0d not mapped under the second root", n));
    end
  endfunction

  task pass(string name, bit warm_first);
    for (int n = 0; n < PAGES && !env.hung; n++) begin
      int first = rng.below(ROOTS);
      int second = ROOTS - 1 - first;
      if (gpa[n] != NO_ADDRESS) begin
        void'(send(0, request(bare[first], gpa[n] + 64'h8, ACC_LOAD), {name, " bare"}));
        if (warm_first) drain(name);
        void'(send(1, request(bare[second], gpa[n] + 64'h10, ACC_LOAD), {name, " bare"}));
      end
      if (host_va[n] != NO_ADDRESS) begin
        void'(send(4, request(host[first], host_va[n] + 64'h28, ACC_LOAD), {name, " host"}));
        if (warm_first) drain(name);
        void'(send(5, request(host[second], host_va[n] + 64'h30, ACC_LOAD), {name, " host"}));
      end
      void'(send(
          2, request(nested_space[first], va[first][n] + 64'h18, ACC_LOAD), {name, " nested"}
      ));
      if (warm_first) drain(name);
      void'(send(
          3, request(nested_space[second], va[second][n] + 64'h20, ACC_LOAD), {name, " nested"}
      ));
      drain(name);
    end
  endtask

  virtual task body();
    env.axi.latency_max = 6;
    pass("one root after the other", 1'b1);
    pass("both roots at once", 1'b0);
  endtask
endclass

// hfence.gvma and changes of the vs tables of its vmid
class tb_meet_gvma_vs_test extends tb_fence_base;
  localparam int ROUNDS = 4;
  localparam int FORMS = 3;
  localparam int LOOKUPS = 8;

  int vs;
  int g;
  longint unsigned va[ROUNDS][FORMS + 1];
  longint unsigned other[ROUNDS];
  longint unsigned unrelated_gpa;
  int pointer_new;
  int pointer_old;

  function new(tb_env test_env);
    super.new(test_env);
    pointer_new = 0;
    pointer_old = 0;
  endfunction

  function longint unsigned page();
    longint unsigned result = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(result, "a vs page");
    if (result != NO_ADDRESS) void'(dkt_dpi_cover(vs, result, PAGE_4K, G_RWX));
    return result;
  endfunction

  virtual function void build();
    longint unsigned spare;
    vs = guest_space(8, 8, PAGE_4K, g);
    foreach (va[r, f]) va[r][f] = page();
    foreach (other[r]) other[r] = page();
    spare = page();
    unrelated_gpa = spare == NO_ADDRESS ? NO_ADDRESS : final_gpa(vs, spare);
  endfunction

  function core_req_t gvma(int form);
    case (form)
      0: return fence(vs, OP_HFENCE_GVMA, 1, 0, 1);
      1: return fence(vs, OP_HFENCE_GVMA, 1, 0, 0);
      default: return fence(vs, OP_HFENCE_GVMA, 0, unrelated_gpa >> 2, 0);
    endcase
  endfunction

  // a vs leaf changes, and lookups of every core surround the fence
  task leaf_round(int r, int form);
    core_req_t fence_req = gvma(form);
    core_req_t lookup = request(vs, va[r][form] + 64'h40, ACC_LOAD);
    string name = $sformatf("round %0d vs leaf, %s", r, fence_name(fence_req));
    tb_item fence_item;
    tb_item lookups[$];
    int version;
    int figure;
    int last_old;
    bit seen_t1;
    bit seen_t2;
    longint start;

    for (int c = 1; c < NUM_CORES; c++) void'(send(c, lookup, "warm"));
    drain({name, " warm-up"});

    version = flip(leaf_addr(vs, va[r][form]), PTE_WRITE);
    start = env.cycle + 6;
    fence_item = send_at(0, fence_req, name, start);
    for (int c = 1; c < NUM_CORES; c++)
      for (int i = 0; i < LOOKUPS; i++)
        lookups.push_back(send_at(c, lookup, $sformatf("%s lookup %0d", name, i), start - 3));
    drain(name);

    figure = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
    tb_log::info($sformatf(
                 "%s: took effect at t+%0d, answered after %0d cycles",
                 name,
                 figure,
                 fence_item.answer_cycle - fence_item.accept_cycle
                 ));
    if (!seen_t2 || last_old < -3)
      tb_log::error($sformatf("%s: lookups did not surround the fence, not measured", name));
    if (figure > 2)
      tb_log::error($sformatf(
                    "%s: the vs leaf change was seen %0d cycles after the handshake, at most 2 allowed",
                    name,
                    figure
                    ));
  endtask

  // moves va onto the leaf table of other, with a leaf that maps other's page
  function bit repoint(int r);
    longint unsigned target = va[r][FORMS];
    longint unsigned pointer = dkt_dpi_pte_addr(vs, target, 1);
    longint unsigned other_pointer = dkt_dpi_pte_addr(vs, other[r], 1);
    longint unsigned other_leaf = dkt_dpi_pte_addr(vs, other[r], 0);
    longint unsigned slot = (other_leaf & ~64'hfff) | (((target >> 12) & 64'h1ff) << 3);
    if (pointer == NO_ADDRESS || other_pointer == NO_ADDRESS || other_leaf == NO_ADDRESS) return 0;
    if ((pointer & ~64'hfff) == (other_pointer & ~64'hfff) &&
        ((target >> 21) & 64'h1ff) == ((other[r] >> 21) & 64'h1ff))
      return 0;
    if (dkt_dpi_peek(slot) != 0) return 0;
    dkt_dpi_poke(slot, dkt_dpi_peek(other_leaf) ^ PTE_EXEC);
    dkt_dpi_poke(pointer, dkt_dpi_peek(other_pointer));
    return 1;
  endfunction

  // A vs pointer changes under hfence.gvma x0 with the vmid, which the model leaves free, so the
  // answers after the fence are counted and an hfence.vvma binds the change afterwards.
  task pointer_round(int r);
    core_req_t lookup = request(vs, va[r][FORMS] + 64'h48, ACC_LOAD);
    string name = $sformatf("round %0d vs pointer", r);
    tb_item fence_item;
    tb_item after[$];
    int version;

    for (int c = 1; c < NUM_CORES; c++) void'(send(c, lookup, "warm"));
    drain({name, " warm-up"});
    if (!repoint(r)) begin
      tb_log::error($sformatf("test setup: %s could not move the page to another table", name));
      return;
    end
    version = dkt_dpi_version();
    fence_item = send(0, gvma(1), name);
    wait_answered(fence_item);
    drain(name);
    for (int c = 1; c < NUM_CORES; c++) after.push_back(send(c, lookup, {name, " after"}));
    drain(name);
    foreach (after[i]) begin
      if (is_old(after[i], version)) pointer_old++;
      else pointer_new++;
    end
    void'(send(0, fence(vs, OP_HFENCE_VVMA, 1, 0, 1), {name, " hfence.vvma"}));
    drain(name);
  endtask

  virtual task body();
    quiet_memory(4);
    for (int r = 0; r < ROUNDS && !env.hung; r++) begin
      for (int form = 0; form < FORMS; form++) leaf_round(r, form);
      pointer_round(r);
    end
    tb_log::measure("gvma_vs_pointer_answers", $sformatf(
                    "%0d new, %0d old", pointer_new, pointer_old));
  endtask
endclass
