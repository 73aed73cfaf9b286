// One page is mapped at the same address under four ASIDs of one VM and of the host, beside a
// global page and the same page in a second VM. After an address fence with one ASID, each of
// them is looked up again from an emptied L1. The interface lets a fence remove translations
// outside its scope, so a lookup that walks again is counted, and only the fenced ASID must walk.
class tb_asid_fence_scope_test extends tb_fence_base;
  localparam int ASIDS = 4;
  localparam int GROUPS = 2;
  localparam int FILLERS = 160;
  localparam int ROUNDS = 3;
  localparam int WARM_CORE = 0;
  localparam int LOOKUP_CORE = 1;
  localparam int FILL_GAP = 200;
  localparam int L1_HIT_LATENCY = 2;
  localparam int L2_HIT_BOUND = 8;
  localparam longint unsigned PTE_GLOBAL = 64'h20;
  localparam longint unsigned REGION_2M = 64'h1f_ffff;

  // group 0 is the guest VM, group 1 the host
  int space[GROUPS][ASIDS];
  int filler[GROUPS];
  int other_vm;
  longint unsigned page[GROUPS];
  longint unsigned global_page[GROUPS];
  longint unsigned context_page[GROUPS];
  longint unsigned filler_va[GROUPS][FILLERS];

  // results over every round
  int other_walked;
  int other_count;
  int other_reads_max;
  int global_walked;
  int vm_walked;

  function new(tb_env test_env);
    super.new(test_env);
    other_walked = 0;
    other_count = 0;
    other_reads_max = 0;
    global_walked = 0;
    vm_walked = 0;
  endfunction

  // va mapped in target as in source, the final page moved by offset
  function bit map_alike(int target, int source, longint unsigned va, longint unsigned offset,
                         longint unsigned attr);
    longint unsigned pa = final_gpa(source, va);
    if (pa == NO_ADDRESS) return 1'b0;
    if (dkt_dpi_map(target, va, pa ^ offset, PAGE_4K, attr) != 0) return 1'b0;
    return dkt_dpi_cover(target, va, PAGE_4K, G_RWX) >= 0;
  endfunction

  // a page at one address in every space of the group, global pages at one final page
  function longint unsigned shared_page(int group, longint unsigned attr, bit global_map);
    for (int attempt = 0; attempt < 16; attempt++) begin
      longint unsigned va = dkt_dpi_map_random(space[group][0], PAGE_4K, attr);
      bit mapped = va != NO_ADDRESS;
      if (mapped) mapped = dkt_dpi_cover(space[group][0], va, PAGE_4K, G_RWX) >= 0;
      for (int k = 1; k < ASIDS && mapped; k++)
      mapped = map_alike(space[group][k], space[group][0], va,
                         global_map ? 64'h0 : longint'(k) << 12, attr);
      if (mapped) return va;
    end
    return NO_ADDRESS;
  endfunction

  // filler pages in one 2M region, so that their walks read little
  function void map_fillers(int group);
    longint unsigned first = dkt_dpi_map_random(filler[group], PAGE_4K, VS_RWX);
    longint unsigned base_pa;
    bit mapped;
    check_address(first, "a filler page");
    if (first == NO_ADDRESS) return;
    void'(dkt_dpi_cover(filler[group], first, PAGE_4K, G_RWX));
    base_pa = final_gpa(filler[group], first) & ~REGION_2M;
    for (int i = 0; i < FILLERS; i++) begin
      longint unsigned va = (first & ~REGION_2M) | (longint'(i) << 12);
      filler_va[group][i] = va;
      if (va == first) continue;
      mapped = dkt_dpi_map(filler[group], va, base_pa | (longint'(i) << 12), PAGE_4K, VS_RWX) == 0;
      if (mapped) mapped = dkt_dpi_cover(filler[group], va, PAGE_4K, G_RWX) >= 0;
      if (!mapped) tb_log::error($sformatf("test setup: filler page %h not mapped", va));
    end
  endfunction

  virtual function void build();
    int g;
    int g_other;
    int g_filler;
    int first_asid = next_asid;

    space[0][0] = guest_space(9, 9, PAGE_4K, g);
    for (int k = 1; k < ASIDS; k++) begin
      space[0][k] = dkt_dpi_space(SPACE_VS, 9, g, next_asid++);
      dkt_dpi_set_pool(space[0][k], PAGE_4K);
    end
    for (int k = 0; k < ASIDS; k++) space[1][k] = host_space(9);

    // the second VM reuses the ASID of the first guest space
    g_other  = dkt_dpi_space(SPACE_G, 9, -1, next_vmid++);
    other_vm = dkt_dpi_space(SPACE_VS, 9, g_other, first_asid);
    dkt_dpi_set_pool(other_vm, PAGE_4K);

    filler[0] = guest_space(8, 8, PAGE_4K, g_filler);
    filler[1] = host_space(8);

    for (int group = 0; group < GROUPS; group++) begin
      page[group] = shared_page(group, VS_RWX, 1'b0);
      global_page[group] = shared_page(group, VS_RWX | PTE_GLOBAL, 1'b1);
      context_page[group] = shared_page(group, VS_RWX, 1'b0);
      check_address(page[group], "the fenced page");
      check_address(global_page[group], "a global page");
      check_address(context_page[group], "a context page");
      map_fillers(group);
    end

    if (page[0] != NO_ADDRESS && context_page[0] != NO_ADDRESS) begin
      bit mapped = map_alike(other_vm, space[0][0], page[0], 64'h8000, VS_RWX);
      if (mapped) mapped = map_alike(other_vm, space[0][0], context_page[0], 64'h8000, VS_RWX);
      if (!mapped) tb_log::error("test setup: the pages of the second VM are not mapped");
    end
  endfunction

  function int reads_of(tb_item item);
    int count = 0;
    foreach (env.read_cycle[i])
    if (env.read_cycle[i] >= item.accept_cycle && env.read_cycle[i] <= item.valid_cycle) count++;
    return count;
  endfunction

  function void load(int core, int lookup_space, longint unsigned va, string name);
    void'(send(core, request(lookup_space, va, ACC_LOAD), name));
  endfunction

  // every space of the group walks its pages into the l2 and the walk caches
  task warm(int group);
    for (int k = 0; k < ASIDS; k++) begin
      load(WARM_CORE, space[group][k], page[group] + 64'h40, "warm page");
      load(WARM_CORE, space[group][k], global_page[group] + 64'h40, "warm global page");
      load(WARM_CORE, space[group][k], context_page[group] + 64'h40, "warm context page");
    end
    if (group == 0) begin
      load(WARM_CORE, other_vm, page[0] + 64'h40, "warm page");
      load(WARM_CORE, other_vm, context_page[0] + 64'h40, "warm context page");
    end
    drain("warm-up");
    env.wait_cycles(FILL_GAP);
  endtask

  // The fillers take every L1 entry of the lookup core, which needs at most 127 refills of a
  // 64-entry not-recently-used array. The context page then makes the space current, so the
  // lookup itself meets no context resolve.
  task look_up(int group, int lookup_space, longint unsigned va, string name, output tb_item item,
               output int reads, output longint latency);
    for (int i = 0; i < FILLERS; i++)
      load(LOOKUP_CORE, filler[group], filler_va[group][i] + 64'h10, "filler");
    drain({name, " fillers"});
    load(LOOKUP_CORE, lookup_space, context_page[group] + 64'h18, {name, " context"});
    drain({name, " context"});
    env.wait_cycles(FILL_GAP);

    clear_reads();
    item = send(LOOKUP_CORE, request(lookup_space, va + 64'h2c8, ACC_LOAD), name);
    drain(name);
    reads   = reads_of(item);
    latency = item.valid_cycle - item.accept_cycle;
    tb_log::info($sformatf(
                 "%s: %0d reads, valid %0d cycles after its handshake", name, reads, latency));

    if (reads == 0 && latency <= longint'(L1_HIT_LATENCY))
      tb_log::error($sformatf("test setup: %s was an l1 hit after %0d fillers", name, FILLERS));
    else if (reads == 0 && latency > longint'(L2_HIT_BOUND))
      tb_log::error($sformatf(
                    "%s: an l1 miss that read no memory was valid %0d cycles after its handshake, at most %0d expected",
                    name,
                    latency,
                    L2_HIT_BOUND
                    ));
  endtask

  function string append(string text, longint value);
    return text == "" ? $sformatf("%0d", value) : $sformatf("%s %0d", text, value);
  endfunction

  function string figures(int walked, int count, string reads_text, string cycles_text);
    return $sformatf("%0d of %0d walked again, reads %s, cycles %s", walked, count, reads_text,
                     cycles_text);
  endfunction

  task run_round(int group, req_op_e op, int fenced, string form);
    core_req_t page_fence = fence(space[group][fenced], op, 1'b0, page[group], 1'b0);
    core_req_t global_fence = fence(space[group][fenced], op, 1'b0, global_page[group], 1'b0);
    longint unsigned leaf = leaf_addr(space[group][fenced], page[group]);
    string other_reads = "";
    string other_cycles = "";
    string global_reads = "";
    string global_cycles = "";
    int walked = 0;
    int global_count = 0;
    int global_round_walked = 0;
    tb_item item;
    int reads;
    longint latency;

    warm(group);

    // the fenced asid's leaf changes, so the model requires its new answer
    void'(flip(leaf, PTE_WRITE));
    void'(send(WARM_CORE, page_fence, {form, " page"}));
    drain({form, " page fence"});
    void'(send(WARM_CORE, global_fence, {form, " global page"}));
    drain({form, " global page fence"});

    for (int k = 0; k < ASIDS; k++) begin
      string name = $sformatf("%s on table %0d, table %0d", form, fenced, k);
      look_up(group, space[group][k], page[group], {name, " page"}, item, reads, latency);
      if (k == fenced) begin
        require_walk(item, leaf, form);
        tb_log::measure($sformatf("asid_fence_scope_%s_fenced", form), $sformatf(
                        "%0d reads, %0d cycles", reads, latency));
      end else begin
        other_count++;
        if (reads != 0) begin
          walked++;
          other_walked++;
        end
        if (reads > other_reads_max) other_reads_max = reads;
        other_reads  = append(other_reads, longint'(reads));
        other_cycles = append(other_cycles, latency);
      end

      look_up(group, space[group][k], global_page[group], {name, " global page"}, item, reads,
              latency);
      global_count++;
      if (reads != 0) begin
        global_round_walked++;
        global_walked++;
      end
      global_reads  = append(global_reads, longint'(reads));
      global_cycles = append(global_cycles, latency);
    end

    tb_log::measure($sformatf("asid_fence_scope_%s_other_asids", form), figures(
                    walked, ASIDS - 1, other_reads, other_cycles));
    tb_log::measure($sformatf("asid_fence_scope_%s_global", form), figures(
                    global_round_walked, global_count, global_reads, global_cycles));

    if (group == 0) begin
      look_up(0, other_vm, page[0], {form, " second vm page"}, item, reads, latency);
      if (reads != 0) vm_walked++;
      tb_log::measure($sformatf("asid_fence_scope_%s_other_vmid", form), figures(
                      int'(reads != 0), 1, $sformatf("%0d", reads), $sformatf("%0d", latency)));
    end
  endtask

  virtual task body();
    quiet_memory(2);
    env.log_reads = 1'b1;

    for (int group = 0; group < GROUPS; group++) begin
      for (int i = 0; i < FILLERS; i++)
      load(WARM_CORE, filler[group], filler_va[group][i] + 64'h8, "warm filler");
      drain("filler warm-up");
    end

    run_round(0, OP_SFENCE_VMA, 0, "sfence_vma_v1");
    run_round(0, OP_HFENCE_VVMA, 2, "hfence_vvma");
    run_round(1, OP_SFENCE_VMA, 1, "sfence_vma_v0");

    tb_log::measure("asid_fence_scope_other_asids_walked_again", $sformatf(
                    "%0d of %0d, %0d reads at most", other_walked, other_count, other_reads_max));
    tb_log::measure("asid_fence_scope_global_walked_again", $sformatf(
                    "%0d of %0d", global_walked, ROUNDS * ASIDS));
    tb_log::measure("asid_fence_scope_other_vmid_walked_again", $sformatf(
                    "%0d of %0d", vm_walked, ROUNDS - 1));
  endtask
endclass
