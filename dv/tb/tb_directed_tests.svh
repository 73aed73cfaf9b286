class tb_case_list extends tb_test;
  core_req_t cases[$];
  string names[$];
  resp_status_e intents[$];
  bit has_intent[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // without an intent the outcome is left to the model alone
  function void add(string name, core_req_t req, resp_status_e intent, bit checked = 1'b1);
    cases.push_back(req);
    names.push_back(name);
    intents.push_back(intent);
    has_intent.push_back(checked);
  endfunction

  function void add_accesses(string name, core_req_t req, resp_status_e intent);
    access_e primary = req.access;
    add(name, req, intent);
    for (int a = 0; a < 3; a++)
    if (access_e'(a) != primary) begin
      core_req_t other = req;
      other.access = access_e'(a);
      add({name, " (", other.access.name(), ")"}, other, RESP_OK, 1'b0);
    end
  endfunction

  function tb_item send_case(int core, int index);
    tb_item item = send(core, cases[index], names[index]);
    if (has_intent[index]) item.expect_status(intents[index]);
    return item;
  endfunction

  function void check_address(longint unsigned va, string what);
    if (va == NO_ADDRESS) tb_log::error({"test setup: no free address for ", what});
  endfunction

  // a vs leaf of vs_size over a g leaf of g_size
  function longint unsigned nested(int g_mode, int vs_mode, int vs_size, int g_size, output int vs,
                                   output int g);
    longint unsigned va;
    vs = guest_space(g_mode, vs_mode, PAGE_4K, g);
    if (vs_mode == 0) begin
      va = dkt_dpi_map_random(vs, g_size, G_RWX);
    end else begin
      va = dkt_dpi_map_random(vs, vs_size, VS_RWX);
      if (g_mode != 0 && va != NO_ADDRESS && dkt_dpi_cover(vs, va, g_size, G_RWX) < 0)
        va = NO_ADDRESS;
    end
    check_address(va, "a nested mapping");
    return va;
  endfunction
endclass

// hand-worked translations of the reference model, run before it checks the design
class tb_model_test extends tb_test;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual task body();
    int failures = dkt_model_self_test();
    if (failures != 0) tb_log::error($sformatf("model self-test: %0d failures", failures));
  endtask
endclass

class tb_smoke_test extends tb_case_list;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int modes[3] = '{0, 8, 9};
    int g;
    longint unsigned va;

    foreach (modes[m]) begin
      int host = host_space(modes[m]);
      va = modes[m] == 0 ? 64'h0000_0012_3456_7000 : dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
      check_address(va, "smoke");
      add($sformatf("v=0 %s", mode_name(modes[m], 0)), request(host, va + 64'h5a8, ACC_LOAD),
          RESP_OK);
    end

    foreach (modes[gm])
    foreach (modes[vm]) begin
      int vs = guest_space(modes[gm], modes[vm], PAGE_4K, g);
      if (modes[gm] == 0 && modes[vm] == 0) begin
        va = 64'h0000_00ab_cdef_1000;
      end else if (modes[vm] == 0) begin
        va = dkt_dpi_map_random(vs, PAGE_4K, G_RWX);
      end else begin
        va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
        if (va != NO_ADDRESS) void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
      end
      check_address(va, "smoke");
      add($sformatf("v=1 %s over %s", mode_name(modes[vm], 0), mode_name(modes[gm], 1)), request(
          vs, va + 64'h5a8, ACC_LOAD), RESP_OK);
    end
  endfunction

  virtual task body();
    foreach (cases[i]) begin
      void'(send_case(0, i));
      drain(names[i]);
    end
  endtask
endclass

class tb_modes_test extends tb_case_list;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function longint unsigned random_attr(bit g_stage);
    longint unsigned pbmt = longint'(rng.below(3)) << PTE_PBMT_LSB;
    return (g_stage ? G_RWX : VS_RWX) | pbmt;
  endfunction

  function longint unsigned page_within(longint unsigned base, int size);
    longint unsigned pages = size == PAGE_4K ? 1 : 64'h1 << (size == PAGE_64K ? 4 : 9 * (size - 1));
    return base + ((longint'(rng.next()) % pages) << 12) + longint'(rng.below(512) * 8);
  endfunction

  function void add_target(int space, longint unsigned va, string name);
    add({name, " load"}, request(space, va, ACC_LOAD), RESP_OK);
    add({name, " store"}, request(space, va, ACC_STORE), RESP_OK);
    add({name, " fetch"}, request(space, va, ACC_EXEC), RESP_OK);
  endfunction

  virtual function void build();
    int modes[3] = '{0, 8, 9};
    int g;
    longint unsigned va;

    // v=0
    foreach (modes[m]) begin
      int host = host_space(modes[m]);
      if (modes[m] == 0) begin
        add_target(host, 64'h0000_0000_0000_1008, "v=0 bare low");
        add_target(host, 64'h00ff_ffff_ffff_fff8, "v=0 bare top");
        continue;
      end
      for (int size = PAGE_4K; size <= (modes[m] == 9 ? PAGE_512G : PAGE_1G); size++) begin
        va = dkt_dpi_map_random(host, size, random_attr(0));
        check_address(va, "v=0 leaf");
        add_target(host, page_within(va, size), $sformatf(
                   "v=0 %s %s leaf", mode_name(modes[m], 0), size_name(size)));
      end
    end

    // v=1, every vs size over every g size
    foreach (modes[gm])
    foreach (modes[vm]) begin
      int g_top = modes[gm] == 0 ? -1 : (modes[gm] == 9 ? PAGE_512G : PAGE_1G);
      int vs_top = modes[vm] == 0 ? -1 : (modes[vm] == 9 ? PAGE_512G : PAGE_1G);
      int vs = guest_space(modes[gm], modes[vm], rng.range(PAGE_4K, g_top < 0 ? 0 : g_top), g);
      string combo = $sformatf("v=1 %s over %s", mode_name(modes[vm], 0), mode_name(modes[gm], 1));
      if (g_top < 0 && vs_top < 0) begin
        add_target(vs, 64'h0000_0000_0040_2000, {combo, " low"});
        add_target(vs, 64'h00ff_ffff_ffff_f000, {combo, " top"});
        continue;
      end
      for (int vs_size = (vs_top < 0 ? -1 : PAGE_4K); vs_size <= vs_top; vs_size++)
      for (int g_size = (g_top < 0 ? -1 : PAGE_4K); g_size <= g_top; g_size++) begin
        string name = $sformatf("%s vs %s g %s", combo, size_name(vs_size), size_name(g_size));
        longint unsigned probe = NO_ADDRESS;
        if (vs_size < 0) begin
          va = dkt_dpi_map_random(vs, g_size, random_attr(1));
          if (va != NO_ADDRESS) probe = page_within(va, g_size);
        end else if (g_size < 0) begin
          va = dkt_dpi_map_random(vs, vs_size, random_attr(0));
          if (va != NO_ADDRESS) probe = page_within(va, vs_size);
        end else begin
          for (int attempt = 0; attempt < 8 && probe == NO_ADDRESS; attempt++) begin
            va = dkt_dpi_map_random(vs, vs_size, random_attr(0));
            if (va == NO_ADDRESS) break;
            probe = page_within(va, vs_size);
            if (dkt_dpi_cover(vs, probe, g_size, random_attr(1)) != 0) probe = NO_ADDRESS;
          end
        end
        check_address(probe, name);
        if (probe != NO_ADDRESS) add_target(vs, probe, name);
      end
    end
  endfunction

  virtual task body();
    env.randomize_rates();
    env.axi.latency_max = 6;
    foreach (cases[i]) void'(send_case(rng.below(NUM_CORES), i));
    drain("first pass");
    foreach (cases[i]) void'(send_case(rng.below(NUM_CORES), i));
    drain("second pass");
  endtask
endclass

class tb_corners_test extends tb_case_list;
  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int vs;
    int g;
    int host;
    longint unsigned va;
    longint unsigned gpa;
    core_req_t req;

    // g-stage faults on the implicit read of a vs entry
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 1)), PTE_EXEC, PTE_READ | PTE_WRITE);
    add_accesses("implicit read of a vs table through an execute-only g leaf", request(
                 vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    req = request(vs, va, ACC_LOAD);
    req.mxr = 1'b1;
    add("implicit read with sstatus.mxr set", req, RESP_GUEST_PAGE_FAULT);

    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 0)), 0, PTE_USER);
    add_accesses("implicit read through a g leaf without u", request(vs, va, ACC_STORE),
                 RESP_GUEST_PAGE_FAULT);

    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 2)), 0, PTE_ACCESSED);
    add_accesses("implicit read of the vs root through a g leaf with a clear", request(
                 vs, va, ACC_EXEC), RESP_GUEST_PAGE_FAULT);

    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(g, dkt_dpi_table_gpa(vs, va, 3), 1), 64'h1 << 55, 0);
    add_accesses("implicit read through a g pointer with a reserved bit", request(vs, va, ACC_LOAD),
                 RESP_GUEST_PAGE_FAULT);

    va = nested(9, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(g, dkt_dpi_table_gpa(vs, va, 1), 2), 64'h1 << PTE_PBMT_LSB, 0);
    add_accesses("implicit read through a g pointer with pbmt set", request(vs, va, ACC_LOAD),
                 RESP_GUEST_PAGE_FAULT);

    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    dkt_dpi_set_error(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 0)), 2);
    add_accesses("implicit read whose g leaf answers slverr", request(vs, va, ACC_LOAD),
                 RESP_ACCESS_FAULT);

    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 1), 64'h1 << (29 + PTE_PPN_LSB), 0);
    add_accesses("vs table address beyond the sv39x4 range", request(vs, va, ACC_LOAD),
                 RESP_GUEST_PAGE_FAULT);

    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    req = request(vs, va, ACC_STORE);
    req.satp.ppn[38] = 1'b1;
    add_accesses("vsatp root beyond the sv48x4 range", req, RESP_GUEST_PAGE_FAULT);

    // vs superpages over smaller g leaves
    va = nested(9, 9, PAGE_1G, PAGE_4K, vs, g);
    for (int p = 0; p < 3; p++) begin
      longint unsigned page = va + (p == 0 ? 0 : (p == 1 ? 64'h1000 : 64'h2345_6000));
      if (p > 0) void'(dkt_dpi_cover(vs, page, PAGE_4K, G_RWX));
      add_accesses($sformatf("sv48 1G leaf over sv48x4 4K pages, page %0d", p), request(
                   vs, page + 64'h10, ACC_LOAD), RESP_OK);
    end
    va = nested(8, 8, PAGE_1G, PAGE_4K, vs, g);
    add_accesses("sv39 1G leaf over sv39x4 4K page", request(vs, va + 64'hff8, ACC_STORE), RESP_OK);
    va = nested(8, 8, PAGE_2M, PAGE_64K, vs, g);
    add_accesses("2M leaf over a 64K g leaf", request(vs, va + 64'h3123, ACC_EXEC), RESP_OK);
    va = nested(9, 9, PAGE_512G, PAGE_2M, vs, g);
    add_accesses("512G leaf over a 2M g leaf", request(vs, va + 64'h1_2345, ACC_LOAD), RESP_OK);
    va = nested(8, 8, PAGE_64K, PAGE_64K, vs, g);
    add_accesses("64K leaf over a 64K g leaf", request(vs, va + 64'hb008, ACC_LOAD), RESP_OK);
    va = nested(8, 8, PAGE_4K, PAGE_64K, vs, g);
    add_accesses("4K leaf over a 64K g leaf", request(vs, va + 64'h8, ACC_LOAD), RESP_OK);

    // w without r
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), PTE_WRITE, PTE_READ | PTE_EXEC);
    add_accesses("vs leaf w without r", request(vs, va, ACC_STORE), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), PTE_WRITE, PTE_READ | PTE_EXEC);
    add_accesses("g leaf w without r", request(vs, va, ACC_STORE), RESP_GUEST_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 1), PTE_WRITE, 0);
    add_accesses("vs pointer with w", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(g, final_gpa(vs, va), 1), PTE_WRITE, 0);
    add_accesses("g pointer with w", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    host = host_space(8);
    va   = dkt_dpi_map_random(host, PAGE_2M, VS_RWX);
    modify(leaf_addr(host, va), PTE_WRITE, PTE_READ);
    add_accesses("host 2M leaf w and x without r", request(host, va, ACC_EXEC), RESP_PAGE_FAULT);

    // misaligned superpages
    va = nested(8, 8, PAGE_2M, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 64'h1 << PTE_PPN_LSB, 0);
    add_accesses("vs 2M leaf with ppn bit 0", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(9, 9, PAGE_1G, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 64'h1 << (PTE_PPN_LSB + 9), 0);
    add_accesses("vs 1G leaf with ppn bit 9", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_2M, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 64'h1 << (PTE_PPN_LSB + 8), 0);
    add_accesses("g 2M leaf with ppn bit 8", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_1G, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 64'h1 << (PTE_PPN_LSB + 17), 0);
    add_accesses("g 1G leaf with ppn bit 17", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_512G, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 64'h1 << (PTE_PPN_LSB + 20), 0);
    add_accesses("g 512G leaf with ppn bit 20", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    host = host_space(9);
    va   = dkt_dpi_map_random(host, PAGE_512G, VS_RWX);
    modify(leaf_addr(host, va), 64'h1 << (PTE_PPN_LSB + 26), 0);
    add_accesses("host 512G leaf with ppn bit 26", request(host, va, ACC_LOAD), RESP_PAGE_FAULT);

    // reserved pbmt and pbmt on pointers
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 64'h3 << PTE_PBMT_LSB, 0);
    add_accesses("vs leaf pbmt 3", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_2M, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 64'h3 << PTE_PBMT_LSB, 0);
    add_accesses("g leaf pbmt 3", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    host = host_space(9);
    va   = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
    modify(leaf_addr(host, va), 64'h3 << PTE_PBMT_LSB, 0);
    add_accesses("host leaf pbmt 3", request(host, va, ACC_STORE), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 1), 64'h1 << PTE_PBMT_LSB, 0);
    add_accesses("vs pointer pbmt 1", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(g, final_gpa(vs, va), 2), 64'h2 << PTE_PBMT_LSB, 0);
    add_accesses("g pointer pbmt 2", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);

    // g leaves without u
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 0, PTE_USER);
    add_accesses("final g leaf without u", request(vs, va, ACC_EXEC), RESP_GUEST_PAGE_FAULT);
    va = nested(9, 0, PAGE_4K, PAGE_2M, vs, g);
    modify(leaf_addr(g, va), 0, PTE_USER);
    add_accesses("g 2M leaf without u under a bare vs stage", request(vs, va + 64'h1238, ACC_LOAD),
                 RESP_GUEST_PAGE_FAULT);

    // guest-physical addresses beyond the x4 range
    vs = guest_space(8, 0, PAGE_4K, g);
    add_accesses("bare vs, gpa bit 41 under sv39x4", request(vs, (64'h1 << 41) | 64'h1238, ACC_LOAD
                 ), RESP_GUEST_PAGE_FAULT);
    add_accesses("bare vs, gpa bit 63 under sv39x4", request(vs, (64'h1 << 63) | 64'h1000, ACC_STORE
                 ), RESP_GUEST_PAGE_FAULT);
    vs = guest_space(9, 0, PAGE_4K, g);
    add_accesses("bare vs, gpa bit 50 under sv48x4", request(vs, (64'h1 << 50) | 64'h2000, ACC_EXEC
                 ), RESP_GUEST_PAGE_FAULT);
    vs = guest_space(8, 8, PAGE_4K, g);
    if (dkt_dpi_map(vs, 64'h0000_0012_3400_0000, 64'h1 << 41, PAGE_4K, VS_RWX) != 0)
      tb_log::error("test setup: vs leaf beyond the sv39x4 range");
    add_accesses("vs leaf gpa beyond the sv39x4 range", request(
                 vs, 64'h0000_0012_3400_0468, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    vs = guest_space(9, 9, PAGE_4K, g);
    if (dkt_dpi_map(vs, 64'hffff_8000_0020_0000, 64'h1 << 50, PAGE_2M, VS_RWX) != 0)
      tb_log::error("test setup: vs leaf beyond the sv48x4 range");
    add_accesses("vs 2M leaf gpa beyond the sv48x4 range", request(
                 vs, 64'hffff_8000_0021_2344, ACC_STORE), RESP_GUEST_PAGE_FAULT);
    vs  = guest_space(8, 9, PAGE_4K, g);
    gpa = (64'h1 << 41) - 64'h1000;
    if (dkt_dpi_map(
            vs, 64'h0000_7000_0000_0000, gpa, PAGE_4K, VS_RWX
        ) != 0 || dkt_dpi_cover(
            vs, 64'h0000_7000_0000_0000, PAGE_4K, G_RWX
        ) != 0)
      tb_log::error("test setup: vs leaf at the top of the sv39x4 range");
    add_accesses("vs leaf gpa in the last page of the sv39x4 range", request(
                 vs, 64'h0000_7000_0000_0ff8, ACC_LOAD), RESP_OK);

    // other malformed entries
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 64'h1 << 57, 0);
    add_accesses("vs leaf reserved bit 57", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 2), PTE_NAPOT, 0);
    add_accesses("vs pointer with n", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 1), PTE_USER | PTE_ACCESSED | PTE_DIRTY, 0);
    add_accesses("vs pointer with u, a and d", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_2M, PAGE_2M, vs, g);
    modify(leaf_addr(vs, va), PTE_NAPOT, 0);
    add_accesses("n on a vs 2M leaf", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), PTE_NAPOT | (64'h4 << PTE_PPN_LSB), 64'hf << PTE_PPN_LSB);
    add_accesses("napot leaf with ppn 3:0 of 0100", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), PTE_NAPOT, 0);
    add_accesses("n on a g 4K leaf with ppn 3:0 not 1000", request(vs, va, ACC_LOAD),
                 RESP_GUEST_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_ACCESSED);
    add_accesses("vs leaf with a clear", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 0, PTE_ACCESSED);
    add_accesses("g leaf with a clear", request(vs, va, ACC_EXEC), RESP_GUEST_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_DIRTY);
    add("vs leaf with d clear, store", request(vs, va, ACC_STORE), RESP_PAGE_FAULT);
    add("vs leaf with d clear, load", request(vs, va, ACC_LOAD), RESP_OK);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 0, PTE_DIRTY);
    add("g leaf with d clear, store", request(vs, va, ACC_STORE), RESP_GUEST_PAGE_FAULT);
    add("g leaf with d clear, fetch", request(vs, va, ACC_EXEC), RESP_OK);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_READ | PTE_WRITE | PTE_EXEC | PTE_ACCESSED | PTE_DIRTY);
    add_accesses("vs pointer at level 0", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(dkt_dpi_pte_addr(vs, va, 2), 0, PTE_VALID);
    add_accesses("vs root entry with v clear", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(g, final_gpa(vs, va)), 0, PTE_VALID);
    add_accesses("final g leaf with v clear", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    host = host_space(8);
    va   = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
    add_accesses("sv39 address with bit 45 flipped", request(host, va ^ (64'h1 << 45), ACC_LOAD),
                 RESP_PAGE_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    add_accesses("sv48 address with bit 50 flipped", request(vs, va ^ (64'h1 << 50), ACC_LOAD),
                 RESP_PAGE_FAULT);
    host = host_space(0);
    add_accesses("identity with bit 60 set", request(host, 64'h1000_0000_0000_3000, ACC_LOAD),
                 RESP_ACCESS_FAULT);
    vs = guest_space(0, 0, PAGE_4K, g);
    add_accesses("identity under v=1 with bit 56 set", request(vs, 64'h0100_0000_0000_3000, ACC_EXEC
                 ), RESP_ACCESS_FAULT);

    // axi errors on walk reads
    host = host_space(8);
    va   = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
    dkt_dpi_set_error(leaf_addr(host, va), 2);
    add_accesses("host leaf read slverr", request(host, va, ACC_LOAD), RESP_ACCESS_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    dkt_dpi_set_error(leaf_addr(vs, va), 3);
    add_accesses("vs leaf read decerr", request(vs, va, ACC_STORE), RESP_ACCESS_FAULT);
    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    dkt_dpi_set_error(leaf_addr(g, final_gpa(vs, va)), 3);
    add_accesses("final g leaf read decerr", request(vs, va, ACC_EXEC), RESP_ACCESS_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    dkt_dpi_set_error(dkt_dpi_pte_addr(vs, va, 2), 2);
    add_accesses("vs root read slverr", request(vs, va, ACC_LOAD), RESP_ACCESS_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    dkt_dpi_set_error(dkt_dpi_pte_addr(g, final_gpa(vs, va), 2), 2);
    add_accesses("final g root read slverr", request(vs, va, ACC_LOAD), RESP_ACCESS_FAULT);

    // walk order
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_WRITE);
    modify(leaf_addr(g, final_gpa(vs, va)), 0, PTE_WRITE);
    add("store denied at both stages", request(vs, va, ACC_STORE), RESP_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_WRITE);
    modify(leaf_addr(g, final_gpa(vs, va)), 64'h1 << 56, 0);
    add("vs store denied, final g leaf malformed", request(vs, va, ACC_STORE), RESP_PAGE_FAULT);
    add("vs load allowed, final g leaf malformed", request(vs, va, ACC_LOAD),
        RESP_GUEST_PAGE_FAULT);
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    modify(leaf_addr(vs, va), 0, PTE_WRITE);
    modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 0)), PTE_EXEC, PTE_READ | PTE_WRITE);
    add("implicit fault before a vs permission fault", request(vs, va, ACC_STORE),
        RESP_GUEST_PAGE_FAULT);

    // pbmt of the two stages
    for (int p = 0; p < 4; p++) begin
      int vs_type = p == 1 ? 1 : (p == 2 ? 2 : 0);
      int g_type = p == 0 ? 1 : (p == 1 ? 2 : 0);
      vs = guest_space(9, 8, PAGE_4K, g);
      va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX | (longint'(vs_type) << PTE_PBMT_LSB));
      void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX | (longint'(g_type) << PTE_PBMT_LSB)));
      add_accesses($sformatf("vs pbmt %0d over g pbmt %0d", vs_type, g_type), request(
                   vs, va, ACC_LOAD), RESP_OK);
    end

    // permissions
    vs = guest_space(8, 8, PAGE_4K, g);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX | PTE_USER);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    add("s load of a u page without sum", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    req = request(vs, va, ACC_LOAD);
    req.sum = 1'b1;
    add("s load of a u page with sum", req, RESP_OK);
    req.access = ACC_EXEC;
    add("s fetch of a u page with sum", req, RESP_PAGE_FAULT);
    req.priv_s = 1'b0;
    add("u fetch of a u page", req, RESP_OK);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    req = request(vs, va, ACC_LOAD);
    req.priv_s = 1'b0;
    add("u load of an s page", req, RESP_PAGE_FAULT);

    vs = guest_space(8, 9, PAGE_4K, g);
    va = dkt_dpi_map_random(vs, PAGE_4K, PTE_EXEC | PTE_ACCESSED);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    add("load of an execute-only vs page", request(vs, va, ACC_LOAD), RESP_PAGE_FAULT);
    req = request(vs, va, ACC_LOAD);
    req.vmxr = 1'b1;
    add("load of an execute-only vs page with vsstatus.mxr", req, RESP_OK);
    req.vmxr = 1'b0;
    req.hlvx = 1'b1;
    add("hlvx of an execute-only vs page", req, RESP_OK);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, PTE_EXEC | PTE_USER | PTE_ACCESSED));
    add("load of an execute-only g page", request(vs, va, ACC_LOAD), RESP_GUEST_PAGE_FAULT);
    req = request(vs, va, ACC_LOAD);
    req.vmxr = 1'b1;
    add("load of an execute-only g page with vsstatus.mxr", req, RESP_GUEST_PAGE_FAULT);
    req.mxr = 1'b1;
    add("load of an execute-only g page with sstatus.mxr", req, RESP_OK);
    va = dkt_dpi_map_random(vs, PAGE_4K, PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    req = request(vs, va, ACC_LOAD);
    req.hlvx = 1'b1;
    add("hlvx of a readable vs page without x", req, RESP_PAGE_FAULT);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, PTE_READ | PTE_USER | PTE_ACCESSED));
    req = request(vs, va, ACC_LOAD);
    req.hlvx = 1'b1;
    add("hlvx of a g page without x", req, RESP_GUEST_PAGE_FAULT);

    host = host_space(8);
    va = dkt_dpi_map_random(host, PAGE_4K, PTE_EXEC | PTE_ACCESSED);
    req = request(host, va, ACC_LOAD);
    req.vmxr = 1'b1;
    add("vsstatus.mxr ignored when v=0", req, RESP_PAGE_FAULT);
    req.mxr = 1'b1;
    add("sstatus.mxr when v=0", req, RESP_OK);
  endfunction

  virtual task body();
    env.randomize_rates();
    env.axi.latency_max = 8;
    foreach (cases[i]) void'(send_case(rng.below(NUM_CORES), i));
    drain("corner cases");
    foreach (cases[i]) void'(send_case(rng.below(NUM_CORES), i));
    drain("corner cases again");
  endtask
endclass

// several cores and ids on one cold page, with different access types
class tb_merge_test extends tb_case_list;
  int page_space[$];
  longint unsigned page_va[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function void add_page(int vs, longint unsigned va);
    check_address(va, "a merge page");
    page_space.push_back(vs);
    page_va.push_back(va);
  endfunction

  virtual function void build();
    int g;
    int vs;
    longint unsigned va;
    vs = guest_space(9, 9, PAGE_4K, g);
    for (int round = 0; round < 4; round++) begin
      va = dkt_dpi_map_random(vs, PAGE_4K, PTE_READ | PTE_WRITE | PTE_ACCESSED);
      void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
      add_page(vs, va);
      va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      void'(dkt_dpi_cover(
          vs, va, PAGE_4K, PTE_READ | PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY
      ));
      add_page(vs, va);
      va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX | PTE_USER);
      void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
      add_page(vs, va);
      va = dkt_dpi_map_random(vs, PAGE_4K, PTE_EXEC | PTE_ACCESSED);
      void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
      add_page(vs, va);
      va = dkt_dpi_map_random(vs, PAGE_2M, VS_RWX);
      void'(dkt_dpi_cover(vs, va + 64'h5000, PAGE_4K, G_RWX));
      add_page(vs, va + 64'h5000);
    end

    // implicit fault shared by every merged request
    vs = guest_space(8, 8, PAGE_4K, g);
    va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    void'(dkt_dpi_cover(vs, va, PAGE_4K, G_RWX));
    modify(leaf_addr(g, dkt_dpi_table_gpa(vs, va, 0)), PTE_EXEC, PTE_READ | PTE_WRITE);
    add_page(vs, va);
  endfunction

  function void burst(int index);
    for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < 2; k++) begin
      core_req_t req = request(
          page_space[index], page_va[index] + longint'(rng.below(512) * 8), access_e'((c + k) % 3)
      );
      req.priv_s = rng.percent(70);
      req.sum = rng.percent(50);
      req.mxr = rng.percent(30);
      req.hlvx = req.access == ACC_LOAD && rng.percent(20);
      void'(send(c, req, $sformatf("page %0d core %0d request %0d", index, c, k)));
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_max = 4;
    foreach (page_va[i]) begin
      burst(i);
      drain($sformatf("merge on page %0d", i));
    end

    // the same pages again with backpressure, now mostly hits
    env.randomize_rates();
    foreach (page_va[i]) burst(i);
    drain("second round");
  endtask
endclass

// back-to-back misses to one cold page from one core: one l2 lookup, one walk, then l1 hits
class tb_same_page_test extends tb_case_list;
  int page_space[$];
  longint unsigned page_va[$];
  longint unsigned page_bad_va[$];
  string page_name[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // bad_va walks into an empty root entry, so it makes the context current and fills nothing
  function void add_page(int space, longint unsigned va, longint unsigned bad_va, string name);
    check_address(va, name);
    page_space.push_back(space);
    page_va.push_back(va);
    page_bad_va.push_back(bad_va);
    page_name.push_back(name);
  endfunction

  // a fresh context for every page keeps every first walk cold
  virtual function void build();
    int vs;
    int g;
    int host;
    longint unsigned va;
    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    add_page(vs, va, va ^ (64'h1 << 46), "sv48 over sv48x4 4K");
    va = nested(8, 8, PAGE_4K, PAGE_4K, vs, g);
    add_page(vs, va, va ^ (64'h1 << 37), "sv39 over sv39x4 4K");
    va = nested(9, 8, PAGE_2M, PAGE_4K, vs, g);
    if (va != NO_ADDRESS) void'(dkt_dpi_cover(vs, va + 64'h3000, PAGE_4K, G_RWX));
    add_page(vs, va + 64'h3000, va ^ (64'h1 << 37), "sv39 2M over sv48x4 4K");
    va = nested(8, 9, PAGE_4K, PAGE_2M, vs, g);
    add_page(vs, va, va ^ (64'h1 << 46), "sv48 4K over sv39x4 2M");
    va = nested(9, 0, PAGE_4K, PAGE_4K, vs, g);
    add_page(vs, va, va ^ (64'h1 << 45), "bare over sv48x4 4K");
    host = host_space(9);
    va   = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
    add_page(host, va, va ^ (64'h1 << 46), "host sv48 4K");
    host = host_space(8);
    va   = dkt_dpi_map_random(host, PAGE_64K, VS_RWX);
    add_page(host, va + 64'h5000, va ^ (64'h1 << 37), "host sv39 64K");
    va = nested(9, 9, PAGE_4K, PAGE_4K, vs, g);
    add_page(vs, va, va ^ (64'h1 << 46), "sv48 over sv48x4 4K, eight requests");
  endfunction

  function void burst(int index, int core, int count, string what, ref tb_item items[$]);
    for (int k = 0; k < count; k++) begin
      core_req_t req = request(
          page_space[index], page_va[index] + longint'((k * 328 + 8) % 4096), access_e'(k % 3)
      );
      tb_item item = send(core, req, $sformatf("%s %s request %0d", page_name[index], what, k));
      item.expect_status(RESP_OK);
      items.push_back(item);
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_max = 3;
    foreach (page_va[i]) begin
      tb_item misses[$];
      tb_item hits[$];
      int core = i % NUM_CORES;
      int count = i == page_va.size() - 1 ? L1_SLOTS : 4 + i % 4;
      longint lookups = tb_probe::l2_lookups[core];
      longint reads = env.axi.reads;
      longint gap;
      int refs;
      tb_item warm;

      warm =
          send(core, request(page_space[i], page_bad_va[i], ACC_LOAD), {page_name[i], " context"});
      warm.expect_status(page_name[i].substr(0, 3
                         ) == "bare" ? RESP_GUEST_PAGE_FAULT : RESP_PAGE_FAULT);
      drain({page_name[i], " context"});
      lookups = tb_probe::l2_lookups[core];
      reads   = env.axi.reads;

      burst(i, core, count, "miss", misses);
      drain(page_name[i]);
      void'(model_response(misses[0].req, dkt_dpi_version(), refs));
      foreach (misses[k])
      if (k > 0 && misses[k].accept_cycle != misses[k-1].accept_cycle + 1)
        tb_log::error($sformatf(
                      "%s: request %0d accepted %0d cycles after the one before, the burst is not back to back",
                      page_name[i],
                      k,
                      misses[k].accept_cycle - misses[k-1].accept_cycle
                      ));
      tb_log::info($sformatf(
                   "%s: %0d back-to-back misses on core %0d, %0d l2 lookups, %0d reads, model cold walk %0d",
                   page_name[i],
                   count,
                   core,
                   tb_probe::l2_lookups[core] - lookups,
                   env.axi.reads - reads,
                   refs
                   ));
      if (tb_probe::l2_lookups[core] - lookups != 1)
        tb_log::error($sformatf(
                      "%s: %0d back-to-back misses made %0d l2 lookups, one expected",
                      page_name[i],
                      count,
                      tb_probe::l2_lookups[core] - lookups
                      ));
      if (env.axi.reads - reads != longint'(refs))
        tb_log::error($sformatf(
                      "%s: %0d memory reads, the model's one cold walk makes %0d",
                      page_name[i],
                      env.axi.reads - reads,
                      refs
                      ));

      lookups = tb_probe::l2_lookups[core];
      reads   = env.axi.reads;
      burst(i, core, count, "hit", hits);
      drain({page_name[i], " hits"});
      foreach (hits[k]) begin
        gap = hits[k].valid_cycle - hits[k].accept_cycle;
        if (gap > 2)
          tb_log::error($sformatf(
                        "%s: request %0d after the fill answered in %0d cycles, an l1 hit takes 2",
                        page_name[i],
                        k,
                        gap
                        ));
      end
      if (tb_probe::l2_lookups[core] != lookups || env.axi.reads != reads)
        tb_log::error($sformatf(
                      "%s: hits made %0d l2 lookups and %0d reads",
                      page_name[i],
                      tb_probe::l2_lookups[core] - lookups,
                      env.axi.reads - reads
                      ));
    end
  endtask
endclass

// two vs page tables of one vm, both with asid 0, never share a translation
class tb_asid_zero_test extends tb_case_list;
  localparam int PAIRS = 2;
  localparam int PAGES = 24;

  int tables[PAIRS][2];
  longint unsigned page_va[PAIRS][$];
  longint simultaneous;

  function new(tb_env test_env);
    super.new(test_env);
    simultaneous = 0;
  endfunction

  virtual function void build();
    int sizes[3] = '{PAGE_4K, PAGE_64K, PAGE_2M};
    int g = dkt_dpi_space(SPACE_G, 9, -1, next_vmid);
    next_vmid++;

    for (int p = 0; p < PAIRS; p++)
    for (int k = 0; k < 2; k++) begin
      tables[p][k] = dkt_dpi_space(SPACE_VS, p == 0 ? 9 : 8, g, 0);
      dkt_dpi_set_pool(tables[p][k], k == 0 ? PAGE_4K : PAGE_2M);
    end

    for (int p = 0; p < PAIRS; p++)
    for (int n = 0; n < PAGES; n++) begin
      int size = sizes[n%3];
      longint unsigned bytes = size == PAGE_4K ? 64'h1000 : (size == PAGE_64K ? 64'h1_0000 : 64'h20_0000);
      longint unsigned va = dkt_dpi_map_random(tables[p][0], size, VS_RWX);
      longint unsigned gpa = (rng.next() % (64'h1 << 49)) & ~(bytes - 1);
      longint unsigned page;
      check_address(va, "an asid 0 page");
      if (va == NO_ADDRESS) continue;
      page = va + ((rng.next() % bytes) & ~64'hfff);
      void'(dkt_dpi_cover(tables[p][0], page, PAGE_4K, G_RWX));

      // the last pages stay unmapped in the second table
      if (n < PAGES - 3) begin
        if (dkt_dpi_map(tables[p][1], va, gpa, size, VS_RWX) != 0) continue;
        void'(dkt_dpi_cover(tables[p][1], page, PAGE_4K, G_RWX));
      end
      page_va[p].push_back(page);
    end
  endfunction

  virtual function void check_setup();
    foreach (page_va[p])
    if (page_va[p].size() < PAGES - 4)
      tb_log::error($sformatf("test setup: only %0d pages of pair %0d mapped", page_va[p].size(), p
                    ));
  endfunction

  // one pair of requests per core pair, offered in the same cycle
  task round(bit drained);
    tb_item first [$];
    tb_item second[$];
    for (int c = 0; c < NUM_CORES; c += 2) begin
      int p = rng.below(PAIRS);
      int n = rng.below(page_va[p].size());
      bit swap = rng.percent(50);
      longint unsigned va = page_va[p][n] + longint'(rng.below(512) * 8);
      access_e access = access_e'(rng.below(3));
      first.push_back(send(
                      c,
                      request(
                          tables[p][swap], va, access
                      ),
                      $sformatf(
                          "pair %0d table %0d page %0d", p, swap, n)
                      ));
      second.push_back(send(
                       c + 1,
                       request(
                           tables[p][!swap], va, access
                       ),
                       $sformatf(
                           "pair %0d table %0d page %0d", p, !swap, n)
                       ));
    end
    if (!drained) return;
    drain("asid 0 round");
    foreach (first[i]) if (first[i].accept_cycle == second[i].accept_cycle) simultaneous++;
  endtask

  virtual task body();
    env.axi.latency_max = 6;
    check_setup();

    // cold pages, both tables in the same cycle
    env.set_rates(100, 100);
    for (int r = 0; r < 64; r++) round(1'b1);

    // then mostly hits, with backpressure and context switches in every slice
    env.randomize_rates();
    for (int r = 0; r < 400; r++) round(1'b0);
    drain("asid 0 traffic");

    tb_log::info($sformatf(
                 "%0d pairs of requests on one va accepted in the same cycle", simultaneous));
    if (simultaneous == 0) tb_log::error("no pair of requests was accepted in the same cycle");
  endtask
endclass

// one vmid's epochs driven around their window many times under lookup traffic on every core
class tb_epoch_wrap_test extends tb_case_list;
  localparam int BUSY_PAGES = 96;
  localparam int COLD_PAGES = 160;
  localparam int FENCED_PAGES = 12;

  int busy_space[NUM_CORES];
  longint unsigned busy_va[NUM_CORES][$];
  longint unsigned cold_va[NUM_CORES][$];
  int fenced_space;
  longint unsigned fenced_va[$];
  int wraps_required;
  int fence_limit;
  int gvma_percent;

  function new(tb_env test_env);
    super.new(test_env);
    wraps_required = 4;
    fence_limit = 4000;
    gvma_percent = 25;
  endfunction

  virtual function void configure();
    void'($value$plusargs("wraps=%d", wraps_required));
    void'($value$plusargs("gvma_percent=%d", gvma_percent));
  endfunction

  function longint unsigned mapped_page(int space);
    longint unsigned va = dkt_dpi_map_random(space, PAGE_4K, VS_RWX);
    check_address(va, "an epoch-wrap page");
    if (va != NO_ADDRESS) void'(dkt_dpi_cover(space, va, PAGE_4K, G_RWX));
    return va;
  endfunction

  virtual function void build();
    int g;
    for (int c = 0; c < NUM_CORES; c++) begin
      busy_space[c] = guest_space(c % 2 == 0 ? 9 : 8, 9, PAGE_2M, g);
      for (int p = 0; p < BUSY_PAGES; p++) busy_va[c].push_back(mapped_page(busy_space[c]));
      for (int p = 0; p < COLD_PAGES; p++) cold_va[c].push_back(mapped_page(busy_space[c]));
    end
    fenced_space = guest_space(8, 8, PAGE_2M, g);
    for (int p = 0; p < FENCED_PAGES; p++) fenced_va.push_back(mapped_page(fenced_space));
  endfunction

  function core_req_t fence(bit g_stage);
    core_req_t req = request(fenced_space, 0, ACC_LOAD);
    req.op = g_stage ? OP_HFENCE_GVMA : OP_HFENCE_VVMA;
    req.rs1 = '0;
    req.rs1_x0 = 1'b1;
    req.rs2_x0 = !g_stage;
    req.rs2 = g_stage ? ASID_W'(req.hgatp.id[VMID_W-1:0]) : '0;
    return req;
  endfunction

  function int most_vs_wraps();
    longint most = 0;
    foreach (tb_probe::vs_wraps[v]) if (tb_probe::vs_wraps[v] > most) most = tb_probe::vs_wraps[v];
    return int'(most);
  endfunction

  function int most_g_wraps();
    longint most = 0;
    foreach (tb_probe::g_wraps[v]) if (tb_probe::g_wraps[v] > most) most = tb_probe::g_wraps[v];
    return int'(most);
  endfunction

  virtual task body();
    int busy_next[NUM_CORES];
    int fences = 0;
    int gvma_fences = 0;
    tb_item last_fence = null;
    tb_item since_fence = null;
    longint start = env.cycle;

    env.set_rates(100, 100);
    env.axi.latency_min = 1;
    env.axi.latency_max = 4;
    foreach (busy_next[c]) busy_next[c] = 0;

    while (most_vs_wraps() < wraps_required && fences < fence_limit && !env.hung &&
           env.cycle - start < 64'd2_000_000) begin
      // lookups on every core: l2 hits past the l1's reach, cold pages, the fenced vm
      for (int c = 0; c < NUM_CORES - 1; c++)
      while (env.cores[c].queue.size() < 2) begin
        core_req_t req;
        int pick = rng.below(16);
        if (pick == 0 && cold_va[c].size() > 0) begin
          req = request(busy_space[c], cold_va[c].pop_front(), ACC_LOAD);
        end else if (pick < 3) begin
          req = request(fenced_space, fenced_va[rng.below(FENCED_PAGES)], access_e'(rng.below(3)));
        end else begin
          req = request(busy_space[c], busy_va[c][busy_next[c]], access_e'(rng.below(3)));
          busy_next[c] = (busy_next[c] + 1) % BUSY_PAGES;
        end
        void'(send(c, req, "lookup"));
      end

      // the last core fences once a walk of the fenced vm has refilled since its previous fence
      if (since_fence != null && since_fence.answered && since_fence.resp.status != RESP_OK)
        since_fence = null;
      if (env.cores[NUM_CORES-1].queue.size() == 0) begin
        if ((last_fence == null || last_fence.answered) && since_fence != null &&
            since_fence.answered && since_fence.resp.status == RESP_OK) begin
          bit g_stage = rng.percent(gvma_percent);
          last_fence  = send(NUM_CORES - 1, fence(g_stage), $sformatf("fence %0d", fences));
          since_fence = null;
          fences++;
          if (g_stage) gvma_fences++;
          if (fences % 256 == 0)
            tb_log::info($sformatf(
                         "%0d fences, vs epoch wrapped %0d times, g epoch %0d times",
                         fences,
                         most_vs_wraps(),
                         most_g_wraps()
                         ));
        end else begin
          tb_item item = send(
              NUM_CORES - 1,
              request(
                  fenced_space, fenced_va[rng.below(FENCED_PAGES)], ACC_LOAD
              ),
              "fenced vm lookup"
          );
          if (since_fence == null && (last_fence == null || last_fence.answered))
            since_fence = item;
        end
      end
      @(posedge env.vif.clk);
    end
    drain("epoch wrap");

    tb_log::info($sformatf(
                 "%0d fences (%0d hfence.gvma) in %0d cycles, %0d blocked on a floor, %0d epoch steps other than +1",
                 fences,
                 gvma_fences,
                 env.cycle - start,
                 tb_probe::blocked_fences,
                 tb_probe::odd_steps
                 ));
    tb_log::measure("epoch_wrap_vs_wraps", $sformatf("%0d", most_vs_wraps()));
    tb_log::measure("epoch_wrap_g_wraps", $sformatf("%0d", most_g_wraps()));
    tb_log::measure("epoch_wrap_fences", $sformatf("%0d", fences));
    if (most_vs_wraps() < wraps_required)
      tb_log::error($sformatf(
                    "the vs epoch wrapped %0d times in %0d fences, %0d wanted",
                    most_vs_wraps(),
                    fences,
                    wraps_required
                    ));
  endtask
endclass
