// context fences swept over the walk-cache fills of a walk whose table path changes
class tb_fence_walk_cache_test extends tb_fence_base;
  localparam int FORMS = 11;
  localparam int GROUP = 3;
  localparam int LEAD = 2;
  localparam int TAIL = 24;
  localparam int SETTLE = 40;

  typedef enum int {
    MOVE_VS_POINTER,
    MOVE_G_LEAF,
    MOVE_HOST_POINTER
  } move_e;

  typedef struct {
    req_op_e op;
    move_e move;
    bit rs1_x0;
    bit rs2_x0;
    bit broadcast;
  } form_t;

  form_t forms[FORMS];
  int vs;
  int g;
  int host;
  longint unsigned page[FORMS];
  longint unsigned neighbour[FORMS];
  longint unsigned spare[FORMS][2];
  int group;
  longint passes;
  longint between[FORMS];
  int cold_reads[FORMS];
  longint cold_answer[FORMS];

  function form_t make(req_op_e op, move_e move, bit rs1_x0, bit rs2_x0, bit broadcast = 1'b0);
    form_t form;
    form.op = op;
    form.move = move;
    form.rs1_x0 = rs1_x0;
    form.rs2_x0 = rs2_x0;
    form.broadcast = broadcast;
    return form;
  endfunction

  function new(tb_env test_env);
    super.new(test_env);
    group = -1;
    passes = 0;
    forms = '{
        make(OP_HFENCE_VVMA, MOVE_VS_POINTER, 1, 1),
        make(OP_HFENCE_VVMA, MOVE_VS_POINTER, 1, 0),
        make(OP_SFENCE_VMA, MOVE_VS_POINTER, 1, 0),
        make(OP_HFENCE_VVMA, MOVE_VS_POINTER, 1, 0, 1),
        make(OP_HFENCE_GVMA, MOVE_G_LEAF, 1, 1),
        make(OP_HFENCE_GVMA, MOVE_G_LEAF, 1, 0),
        make(OP_HFENCE_GVMA, MOVE_G_LEAF, 0, 0),
        make(OP_HFENCE_GVMA, MOVE_G_LEAF, 0, 1),
        make(OP_HFENCE_GVMA, MOVE_G_LEAF, 0, 0, 1),
        make(OP_SFENCE_VMA, MOVE_HOST_POINTER, 1, 1),
        make(OP_SFENCE_VMA, MOVE_HOST_POINTER, 1, 0)
    };
    foreach (between[f]) between[f] = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("group=%d", group));
  endfunction

  function bit selected(int f);
    return group < 0 || f / GROUP == group;
  endfunction

  function int space_of(int f);
    return forms[f].move == MOVE_HOST_POINTER ? host : vs;
  endfunction

  // host page of a fresh data page, later used as a table page
  function longint unsigned fresh_page(int space);
    longint unsigned va = dkt_dpi_map_random(space, PAGE_4K, space == g ? G_RWX : VS_RWX);
    check_address(va, "a spare table page");
    if (va == NO_ADDRESS) return NO_ADDRESS;
    return final_gpa(space, va) & ~64'hfff;
  endfunction

  virtual function void build();
    int mode = $test$plusargs("sv39") ? 8 : 9;
    vs   = guest_space(mode, mode, PAGE_4K, g);
    host = host_space(mode);
    foreach (page[f]) begin
      int space = space_of(f);
      page[f] = dkt_dpi_map_random(space, PAGE_4K, VS_RWX);
      check_address(page[f], "a raced page");
      if (page[f] == NO_ADDRESS) continue;
      if (space == vs) void'(dkt_dpi_cover(vs, page[f], PAGE_4K, G_RWX));
      neighbour[f] = page[f] ^ 64'h1000;
      if (dkt_dpi_map(
              space, neighbour[f], final_gpa(space, page[f]) ^ 64'h1000, PAGE_4K, VS_RWX
          ) != 0)
        tb_log::error("test setup: neighbour page");
      if (space == vs) void'(dkt_dpi_cover(vs, neighbour[f], PAGE_4K, G_RWX));
      if (forms[f].move == MOVE_G_LEAF && dkt_dpi_leaf_level(g, table_gpa(f)) != 0)
        tb_log::error("test setup: the leaf table page has a g superpage leaf");

      // a vs table page needs a guest-physical page, the others a host page
      for (int k = 0; k < 2; k++)
      spare[f][k] = forms[f].move == MOVE_VS_POINTER ? dkt_dpi_map_random(g, PAGE_4K, G_RWX) :
          fresh_page(forms[f].move == MOVE_G_LEAF ? g : host);
    end
  endfunction

  // guest-physical address of the vs leaf table of a page
  function longint unsigned table_gpa(int f);
    return (dkt_dpi_peek(dkt_dpi_pte_addr(vs, page[f], 1)) >> PTE_PPN_LSB &
            ((64'h1 << PPN_W) - 1)) << 12;
  endfunction

  // the entry whose change moves the leaf table
  function longint unsigned moved_entry(int f);
    if (forms[f].move == MOVE_G_LEAF) return leaf_addr(g, table_gpa(f));
    return dkt_dpi_pte_addr(space_of(f), page[f], 1);
  endfunction

  function core_req_t form_fence(int f);
    longint unsigned address = forms[f].op == OP_HFENCE_GVMA ? table_gpa(f) >> 2 : page[f];
    return fence(
        space_of(f), forms[f].op, forms[f].rs1_x0, address, forms[f].rs2_x0, forms[f].broadcast
    );
  endfunction

  // a wider fence of the same kind clears the walk caches of the space
  function core_req_t wide_fence(int f);
    if (forms[f].move == MOVE_G_LEAF) return fence(vs, OP_HFENCE_GVMA, 1, 0, 0);
    return fence(
        space_of(f), forms[f].move == MOVE_HOST_POINTER ? OP_SFENCE_VMA : OP_HFENCE_VVMA, 1, 0, 1
    );
  endfunction

  function longint unsigned ppn_of(longint unsigned entry);
    return dkt_dpi_peek(entry) >> PTE_PPN_LSB & ((64'h1 << PPN_W) - 1);
  endfunction

  function longint unsigned with_ppn(longint unsigned entry, longint unsigned address);
    longint unsigned mask = ((64'h1 << PPN_W) - 1) << PTE_PPN_LSB;
    return (dkt_dpi_peek(entry) & ~mask) | ((address >> 12) << PTE_PPN_LSB);
  endfunction

  // copies the leaf table onto a spare page with both leaves changed, then moves the path onto it
  function int move_table(int f);
    longint unsigned entry = moved_entry(f);
    longint unsigned current = ppn_of(entry) << 12;
    longint unsigned target;
    longint unsigned from;
    longint unsigned to;
    longint unsigned slot;

    target = spare[f][0] == current ? spare[f][1] : spare[f][0];
    from = current;
    to = target;
    if (forms[f].move == MOVE_VS_POINTER) begin
      from = final_gpa(g, current);
      to   = final_gpa(g, target);
    end
    for (int i = 0; i < 512; i++) begin
      longint unsigned word = dkt_dpi_peek(from + 64'(8 * i));
      if (dkt_dpi_peek(to + 64'(8 * i)) != word) dkt_dpi_poke(to + 64'(8 * i), word);
    end
    slot = to + ((page[f] >> 9) & 64'hff8);
    dkt_dpi_poke(slot, dkt_dpi_peek(slot) ^ PTE_WRITE);
    slot = to + ((neighbour[f] >> 9) & 64'hff8);
    dkt_dpi_poke(slot, dkt_dpi_peek(slot) ^ PTE_WRITE);
    dkt_dpi_poke(entry, with_ppn(entry, target));
    return dkt_dpi_version();
  endfunction

  function longint first_read(longint unsigned addr, longint from);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == addr && env.read_cycle[i] >= from) return env.read_cycle[i];
    return -1;
  endfunction

  function int reads_between(longint first, longint last);
    int count = 0;
    foreach (env.read_cycle[i])
    if (env.read_cycle[i] >= first && env.read_cycle[i] <= last) count++;
    return count;
  endfunction

  task prepare(int f, string name);
    env.wait_cycles(SETTLE);
    void'(send(0, wide_fence(f), {name, " wide clean-up"}));
    drain({name, " wide clean-up"});
    void'(send(0, form_fence(f), {name, " clean-up"}));
    drain({name, " clean-up"});
    clear_reads();
  endtask

  // an unfenced walk gives the read of the moved entry and the answer
  task timing(int f, output longint moved_read, output longint answer);
    string  name = $sformatf("%s timing", fence_name(form_fence(f)));
    tb_item walk;

    prepare(f, name);
    walk = send(1, request(space_of(f), page[f] + 64'h40, ACC_LOAD), {name, " walk"});
    drain(name);
    moved_read = first_read(moved_entry(f), walk.accept_cycle);
    if (moved_read >= 0) moved_read -= walk.accept_cycle;
    answer = walk.valid_cycle - walk.accept_cycle;
    cold_reads[f] = reads_between(walk.accept_cycle, walk.valid_cycle);
    cold_answer[f] = answer;
    if (moved_read < 0)
      tb_log::error($sformatf("test setup: %s did not read %h", name, moved_entry(f)));
  endtask

  task pass(int f, int offset);
    int space = space_of(f);
    longint unsigned entry = moved_entry(f);
    core_req_t fence_req = form_fence(f);
    string name = $sformatf("%s offset %0d", fence_name(fence_req), offset);
    tb_item walk;
    tb_item fence_item;
    tb_item neighbour_lookup;
    tb_item page_lookup;
    longint start;
    longint effect;
    int version;

    prepare(f, name);
    start = env.cycle + 4;
    walk = send_at(1, request(space, page[f] + 64'h40, ACC_LOAD), {name, " walk"}, start);
    fence_item = send_at(3, fence_req, name, start + longint'(offset));

    // the move lands once the walk has read the old path, or two cycles ahead of the fence
    version = -1;
    while (version < 0 && !env.hung) begin
      @(posedge env.vif.clk);
      if (first_read(entry, start) >= 0 || env.cycle + 2 >= start + longint'(offset))
        version = move_table(f);
    end
    drain(name);
    if (fence_item.accept_cycle < 0 || walk.valid_cycle < 0) return;

    // the walk had made every read of its cold walk and not yet answered when the fence took effect
    effect = fence_item.accept_cycle + 2;
    if (reads_between(
            walk.accept_cycle, effect
        ) >= cold_reads[f] && effect < walk.accept_cycle + cold_answer[f])
      between[f]++;

    // the neighbour was never looked up since the clean-up, so it walks and must reach the new table
    clear_reads();
    neighbour_lookup =
        send(5, request(space, neighbour[f] + 64'h80, ACC_LOAD), {name, " neighbour"});
    page_lookup = send(1, request(space, page[f] + 64'h80, ACC_LOAD), {name, " page again"});
    drain({name, " after"});
    require_walk(neighbour_lookup, leaf_addr(space, neighbour[f]), {name, " neighbour"});
    if (is_old(neighbour_lookup, version))
      tb_log::error($sformatf("%s: the neighbour page was translated through the old table", name));
    if (is_old(page_lookup, version))
      tb_log::error($sformatf("%s: the walked page was translated through the old table", name));
    passes++;
  endtask

  virtual task body();
    quiet_memory(3);
    env.log_reads = 1'b1;
    foreach (forms[f]) begin
      longint moved_read;
      longint answer;
      if (!selected(f) || env.hung) continue;

      // the first timing pass settles the g-tlb that earlier passes left warm
      timing(f, moved_read, answer);
      timing(f, moved_read, answer);
      tb_log::info($sformatf(
                   "%s: moved entry read %0d and answer %0d cycles after the request",
                   fence_name(
                       form_fence(f)
                   ),
                   moved_read,
                   answer
                   ));
      if (moved_read < 0) continue;
      for (
          longint offset = moved_read - longint'(LEAD);
          offset <= answer + longint'(TAIL) && !env.hung;
          offset++
      )
      pass(f, int'(offset));
      if (between[f] == 0)
        tb_log::error($sformatf(
                      "%s: no fence took effect between the last read and the answer",
                      fence_name(
                          form_fence(f)
                      )
                      ));
    end
    tb_log::measure("fence_walk_cache_passes", $sformatf("%0d", passes));
    foreach (forms[f])
      if (selected(f))
        tb_log::measure($sformatf("fence_walk_cache_between_%0d", f), $sformatf("%0d", between[f]));
  endtask
endclass
