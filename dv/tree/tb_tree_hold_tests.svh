// port times of one case, in cycles after the fetch's answer, -1 where nothing was seen
class tb_forced_walk_case;
  string name;
  int latency;
  longint store_read;
  longint store_data;
  longint store_answer;
  longint load_taken;
  longint load_answer;
  longint again;
  longint fence_taken;
  longint fence_answer;
  int root_fences;
  int hold_rises;

  function new(string label, int memory);
    name = label;
    latency = memory;
    store_read = -1;
    store_data = -1;
    store_answer = -1;
    load_taken = -1;
    load_answer = -1;
    again = -1;
    fence_taken = -1;
    fence_answer = -1;
    root_fences = 0;
    hold_rises = 0;
  endfunction

  function string at(longint cycle);
    return cycle < 0 ? "none" : $sformatf("c+%0d", cycle);
  endfunction

  function string timeline();
    return $sformatf(
        "memory %0d, store leaf read %s, data %s, store answered %s, load handshaken %s (%s after the leaf read), leaf read again %s, fence handshaken %s, answered %s, load answered %s, %0d root fences, %0d hold rises",
        latency,
        at(
            store_read
        ),
        at(
            store_data
        ),
        at(
            store_answer
        ),
        at(
            load_taken
        ),
        store_read < 0 || load_taken < 0 ? "none" : $sformatf(
            "%0d", load_taken - store_read
        ),
        at(
            again
        ),
        at(
            fence_taken
        ),
        at(
            fence_answer
        ),
        at(
            load_answer
        ),
        root_fences,
        hold_rises
    );
  endfunction
endclass

// A store ends its walk at a VS leaf that denies it while a load makes a forced walk for its
// G-stage fault. One hfence.vvma of the page then meets the load, and with that one fence the
// leaf instance must not raise the restart hold.
class tb_hold_forced_walk_test extends tb_tree_test;
  localparam int CHILD = 2;
  localparam int FETCH_CORE = 0;
  localparam int STORE_CORE = 1;
  localparam int LOAD_CORE = 2;
  localparam int FENCE_CORE = 3;
  localparam int ROOT_CORE = 3;
  localparam int PAGES = 16;

  // the filed case, in cycles after the fetch's answer
  localparam int CASE_LATENCY = 22;
  localparam int CASE_STORE = 4;
  localparam int CASE_LOAD = 38;
  localparam int CASE_FENCE = 85;

  localparam int LATENCY_LOW = 20;
  localparam int LATENCY_HIGH = 49;
  localparam int OFFSET_HIGH = 35;
  localparam int COLD_READS = 24;
  localparam int OWN_WALK_LOAD = 80;

  // a root fence with no other fence waiting for its fence unit
  localparam int ADMISSION_WAIT = 9;

  // the hold may fall a few cycles after the load is answered
  localparam int ROOT_TAIL = 8;

  localparam longint unsigned VS_LEAF = PTE_READ | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned G_LEAF = PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY;

  int cases;
  int vs;
  int g;
  int other_space;
  longint unsigned case_pages[$];
  int next_page;
  int leaf_delay;

  tb_forced_walk_case cases_run[$];
  int state_cases;
  int hold_cases;
  int root_fences;
  longint root_wait_max;

  // reads and data beats of the leaf instance in the running case
  longint read_cycle[$];
  longint unsigned read_address[$];
  int read_id[$];
  longint data_cycle[$];
  int data_id[$];

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    cases = 59;
    next_page = 0;
    leaf_delay = 0;
    state_cases = 0;
    hold_cases = 0;
    root_fences = 0;
    root_wait_max = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("cases=%d", cases));
  endfunction

  virtual function void build();
    build_world(1, 1, 0, 4);
    other_space = guest_spaces[0];
    vs = guest_space(9, 9, PAGE_4K, g);
    g_of[vs] = g;
    for (int p = 0; p < 4 * PAGES && case_pages.size() < PAGES; p++) begin
      longint unsigned va = dkt_dpi_map_random(vs, PAGE_4K, VS_LEAF);
      check_address(va, "a case page");
      if (va == NO_ADDRESS) break;
      if (dkt_dpi_cover(vs, va, PAGE_4K, G_LEAF) < 0) continue;
      if (outcomes_hold(va)) case_pages.push_back(va);
    end
    if (case_pages.size() < PAGES)
      tb_log::error($sformatf("test setup: %0d of %0d case pages mapped", case_pages.size(), PAGES
                    ));
  endfunction

  // a fetch translates, a store fails the vs stage, a load fails the g stage at its final page
  function bit outcomes_hold(longint unsigned va);
    core_resp_t fetch;
    core_resp_t store;
    core_resp_t load;
    int fetch_reads;
    int refs;
    fetch = model_response(request(vs, va, ACC_EXEC), dkt_dpi_version(), fetch_reads);
    store = model_response(request(vs, va, ACC_STORE), dkt_dpi_version(), refs);
    load  = model_response(request(vs, va, ACC_LOAD), dkt_dpi_version(), refs);
    if (fetch.status == RESP_OK && fetch_reads == COLD_READS && store.status == RESP_PAGE_FAULT &&
        store.cause == 5'd15 && load.status == RESP_GUEST_PAGE_FAULT && load.cause == 5'd21 &&
        load.gpa == final_gpa(
            vs, va
        ) && !load.implicit_access)
      return 1'b1;
    tb_log::error($sformatf(
                  "test setup: page %h gives fetch %s, store %s, load %s in the model",
                  va,
                  describe_response(
                      fetch
                  ),
                  describe_response(
                      store
                  ),
                  describe_response(
                      load
                  )
                  ));
    return 1'b0;
  endfunction

  function void clear_memory_log();
    read_cycle.delete();
    read_address.delete();
    read_id.delete();
    data_cycle.delete();
    data_id.delete();
  endfunction

  // the same instant of the cycle as the env's own sample, when every port is settled
  task step();
    virtual tb_dut_if vif = tree.envs[CHILD].vif;
    @(posedge vif.clk);
    #(SAMPLE_DELAY + 1);
    if (!vif.rst_n) return;
    if (vif.axi_ar_valid && vif.axi_ar_ready) begin
      read_cycle.push_back(tree.cycle);
      read_address.push_back(longint'(vif.axi_ar.addr));
      read_id.push_back(int'(vif.axi_ar.id));
    end
    if (vif.axi_r_valid && vif.axi_r_ready) begin
      data_cycle.push_back(tree.cycle);
      data_id.push_back(int'(vif.axi_r.id));
    end
  endtask

  function int reads_between(longint first, longint last);
    int count = 0;
    foreach (read_cycle[r]) if (read_cycle[r] >= first && read_cycle[r] <= last) count++;
    return count;
  endfunction

  // index of the first read of the address handshaken after the cycle, or -1
  function int read_after(longint unsigned address, longint after);
    foreach (read_cycle[r]) if (read_cycle[r] > after && read_address[r] == address) return r;
    return -1;
  endfunction

  function longint data_of(int read);
    if (read < 0) return -1;
    foreach (data_cycle[d])
    if (data_cycle[d] > read_cycle[read] && data_id[d] == read_id[read]) return data_cycle[d];
    return -1;
  endfunction

  function tb_tree_fence offer(int node, int core, core_req_t req, string name, longint when);
    tb_tree_fence made = tree.fence(node, core, req, name);
    made.item.not_before = when;
    return made;
  endfunction

  // The root's fences go one at a time, each offered after the one before is answered, so that
  // only one fence is in flight in the tree at any time.
  function void check_root(string name, tb_tree_fence root[$]);
    foreach (root[f]) begin
      longint waited;
      if (root[f].item.accept_cycle < 0) begin
        tb_log::error($sformatf(
                      "%s: root core %0d fence offered in cycle %0d never taken",
                      name,
                      ROOT_CORE,
                      root[f].item.not_before
                      ));
        continue;
      end
      waited = root[f].item.accept_cycle - root[f].item.not_before;
      if (waited > root_wait_max) root_wait_max = waited;
      if (waited > longint'(ADMISSION_WAIT))
        tb_log::error($sformatf(
                      "%s: root core %0d fence offered in cycle %0d taken in cycle %0d, %0d cycles later with no other fence waiting, at most %0d",
                      name,
                      ROOT_CORE,
                      root[f].item.not_before,
                      root[f].item.accept_cycle,
                      waited,
                      ADMISSION_WAIT
                      ));
    end
  endfunction

  // hold rises that the leaf instance sent up since the case began
  function int check_hold(string name, longint start, tb_item load);
    int link = link_above(CHILD);
    int rises = 0;
    foreach (tree.protocol.hold_cycle[link][1][h]) begin
      longint when = tree.protocol.hold_cycle[link][1][h];
      int fences;
      if (when < start || !tree.protocol.hold_value[link][1][h]) continue;
      rises++;
      fences = tree.covering_fences(CHILD, load.req, start, when);
      if (fences <= 1)
        tb_log::error($sformatf(
                      "%s: instance %0d raised the restart hold on link %0d in cycle %0d with %0d covering fences taken in the case",
                      name,
                      CHILD,
                      link,
                      when,
                      fences
                      ));
    end
    return rises;
  endfunction

  function void check_answers(string name, tb_item fetch, tb_item store, tb_item load,
                              longint unsigned va);
    longint unsigned gpa = final_gpa(vs, va);
    if (fetch.answered && fetch.resp.status != RESP_OK)
      tb_log::error($sformatf("%s: fetch answered %s", name, describe_response(fetch.resp)));
    if (store.answered && (store.resp.status != RESP_PAGE_FAULT || store.resp.cause != 5'd15))
      tb_log::error($sformatf(
                    "%s: store answered %s, a page fault (cause 15) expected",
                    name,
                    describe_response(
                        store.resp
                    )
                    ));
    if (load.answered && (load.resp.status != RESP_GUEST_PAGE_FAULT || load.resp.cause != 5'd21 ||
                          load.resp.gpa != gpa))
      tb_log::error($sformatf(
                    "%s: load answered %s, a guest-page fault (cause 21) with gpa %h expected",
                    name,
                    describe_response(
                        load.resp
                    ),
                    gpa
                    ));
    if (!fetch.answered || !store.answered || !load.answered)
      tb_log::error($sformatf("%s: a request of the case was not answered", name));
  endfunction

  // Load and fence times count from the fetch's answer. A fence time below zero places the fence
  // half a memory latency after the load's page is read again, or at once when the load is
  // answered without that read.
  task run_case(string name, int latency, int load_at, int fence_at,
                output tb_forced_walk_case made);
    longint unsigned va = case_pages[next_page%case_pages.size()];
    longint unsigned leaf = leaf_addr(vs, va);
    longint start;
    longint c;
    longint limit;
    longint store_data = -1;
    int store_read = -1;
    int again = -1;
    int rises;
    tb_item fetch;
    tb_item store;
    tb_item load;
    tb_tree_fence fence = null;
    tb_tree_fence root[$];
    bit root_open = 1'b0;

    made = new(name, latency);
    next_page++;

    // every array of the vm cold
    void'(tree.fence(
        CHILD,
        FENCE_CORE,
        fence_request(
            4 * GROUP_HFENCE_GVMA + 1, vs, va, 1'b0
        ),
        {
          "clean-up before ", name
        }
    ));
    drain_tree({"clean-up before ", name});
    tree.set_memory(latency, latency);
    clear_memory_log();
    start = tree.cycle;
    limit = start + 4 * env.response_bound();

    fetch = tree.send(CHILD, FETCH_CORE, request(vs, va, ACC_EXEC), {"fetch of ", name});
    fetch.expect_status(RESP_OK);
    while (fetch.valid_cycle < 0 && !tree.hung() && tree.cycle < limit) step();
    if (fetch.valid_cycle < 0) begin
      tb_log::error($sformatf("%s: fetch not answered", name));
      return;
    end
    c = fetch.valid_cycle;

    store = tree.send(CHILD, STORE_CORE, request(vs, va, ACC_STORE), {"store of ", name});
    store.not_before = c + longint'(CASE_STORE);
    store.expect_status(RESP_PAGE_FAULT);
    load = tree.send(CHILD, LOAD_CORE, request(vs, va, ACC_LOAD), {"load of ", name});
    load.not_before = c + longint'(load_at);
    load.expect_status(RESP_GUEST_PAGE_FAULT);
    if (fence_at >= 0)
      fence = offer(
          CHILD,
          FENCE_CORE,
          fence_request(
              4 * GROUP_HFENCE_VVMA + 3, vs, va, 1'b0
          ),
          {
            "fence of ", name
          },
          c + longint'(fence_at)
      );

    while (!tree.hung() && tree.cycle < limit) begin
      step();
      if (store_read < 0 && store.accept_cycle >= 0)
        store_read = read_after(leaf, store.accept_cycle);
      if (store_data < 0) store_data = data_of(store_read);
      if (again < 0 && store.valid_cycle >= 0 && load.valid_cycle < 0)
        again = read_after(leaf, store.valid_cycle);

      if (fence == null && store.valid_cycle >= 0) begin
        longint when = -1;
        if (again >= 0) when = read_cycle[again] + longint'(latency) / 2;
        else if (load.valid_cycle >= 0 || tree.cycle > store.valid_cycle + 2 * longint'(latency) + 40)
          when = tree.cycle + 2;
        if (when >= 0)
          fence = offer(
              CHILD,
              FENCE_CORE,
              fence_request(
                  4 * GROUP_HFENCE_VVMA + 3, vs, va, 1'b0
              ),
              {
                "fence of ", name
              },
              when
          );
      end

      // another vm's fences on the root, from the answer of the case's fence
      if (fence != null && fence.answered) root_open = 1'b1;
      if (root_open && (root.size() == 0 || root[$].answered && (load.valid_cycle < 0 ||
                                                                 tree.cycle < load.valid_cycle + longint'(ROOT_TAIL))))
      begin
        root.push_back(offer(
                       ROOT_INSTANCE,
                       ROOT_CORE,
                       fence_request(
                           4 * GROUP_HFENCE_VVMA, other_space, random_page(other_space), 1'b0
                       ),
                       $sformatf(
                           "root fence %0d during %s", root.size(), name
                       ),
                       tree.cycle + 2
                       ));
        root_fences++;
      end
      if (root.size() != 0 && root[$].answered && load.valid_cycle >= 0 &&
          tree.cycle >= load.valid_cycle + longint'(ROOT_TAIL) && store.answered)
        break;
    end
    if (tree.cycle >= limit)
      tb_log::error($sformatf("%s: case not finished %0d cycles after it began", name, limit - start
                    ));
    drain_tree(name);

    rises = check_hold(name, start, load);
    check_root(name, root);
    check_answers(name, fetch, store, load, va);
    if (reads_between(fetch.accept_cycle, c) != COLD_READS)
      tb_log::error($sformatf(
                    "%s: the fetch read memory %0d times after the clean-up fence, a cold walk reads %0d",
                    name,
                    reads_between(
                        fetch.accept_cycle, c
                    ),
                    COLD_READS
                    ));
    if (store_read >= 0) leaf_delay = int'(read_cycle[store_read] - c);

    made.store_read = store_read < 0 ? -1 : read_cycle[store_read] - c;
    made.store_data = store_data < 0 ? -1 : store_data - c;
    made.store_answer = store.valid_cycle < 0 ? -1 : store.valid_cycle - c;
    made.load_taken = load.accept_cycle < 0 ? -1 : load.accept_cycle - c;
    made.load_answer = load.valid_cycle < 0 ? -1 : load.valid_cycle - c;
    made.again = again < 0 ? -1 : read_cycle[again] - c;
    made.fence_taken = fence == null || fence.item.accept_cycle < 0 ? -1 : fence.item.accept_cycle - c;
    made.fence_answer = fence == null || fence.item.valid_cycle < 0 ? -1 : fence.item.valid_cycle - c;
    made.root_fences = root.size();
    made.hold_rises = rises;
    cases_run.push_back(made);
    if (rises != 0) hold_cases++;
    tb_log::info($sformatf("%s: fetch answered in cycle c = %0d, %s", name, c, made.timeline()));
  endtask

  // A load's own forced walk reads the leaf a fixed time after its handshake, which loads
  // handshaken after the store's answer show. The most common of those times is taken.
  function int own_walk_delay();
    int seen[int];
    int best = -1;
    foreach (cases_run[k]) begin
      tb_forced_walk_case one = cases_run[k];
      int delay;
      if (one.load_taken <= one.store_answer || one.store_answer < 0 || one.again < 0) continue;
      delay = int'(one.again - one.load_taken);
      if (!seen.exists(delay)) seen[delay] = 0;
      seen[delay]++;
      if (best < 0 || seen[delay] > seen[best]) best = delay;
    end
    return best;
  endfunction

  // The load reached the state when it was handshaken before the store's answer, its forced walk
  // read the leaf before the fence took effect, and it was still open when the fence did.
  function bit reached(tb_forced_walk_case one);
    longint effect = one.fence_taken + 2;
    if (one.fence_taken < 0 || one.again < 0 || one.store_answer < 0) return 1'b0;
    return one.load_taken < one.store_answer && one.again <= effect && one.load_answer > effect;
  endfunction

  // a sweep point not drawn before
  function void draw(ref bit drawn[int], output int latency, output int offset);
    for (int attempt = 0; attempt < 64; attempt++) begin
      latency = rng.range(LATENCY_LOW, LATENCY_HIGH);
      offset  = rng.range(0, OFFSET_HIGH);
      if (!drawn.exists(latency * 100 + offset)) break;
    end
    drawn[latency*100+offset] = 1'b1;
  endfunction

  virtual task body();
    tb_forced_walk_case filed;
    tb_forced_walk_case one;
    bit drawn[int];
    int own_delay;
    int off_delay_cases = 0;
    string listed = "";
    tree.set_rates(100, 100);

    run_case("filed case", CASE_LATENCY, CASE_LOAD, CASE_FENCE, filed);

    // a load handshaken well after the store's answer walks on its own
    run_case("own walk", CASE_LATENCY, leaf_delay + OWN_WALK_LOAD, -1, one);

    for (int k = 0; k < cases && !tree.hung(); k++) begin
      int latency;
      int offset;
      draw(drawn, latency, offset);
      run_case($sformatf("case %0d (memory %0d, load %0d after the leaf read)", k, latency, offset),
               latency, leaf_delay + offset, -1, one);
    end

    own_delay = own_walk_delay();
    tb_log::info(
        $sformatf(
        "own forced walk of a load reads the leaf %0d cycles after its handshake", own_delay));
    if (own_delay < 0) tb_log::error("cover: no load walked on its own to time its read");
    foreach (cases_run[k]) begin
      if (reached(cases_run[k])) begin
        state_cases++;
        listed = {listed, listed == "" ? "" : ", ", cases_run[k].name};
      end
      if (cases_run[k].again >= 0 &&
          cases_run[k].again - cases_run[k].load_taken != longint'(own_delay))
        off_delay_cases++;
    end
    tb_log::info({"forced walk met by the fence in: ", listed});
    if (!reached(filed))
      tb_log::error("cover: the filed case did not reach a forced walk met by the fence");

    tb_log::measure("hold_forced_walk_cases", $sformatf("%0d", cases_run.size()));
    tb_log::measure("hold_forced_walk_state_cases", $sformatf("%0d", state_cases));
    tb_log::measure("hold_forced_walk_leaf_read_off_own_time", $sformatf("%0d", off_delay_cases));
    tb_log::measure("hold_forced_walk_hold_cases", $sformatf("%0d", hold_cases));
    tb_log::measure("hold_forced_walk_root_fences", $sformatf("%0d", root_fences));
    tb_log::measure("hold_forced_walk_root_wait_max", $sformatf("%0d", root_wait_max));
  endtask
endclass
