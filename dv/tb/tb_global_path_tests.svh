// Two 4K pages share one leaf table, whose VS (or S) pointer entry has G set, and both pages are
// mapped alike under a second ASID. The first ASID walks the first page cold and the second page
// from the walk caches. Each page is then looked up by the second ASID from a core that never
// held it, and the interface requires both to be served by the global L2 entry without a read.
class tb_global_path_test extends tb_fence_base;
  localparam int GROUPS = 2;
  localparam int WALK_CORE = 0;
  localparam int FILL_GAP = 200;
  localparam longint unsigned PTE_GLOBAL = 64'h20;

  // group 0 is a guest (Sv48 over Sv48x4), group 1 the host (Sv48)
  int owner[GROUPS];
  int other[GROUPS];
  longint unsigned cold_page[GROUPS];
  longint unsigned cached_page[GROUPS];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function bit map_alike(int target, int source, longint unsigned va);
    longint unsigned pa = final_gpa(source, va);
    if (pa == NO_ADDRESS) return 1'b0;
    if (dkt_dpi_map(target, va, pa, PAGE_4K, VS_RWX) != 0) return 1'b0;
    return dkt_dpi_cover(target, va, PAGE_4K, G_RWX) >= 0;
  endfunction

  // a neighbour in the same leaf table, mapped to the neighbouring final page
  function longint unsigned neighbour(int space, longint unsigned va);
    longint unsigned next = va ^ 64'h1000;
    longint unsigned pa = final_gpa(space, va);
    if (pa == NO_ADDRESS) return NO_ADDRESS;
    if (dkt_dpi_map(space, next, pa ^ 64'h1000, PAGE_4K, VS_RWX) != 0) return NO_ADDRESS;
    if (dkt_dpi_cover(space, next, PAGE_4K, G_RWX) < 0) return NO_ADDRESS;
    return next;
  endfunction

  function void map_group(int group);
    bit mapped;
    cold_page[group] = dkt_dpi_map_random(owner[group], PAGE_4K, VS_RWX);
    check_address(cold_page[group], "the cold page");
    if (cold_page[group] == NO_ADDRESS) return;
    void'(dkt_dpi_cover(owner[group], cold_page[group], PAGE_4K, G_RWX));
    cached_page[group] = neighbour(owner[group], cold_page[group]);
    check_address(cached_page[group], "the neighbouring page");
    if (cached_page[group] == NO_ADDRESS) return;

    mapped = map_alike(other[group], owner[group], cold_page[group]);
    if (mapped) mapped = map_alike(other[group], owner[group], cached_page[group]);
    if (!mapped) tb_log::error("test setup: the pages of the second ASID are not mapped");
    if (dkt_dpi_leaf_level(owner[group], cold_page[group]) != 0)
      tb_log::error("test setup: the cold page is not a level-0 leaf");

    // G on the pointer to the shared leaf table, in both address spaces
    modify(dkt_dpi_pte_addr(owner[group], cold_page[group], 1), PTE_GLOBAL, 0);
    modify(dkt_dpi_pte_addr(other[group], cold_page[group], 1), PTE_GLOBAL, 0);
  endfunction

  virtual function void build();
    int g;
    owner[0] = guest_space(9, 9, PAGE_4K, g);
    other[0] = dkt_dpi_space(SPACE_VS, 9, g, next_asid++);
    dkt_dpi_set_pool(other[0], PAGE_4K);
    owner[1] = host_space(9);
    other[1] = host_space(9);
    for (int group = 0; group < GROUPS; group++) map_group(group);
  endfunction

  task load(int core, int space, longint unsigned va, string name, output int reads);
    clear_reads();
    void'(send(core, request(space, va + 64'h40, ACC_LOAD), name));
    drain(name);
    reads = env.read_addr.size();
    tb_log::info($sformatf("%s: %0d reads", name, reads));
    env.wait_cycles(FILL_GAP);
  endtask

  virtual task body();
    string group_name[GROUPS] = '{"guest", "host"};
    int reads;
    quiet_memory(2);
    env.log_reads = 1'b1;

    for (int group = 0; group < GROUPS; group++) begin
      string name = group_name[group];
      if (cold_page[group] == NO_ADDRESS || cached_page[group] == NO_ADDRESS) continue;

      load(WALK_CORE, owner[group], cold_page[group], {name, " cold walk"}, reads);
      load(WALK_CORE, owner[group], cached_page[group], {name, " walk from the walk caches"},
           reads);
      tb_log::measure($sformatf("global_path_%s_cached_walk_reads", name), $sformatf("%0d", reads));

      load(1 + 2 * group, other[group], cold_page[group], {name, " other asid, cold-walked page"},
           reads);
      if (reads != 0)
        tb_log::error($sformatf(
                      "%s: a page walked cold under a global pointer was walked again by another ASID, %0d reads",
                      name,
                      reads
                      ));

      load(2 + 2 * group, other[group], cached_page[group], {name, " other asid, cached page"},
           reads);
      tb_log::measure($sformatf("global_path_%s_other_asid_reads", name), $sformatf("%0d", reads));
      if (reads != 0)
        tb_log::error($sformatf(
                      "%s: a page walked from the walk caches under a global pointer was walked again by another ASID, %0d reads",
                      name,
                      reads
                      ));
    end
  endtask
endclass
