// Three 4K pages share one leaf table below a VS (or S) pointer entry with G set, and are mapped
// alike under a second ASID. The first ASID walks one page cold and the other two from the walk
// caches. The second ASID then looks up two of the pages from cores that never held them, and the
// interface requires both to be served by the global L2 entry without a read. An address fence
// of the first ASID on the cold page and on the third page follows, and the reads of the second
// ASID's lookups of those two pages are measured. G is set on the level-1 pointer, or on the root pointer only so that the walk-cache
// hit lies one or two levels below it.
class tb_global_path_test extends tb_fence_base;
  localparam int GROUPS = 6;
  localparam int WALK_CORE = 0;
  localparam int FILL_GAP = 200;
  localparam longint unsigned PTE_GLOBAL = 64'h20;

  // guest groups over the x4 mode of their own width, host groups with V clear
  int vs_mode[GROUPS] = '{9, 9, 9, 9, 8, 8};
  bit guest[GROUPS] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  int pointer_level[GROUPS] = '{1, 1, 3, 3, 2, 2};

  int owner[GROUPS];
  int other[GROUPS];
  longint unsigned cold_page[GROUPS];
  longint unsigned cached_page[GROUPS];
  longint unsigned fenced_page[GROUPS];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  function string group_name(int group);
    case (group)
      0: return "guest";
      1: return "host";
      2: return "guest with g on the root pointer";
      3: return "host with g on the root pointer";
      4: return "Sv39 guest with g on the root pointer";
      default: return "Sv39 host with g on the root pointer";
    endcase
  endfunction

  function string measure_tag(int group);
    case (group)
      0: return "guest";
      1: return "host";
      2: return "guest_root";
      3: return "host_root";
      4: return "sv39_guest_root";
      default: return "sv39_host_root";
    endcase
  endfunction

  // the second asid's lookups come from cores that never held the page
  function int other_core(int group, int lookup);
    return 1 + (2 * group + lookup) % (NUM_CORES - 1);
  endfunction

  function bit map_alike(int target, int source, longint unsigned va);
    longint unsigned pa = final_gpa(source, va);
    if (pa == NO_ADDRESS) return 1'b0;
    if (dkt_dpi_map(target, va, pa, PAGE_4K, VS_RWX) != 0) return 1'b0;
    return dkt_dpi_cover(target, va, PAGE_4K, G_RWX) >= 0;
  endfunction

  // a neighbour in the same leaf table, mapped to the final page moved by the same offset
  function longint unsigned neighbour(int space, longint unsigned va, longint unsigned offset);
    longint unsigned next = va ^ offset;
    longint unsigned pa = final_gpa(space, va);
    if (pa == NO_ADDRESS) return NO_ADDRESS;
    if (dkt_dpi_map(space, next, pa ^ offset, PAGE_4K, VS_RWX) != 0) return NO_ADDRESS;
    if (dkt_dpi_cover(space, next, PAGE_4K, G_RWX) < 0) return NO_ADDRESS;
    return next;
  endfunction

  function void map_group(int group);
    bit mapped;
    cold_page[group] = dkt_dpi_map_random(owner[group], PAGE_4K, VS_RWX);
    check_address(cold_page[group], "the cold page");
    if (cold_page[group] == NO_ADDRESS) return;
    void'(dkt_dpi_cover(owner[group], cold_page[group], PAGE_4K, G_RWX));
    cached_page[group] = neighbour(owner[group], cold_page[group], 64'h1000);
    check_address(cached_page[group], "the neighbouring page");
    fenced_page[group] = neighbour(owner[group], cold_page[group], 64'h2000);
    check_address(fenced_page[group], "the fenced page");
    if (cached_page[group] == NO_ADDRESS || fenced_page[group] == NO_ADDRESS) return;

    mapped = map_alike(other[group], owner[group], cold_page[group]);
    if (mapped) mapped = map_alike(other[group], owner[group], cached_page[group]);
    if (mapped) mapped = map_alike(other[group], owner[group], fenced_page[group]);
    if (!mapped) tb_log::error("test setup: the pages of the second ASID are not mapped");
    if (dkt_dpi_leaf_level(owner[group], cold_page[group]) != 0)
      tb_log::error("test setup: the cold page is not a level-0 leaf");

    // G on one pointer above the shared leaf table, in both address spaces
    modify(dkt_dpi_pte_addr(owner[group], cold_page[group], pointer_level[group]), PTE_GLOBAL, 0);
    modify(dkt_dpi_pte_addr(other[group], cold_page[group], pointer_level[group]), PTE_GLOBAL, 0);
  endfunction

  virtual function void build();
    for (int group = 0; group < GROUPS; group++) begin
      int g;
      int asid;
      if (guest[group]) begin
        owner[group] = guest_space(vs_mode[group], vs_mode[group], PAGE_4K, g);
        asid = next_asid;
        next_asid++;
        other[group] = dkt_dpi_space(SPACE_VS, vs_mode[group], g, asid);
        dkt_dpi_set_pool(other[group], PAGE_4K);
      end else begin
        owner[group] = host_space(vs_mode[group]);
        other[group] = host_space(vs_mode[group]);
      end
    end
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

  task address_fence(int group, longint unsigned va, string name);
    core_req_t req = fence(
        owner[group], guest[group] ? OP_HFENCE_VVMA : OP_SFENCE_VMA, 1'b0, va, 1'b0
    );
    void'(send(WALK_CORE, req, {name, " ", fence_name(req)}));
    drain(name);
    env.wait_cycles(FILL_GAP);
  endtask

  task run_group(int group);
    string name = group_name(group);
    string tag = measure_tag(group);
    int reads;

    load(WALK_CORE, owner[group], cold_page[group], {name, " cold walk"}, reads);
    load(WALK_CORE, owner[group], cached_page[group], {name, " walk from the walk caches"}, reads);
    tb_log::measure($sformatf("global_path_%s_cached_walk_reads", tag), $sformatf("%0d", reads));
    load(WALK_CORE, owner[group], fenced_page[group], {name, " second walk from the walk caches"},
         reads);

    load(other_core(group, 0), other[group], cold_page[group], {
         name, " other asid, cold-walked page"}, reads);
    if (reads != 0)
      tb_log::error($sformatf(
                    "%s: a page walked cold under a global pointer was walked again by another ASID, %0d reads",
                    name,
                    reads
                    ));

    load(other_core(group, 1), other[group], cached_page[group], {name, " other asid, cached page"},
         reads);
    tb_log::measure($sformatf("global_path_%s_other_asid_reads", tag), $sformatf("%0d", reads));
    if (reads != 0)
      tb_log::error($sformatf(
                    "%s: a page walked from the walk caches under a global pointer was walked again by another ASID, %0d reads",
                    name,
                    reads
                    ));

    // A fence may remove translations outside its scope, so the lookups after the fences of the
    // first asid are measured, not checked.
    address_fence(group, cold_page[group], {name, " cold page"});
    address_fence(group, fenced_page[group], {name, " fenced page"});

    load(other_core(group, 0), other[group], fenced_page[group], {
         name, " other asid after the fence, cached page"}, reads);
    tb_log::measure($sformatf("global_path_%s_fenced_other_asid_reads", tag), $sformatf("%0d", reads
                    ));

    load(other_core(group, 1), other[group], cold_page[group], {
         name, " other asid after the fence, cold-walked page"}, reads);
    tb_log::measure($sformatf("global_path_%s_fenced_cold_other_asid_reads", tag), $sformatf(
                    "%0d", reads));
  endtask

  virtual task body();
    quiet_memory(2);
    env.log_reads = 1'b1;

    for (int group = 0; group < GROUPS; group++) begin
      if (cold_page[group] == NO_ADDRESS || cached_page[group] == NO_ADDRESS ||
          fenced_page[group] == NO_ADDRESS)
        continue;
      run_group(group);
    end
  endtask
endclass
