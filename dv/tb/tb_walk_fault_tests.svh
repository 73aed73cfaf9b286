class tb_walk_fault_base extends tb_fence_base;
  typedef struct {
    string name;
    int space;
    core_req_t first;
    core_req_t again;
    resp_status_e intent;
    bit refill;
  } walk_fault_t;

  walk_fault_t faults[$];
  int mode_pairs[8][2] = '{'{9, 9}, '{8, 8}, '{9, 8}, '{8, 9}, '{0, 9}, '{0, 8}, '{9, 0}, '{8, 0}};

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function string pair_name(int g_mode, int vs_mode);
    if (g_mode == 0) return mode_name(vs_mode, 1'b0);
    return {mode_name(vs_mode, 1'b0), " over ", mode_name(g_mode, 1'b1)};
  endfunction

  // a 4K page in a space of its own, so its first walk is cold
  function int fresh_page(int g_mode, int vs_mode, output longint unsigned va, output int g);
    int space;
    g = -1;
    if (g_mode == 0) begin
      space = host_space(vs_mode);
      va = dkt_dpi_map_random(space, PAGE_4K, VS_RWX);
      check_address(va, "a host page");
    end else begin
      va = nested(g_mode, vs_mode, PAGE_4K, PAGE_4K, space, g);
    end
    return space;
  endfunction

  // the model's reads of a walk with no walk cache, in walk order
  function void model_reads(core_req_t req, output longint unsigned order[$]);
    longint addr;
    int refs = dkt_dpi_walk_read(pack_request(req), dkt_dpi_version(), 0, addr);
    order.delete();
    for (int i = 0; i < refs; i++) begin
      void'(dkt_dpi_walk_read(pack_request(req), dkt_dpi_version(), i, addr));
      order.push_back(longint'(addr));
    end
  endfunction

  function string read_list(longint unsigned order[$]);
    string text = "";
    foreach (order[i]) text = {text, $sformatf(" %h", order[i])};
    return text;
  endfunction

  // one request alone, which must read exactly what the model's cold walk reads
  task walk_alone(int core, core_req_t req, resp_status_e intent, string name);
    tb_item item;
    longint unsigned order[$];
    longint unsigned seen[$];
    model_reads(req, order);
    clear_reads();
    item = send(core, req, name);
    item.expect_status(intent);
    drain(name);
    foreach (env.read_addr[i]) seen.push_back(env.read_addr[i]);
    if (seen != order)
      tb_log::error($sformatf(
                    "%s: %0d reads where the cold walk makes %0d\n  seen    %s\n  model   %s",
                    name,
                    seen.size(),
                    order.size(),
                    read_list(
                        seen
                    ),
                    read_list(
                        order
                    )
                    ));
  endtask

  virtual task body();
    env.log_reads = 1'b1;
    env.set_rates(100, 100);
    env.axi.latency_min = 1;
    env.axi.latency_max = 6;
    foreach (faults[i]) begin
      if (env.hung) break;
      walk_alone(i % NUM_CORES, faults[i].first, faults[i].intent, {faults[i].name, ", first walk"
                 });
      if (faults[i].refill) continue;
      walk_alone((i + 3) % NUM_CORES, faults[i].again, faults[i].intent, {
                 faults[i].name, ", next request"});
    end
  endtask
endclass

// a structural fault or an error response on each entry that a cold walk reads
class tb_walk_fault_reads_test extends tb_walk_fault_base;
  int positions;

  function new(tb_env test_env);
    super.new(test_env);
    positions = 0;
  endfunction

  function bit vs_entry(int space, longint unsigned va, longint unsigned addr, output int level);
    for (level = 0; level < 4; level++) if (dkt_dpi_pte_addr(space, va, level) == addr) return 1'b1;
    return 1'b0;
  endfunction

  function int first_read(longint unsigned order[$], longint unsigned addr);
    foreach (order[i]) if (order[i] == addr) return i;
    return -1;
  endfunction

  function longint unsigned corrupt(longint unsigned pte, int position);
    case (position % 4)
      0: return pte & ~PTE_VALID;
      1: return (pte | PTE_WRITE) & ~PTE_READ;
      2: return pte | (64'h1 << (54 + position % 7));
      default: return pte | (64'h3 << PTE_PBMT_LSB);
    endcase
  endfunction

  virtual function void build();
    foreach (mode_pairs[m])
    for (int error = 0; error < 2; error++) begin
      int distinct = 1;
      int reads = 0;
      for (int position = 0; position < distinct; position++) begin
        walk_fault_t f;
        longint unsigned va;
        longint unsigned order[$];
        longint unsigned entries[$];
        longint unsigned addr;
        int level;
        int g;
        f.space = fresh_page(mode_pairs[m][0], mode_pairs[m][1], va, g);
        if (va == NO_ADDRESS) break;
        f.first  = request(f.space, va + 64'h18, ACC_LOAD);
        f.again  = request(f.space, va + 64'h30, ACC_STORE);
        f.refill = 1'b0;

        // a repeated entry faults where it is first read
        model_reads(f.first, order);
        foreach (order[i]) if (first_read(order, order[i]) == i) entries.push_back(order[i]);
        distinct = entries.size();
        addr = entries[position];
        f.name = $sformatf(
            "%s, entry %0d of %0d (read %0d)",
            pair_name(
                mode_pairs[m][0], mode_pairs[m][1]
            ),
            position + 1,
            distinct,
            first_read(
                order, addr
            ) + 1
        );

        if (error != 0) begin
          dkt_dpi_set_error(addr,
                            position % 2 == 0 ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_DECERR));
          f.intent = RESP_ACCESS_FAULT;
          f.name   = {f.name, position % 2 == 0 ? ", slverr" : ", decerr"};
        end else begin
          bit vs_stage_entry = vs_entry(f.space, va, addr, level);
          dkt_dpi_poke(addr, corrupt(dkt_dpi_peek(addr), position));
          if (vs_stage_entry) begin
            f.intent = RESP_PAGE_FAULT;
            f.name   = {f.name, $sformatf(", vs level %0d entry", level)};
          end else begin
            f.intent = RESP_GUEST_PAGE_FAULT;
            f.name   = {f.name, ", g entry"};
          end
          f.name = {f.name, $sformatf(" %h malformed", addr)};
        end
        faults.push_back(f);
        reads = order.size();
      end
      if (error == 0)
        tb_log::info($sformatf(
                     "%s: %0d entries in a walk of %0d reads",
                     pair_name(
                         mode_pairs[m][0], mode_pairs[m][1]
                     ),
                     distinct,
                     reads
                     ));
    end
    positions = faults.size();
  endfunction

  virtual task body();
    tb_log::info($sformatf("%0d faulting entries", positions));
    super.body();
  endtask
endclass

// two faults in one walk, where the one earlier in walk order must be reported
class tb_walk_fault_order_test extends tb_walk_fault_base;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function void add_fault(string name, int space, core_req_t req, resp_status_e intent,
                          bit structural);
    walk_fault_t f;
    f.name = name;
    f.space = space;
    f.first = req;
    f.again = req;
    f.again.rs1 = req.rs1 ^ 64'h8;
    f.intent = intent;
    f.refill = !structural;
    faults.push_back(f);
  endfunction

  virtual function void build();
    for (int m = 0; m < 4; m++) begin
      int g_mode = mode_pairs[m][0];
      int vs_mode = mode_pairs[m][1];
      string pair = pair_name(g_mode, vs_mode);
      int vs;
      int g;
      longint unsigned va;
      longint unsigned gpa_bit = 64'h1 << ((g_mode == 8 ? 41 : 50) - 12 + PTE_PPN_LSB);
      core_req_t req;

      // vs permission ahead of the final g-stage translation
      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(vs, va), 0, PTE_WRITE);
      modify(g_leaf_addr(vs, g, va), 0, PTE_VALID);
      add_fault({pair, ", store to a read-only vs leaf over an invalid g leaf"}, vs, request(
                vs, va + 64'h10, ACC_STORE), RESP_PAGE_FAULT, 1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(vs, va), PTE_USER, 0);
      dkt_dpi_set_error(g_leaf_addr(vs, g, va), int'(AXI_RESP_SLVERR));
      add_fault({pair, ", s load of a u vs leaf over a g leaf that answers slverr"}, vs, request(
                vs, va + 64'h20, ACC_LOAD), RESP_PAGE_FAULT, 1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(vs, va), gpa_bit, PTE_WRITE);
      add_fault({pair, ", store to a read-only vs leaf whose gpa is beyond the x4 range"}, vs,
                request(vs, va + 64'h28, ACC_STORE), RESP_PAGE_FAULT, 1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      req = request(vs, va + 64'h30, ACC_LOAD);
      req.priv_s = 1'b0;
      modify(leaf_addr(vs, va), gpa_bit, 0);
      add_fault({pair, ", u load of an s vs leaf whose gpa is beyond the x4 range"}, vs, req,
                RESP_PAGE_FAULT, 1'b0);

      // vs permission ahead of g-stage permission
      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(vs, va), 0, PTE_DIRTY);
      modify(g_leaf_addr(vs, g, va), 0, PTE_DIRTY | PTE_WRITE);
      add_fault({pair, ", store to a vs leaf and a g leaf without d"}, vs, request(
                vs, va + 64'h38, ACC_STORE), RESP_PAGE_FAULT, 1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      req = request(vs, va + 64'h40, ACC_LOAD);
      req.hlvx = 1'b1;
      modify(leaf_addr(vs, va), 0, PTE_EXEC);
      modify(g_leaf_addr(vs, g, va), 0, PTE_EXEC);
      add_fault({pair, ", hlvx of a vs leaf and a g leaf without x"}, vs, req, RESP_PAGE_FAULT,
                1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      req = request(vs, va + 64'h48, ACC_EXEC);
      req.sum = 1'b1;
      modify(leaf_addr(vs, va), PTE_USER, 0);
      modify(g_leaf_addr(vs, g, va), 0, PTE_EXEC);
      add_fault({pair, ", s fetch with sum of a u vs leaf over a g leaf without x"}, vs, req,
                RESP_PAGE_FAULT, 1'b0);

      // g-stage fault on an implicit read ahead of vs leaf faults
      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 0)), PTE_EXEC, PTE_READ | PTE_WRITE);
      modify(leaf_addr(vs, va), 0, PTE_WRITE);
      add_fault({pair, ", store through an execute-only g leaf of the vs leaf table"}, vs, request(
                vs, va + 64'h50, ACC_STORE), RESP_GUEST_PAGE_FAULT, 1'b0);

      vs = fresh_page(g_mode, vs_mode, va, g);
      modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, vs_mode == 9 ? 3 : 2)), 0, PTE_USER);
      modify(dkt_dpi_pte_addr(vs, va, vs_mode == 9 ? 3 : 2), 0, PTE_VALID);
      add_fault({pair, ", invalid vs root entry behind a g leaf without u"}, vs, request(
                vs, va + 64'h58, ACC_LOAD), RESP_GUEST_PAGE_FAULT, 1'b1);

      // structural g fault of the final address ahead of g-stage permission
      vs = fresh_page(g_mode, vs_mode, va, g);
      dkt_dpi_set_error(dkt_dpi_pte_addr(g, final_gpa(vs, va), 1), int'(AXI_RESP_DECERR));
      modify(g_leaf_addr(vs, g, va), 0, PTE_READ | PTE_WRITE);
      add_fault({pair, ", load over a decerr g pointer and a g leaf without r"}, vs, request(
                vs, va + 64'h60, ACC_LOAD), RESP_ACCESS_FAULT, 1'b1);
    end
  endfunction
endclass

// A load and a store to one cold page whose VS leaf lacks W, outstanding together in each nested
// mode pair. The store must get the store page fault and the load the model's translation,
// whichever of them starts the walk. Merged misses may share a walk, so their reads are free.
class tb_walk_fault_merge_test extends tb_walk_fault_base;
  localparam int STORE_PAGE_FAULT = 15;
  localparam int FORMS = 10;
  localparam int SHORT_LEAD = 4;
  localparam int LONG_LEAD = 16;
  localparam int WALK_READS = 4;

  typedef struct {
    string name;
    core_req_t load;
    core_req_t store;
    int load_core;
    int store_core;
    bit store_first;
    bit together;
    int lead;
    int after_reads;
    longint unsigned after_read;
  } merge_t;

  merge_t merges[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function string form_name(int form);
    case (form)
      0: return "load and store back to back on one core";
      1: return "store and load back to back on one core";
      2: return "load and store from two cores in one cycle";
      3: return "store and load from two cores in one cycle";
      4: return "store, then a load on another core 4 cycles later";
      5: return "store, then a load on its core 16 cycles later";
      6: return "store, then a load on another core after 4 reads of the walk";
      7: return "load, then a store on another core 4 cycles later";
      8: return "store, then a load on another core once the walk reads the vs leaf";
      default: return "store, then a load on its core once the walk reads the vs leaf";
    endcase
  endfunction

  virtual function void build();
    for (int m = 0; m < 4; m++)
    for (int form = 0; form < FORMS; form++) begin
      merge_t c;
      longint unsigned va;
      int vs;
      int g;
      int core = (m * FORMS + form) % NUM_CORES;
      vs = fresh_page(mode_pairs[m][0], mode_pairs[m][1], va, g);
      if (va == NO_ADDRESS) continue;
      modify(leaf_addr(vs, va), 0, PTE_WRITE);

      c.name = {pair_name(mode_pairs[m][0], mode_pairs[m][1]), ", ", form_name(form)};
      c.load = request(vs, va + 64'h18 + 64'(form) * 64'h40, ACC_LOAD);
      c.store = request(vs, va + 64'h820 + 64'(form) * 64'h40, ACC_STORE);
      c.load_core = core;
      c.store_core = core;
      c.store_first = form != 0 && form != 2 && form != 7;
      c.together = form < 4;
      c.lead = 0;
      c.after_reads = 0;
      c.after_read = NO_ADDRESS;
      case (form)
        2: c.store_core = (core + 1) % NUM_CORES;
        3: c.load_core = (core + 1) % NUM_CORES;
        4: begin
          c.load_core = (core + 1) % NUM_CORES;
          c.lead = SHORT_LEAD;
        end
        5: c.lead = LONG_LEAD;
        6: begin
          c.load_core   = (core + 1) % NUM_CORES;
          c.after_reads = WALK_READS;
        end
        7: begin
          c.store_core = (core + 1) % NUM_CORES;
          c.lead = SHORT_LEAD;
        end
        8: begin
          c.load_core  = (core + 1) % NUM_CORES;
          c.after_read = leaf_addr(vs, va);
        end
        9: c.after_read = leaf_addr(vs, va);
        default: ;
      endcase
      merges.push_back(c);
    end
  endfunction

  function bit read_seen(longint unsigned addr);
    foreach (env.read_addr[i]) if (env.read_addr[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function tb_item send_load(int core, core_req_t req, string name);
    tb_item item = send(core, req, name);
    item.expect_status(RESP_OK);
    return item;
  endfunction

  function tb_item send_store(int core, core_req_t req, string name);
    tb_item item = send(core, req, name);
    item.expect_status(RESP_PAGE_FAULT);
    return item;
  endfunction

  function bit waiting(merge_t c, tb_item first);
    if (first.answered || env.hung) return 1'b0;
    if (env.read_addr.size() < c.after_reads) return 1'b1;
    return c.after_read != NO_ADDRESS && !read_seen(c.after_read);
  endfunction

  function void check_merge(merge_t c, tb_item load_item, tb_item store_item);
    tb_item first = c.store_first ? store_item : load_item;
    tb_item second = c.store_first ? load_item : store_item;
    bit same_core = c.load_core == c.store_core;
    if (!load_item.answered || !store_item.answered) return;
    tb_log::info($sformatf(
                 "%s: load taken in cycle %0d and answered in %0d, store taken in %0d and answered in %0d",
                 c.name,
                 load_item.accept_cycle,
                 load_item.answer_cycle,
                 store_item.accept_cycle,
                 store_item.answer_cycle
                 ));

    if (store_item.resp.status != RESP_PAGE_FAULT || int'(store_item.resp.cause) != STORE_PAGE_FAULT)
      tb_log::error($sformatf(
                    "%s: the store was answered %s cause %0d, where a store page fault (cause %0d) is expected",
                    c.name,
                    store_item.resp.status.name(),
                    store_item.resp.cause,
                    STORE_PAGE_FAULT
                    ));
    if (load_item.resp.status != RESP_OK)
      tb_log::error($sformatf(
                    "%s: the load was answered %s cause %0d, where its translation is expected",
                    c.name,
                    load_item.resp.status.name(),
                    load_item.resp.cause
                    ));

    // an idle slice takes a second translation in the next cycle
    if (c.together && second.accept_cycle != first.accept_cycle + longint'(same_core))
      tb_log::error($sformatf(
                    "%s: requests offered %s were taken in cycles %0d and %0d",
                    c.name,
                    same_core ? "back to back" : "in one cycle",
                    first.accept_cycle,
                    second.accept_cycle
                    ));
    if (second.accept_cycle > first.valid_cycle)
      tb_log::error($sformatf(
                    "test setup: %s: the second request was taken in cycle %0d, after the first was answered in cycle %0d",
                    c.name,
                    second.accept_cycle,
                    first.valid_cycle
                    ));
  endfunction

  task run_merge(merge_t c);
    tb_item load_item;
    tb_item store_item;
    tb_item first;
    core_req_t again;

    clear_reads();
    if (c.store_first) begin
      store_item = send_store(c.store_core, c.store, {c.name, ", store"});
      first = store_item;
    end else begin
      load_item = send_load(c.load_core, c.load, {c.name, ", load"});
      first = load_item;
    end

    // the second request joins the walk of the first
    if (!c.together) begin
      wait_accepted(first);
      while (waiting(c, first)) @(posedge env.vif.clk);
      if (c.after_read != NO_ADDRESS && !read_seen(c.after_read))
        tb_log::error($sformatf(
                      "test setup: %s: the walk was answered without reading the vs leaf", c.name));
      env.wait_cycles(c.lead);
    end
    if (c.store_first) load_item = send_load(c.load_core, c.load, {c.name, ", load"});
    else store_item = send_store(c.store_core, c.store, {c.name, ", store"});
    drain(c.name);
    check_merge(c, load_item, store_item);

    // whatever the merged walk filled, from other cores
    again = c.store;
    again.rs1 = c.store.rs1 ^ 64'h100;
    void'(send_store((c.store_core + 3) % NUM_CORES, again, {c.name, ", store again"}));
    drain({c.name, ", store again"});
    again = c.load;
    again.rs1 = c.load.rs1 ^ 64'h100;
    void'(send_load((c.load_core + 5) % NUM_CORES, again, {c.name, ", load again"}));
    drain({c.name, ", load again"});
  endtask

  virtual task body();
    env.log_reads = 1'b1;
    env.set_rates(100, 100);
    env.axi.latency_min = 1;
    env.axi.latency_max = 6;
    tb_log::info($sformatf("%0d merged pairs", merges.size()));
    foreach (merges[i]) begin
      if (env.hung) break;
      run_merge(merges[i]);
    end
  endtask
endclass
