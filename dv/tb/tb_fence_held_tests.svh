// A core holds a translation response back while a fence lands a few cycles before or after
// the response became valid. +group=k picks the sweep: 0 and 1 the local forms, 2 and 3 the
// broadcast forms, 4 page sizes and sources over an active g stage, 5 the same over a bare g
// stage and for the host, 6 held responses that the fence does not cover.
class tb_fence_held_test extends tb_fence_base;
  localparam int HOLD = 48;
  localparam int ATTEMPTS = 3;
  localparam int LOWEST = -4;
  localparam int HIGHEST = 2;

  // sources of the held response
  localparam int FROM_L1 = 0;
  localparam int FROM_L2 = 1;
  localparam int FROM_WALK = 2;
  localparam int FROM_IDENTITY = 3;

  // shapes
  localparam int GUEST_4K = 0;
  localparam int BARE_4K = 1;
  localparam int HOST_4K = 2;
  localparam int GUEST_64K = 3;
  localparam int GUEST_2M = 4;
  localparam int GUEST_1G = 5;
  localparam int BARE_64K = 6;
  localparam int BARE_2M = 7;
  localparam int BARE_1G = 8;
  localparam int HOST_2M = 9;
  localparam int HOST_1G = 10;
  localparam int OTHER_VM = 11;
  localparam int OTHER_ASID = 12;
  localparam int OTHER_HOST = 13;
  localparam int SHAPES = 14;
  localparam int POOL = 224;

  // fence forms, sfence.vma takes virt from the space
  localparam int GVMA_ALL = 0;
  localparam int GVMA_VMID = 1;
  localparam int GVMA_GPA = 2;
  localparam int GVMA_GPA_VMID = 3;
  localparam int VVMA_ALL = 4;
  localparam int VVMA_VA = 5;
  localparam int VVMA_ASID = 6;
  localparam int VVMA_VA_ASID = 7;
  localparam int SFENCE_ALL = 8;
  localparam int SFENCE_VA = 9;
  localparam int SFENCE_ASID = 10;
  localparam int SFENCE_VA_ASID = 11;
  localparam int FORMS = 12;

  typedef struct {
    bit host;
    int g_mode;
    int vs_mode;
    int size;
  } shape_t;

  typedef struct {
    int fence_shape;
    int form;
    bit broadcast;
    int held_shape;
    int source;
    bit covered;
  } case_t;

  int group;
  tb_stall_watch watch;
  shape_t shapes[SHAPES];
  int space[SHAPES];
  int g_space[SHAPES];
  int pool_size[SHAPES];
  longint unsigned pool[SHAPES][POOL];
  int used[SHAPES];
  int passes;

  // results
  int reached[string];
  int held_old;
  int waited_uncovered;
  int answered_uncovered;
  longint release_worst;

  function new(tb_env test_env);
    super.new(test_env);
    group = 0;
    passes = 0;
    held_old = 0;
    waited_uncovered = 0;
    answered_uncovered = 0;
    release_worst = 0;
    shapes = '{
        shape(0, 8, 8, PAGE_4K),
        shape(0, 0, 8, PAGE_4K),
        shape(1, 0, 8, PAGE_4K),
        shape(0, 9, 9, PAGE_64K),
        shape(0, 8, 8, PAGE_2M),
        shape(0, 9, 9, PAGE_1G),
        shape(0, 0, 9, PAGE_64K),
        shape(0, 0, 8, PAGE_2M),
        shape(0, 0, 9, PAGE_1G),
        shape(1, 0, 9, PAGE_2M),
        shape(1, 0, 9, PAGE_1G),
        shape(0, 8, 8, PAGE_4K),
        shape(0, 8, 8, PAGE_4K),
        shape(1, 0, 8, PAGE_4K)
    };
    foreach (used[s]) begin
      used[s] = 0;
      pool_size[s] = 0;
    end
  endfunction

  function shape_t shape(bit host, int g_mode, int vs_mode, int size);
    shape_t value;
    value.host = host;
    value.g_mode = g_mode;
    value.vs_mode = vs_mode;
    value.size = size;
    return value;
  endfunction

  function case_t make_case(int fence_shape, int form, bit broadcast, int held_shape, int source,
                            bit covered);
    case_t value;
    value.fence_shape = fence_shape;
    value.form = form;
    value.broadcast = broadcast;
    value.held_shape = held_shape;
    value.source = source;
    value.covered = covered;
    return value;
  endfunction

  virtual function void configure();
    void'($value$plusargs("group=%d", group));
  endfunction

  function int shift_of(int size);
    case (size)
      PAGE_64K: return 16;
      PAGE_2M:  return 21;
      PAGE_1G:  return 30;
      default:  return 12;
    endcase
  endfunction

  // pages needed by each shape in this group, three per pass for the walk twins
  function void size_pools();
    case (group)
      0, 2: pool_size[GUEST_4K] = POOL;
      1, 3: begin
        pool_size[GUEST_4K] = 64;
        pool_size[BARE_4K]  = 96;
        pool_size[HOST_4K]  = 96;
      end
      4: begin
        pool_size[GUEST_4K]  = 64;
        pool_size[GUEST_64K] = 64;
        pool_size[GUEST_2M]  = 64;
        pool_size[GUEST_1G]  = 64;
      end
      5: begin
        pool_size[BARE_4K]  = 64;
        pool_size[BARE_64K] = 64;
        pool_size[BARE_2M]  = 64;
        pool_size[BARE_1G]  = 64;
        pool_size[HOST_4K]  = 64;
        pool_size[HOST_2M]  = 64;
        pool_size[HOST_1G]  = 64;
      end
      default: begin
        pool_size[GUEST_4K]   = 96;
        pool_size[BARE_4K]    = 32;
        pool_size[HOST_4K]    = 64;
        pool_size[OTHER_VM]   = 32;
        pool_size[OTHER_ASID] = 32;
        pool_size[OTHER_HOST] = 32;
      end
    endcase
  endfunction

  // a leaf and two neighbours in its leaf table, each of its own g leaf of the same size
  function longint unsigned map_twins(int s);
    int shift = shift_of(shapes[s].size);
    bit g_active = !shapes[s].host && shapes[s].g_mode != 0;
    for (int attempt = 0; attempt < 32; attempt++) begin
      longint unsigned base = dkt_dpi_map_random(space[s], shapes[s].size, VS_RWX);
      longint unsigned target;
      bit fits = 1'b1;
      if (base == NO_ADDRESS) break;
      if (g_active && dkt_dpi_cover(space[s], base, shapes[s].size, G_RWX) < 0) continue;
      target = final_gpa(space[s], base);
      for (int i = 1; i <= 2 && fits; i++) begin
        longint unsigned va = base ^ (64'(i) << shift);
        if (dkt_dpi_map(space[s], va, target ^ (64'(i) << shift), shapes[s].size, VS_RWX) != 0)
          fits = 1'b0;
        else if (g_active && dkt_dpi_cover(space[s], va, shapes[s].size, G_RWX) < 0) fits = 1'b0;
      end
      if (fits) return base;
    end
    return NO_ADDRESS;
  endfunction

  virtual function void build();
    size_pools();
    foreach (shapes[s]) begin
      g_space[s] = -1;
      if (pool_size[s] == 0) continue;
      if (s == OTHER_ASID) begin
        space[s] = dkt_dpi_space(SPACE_VS, shapes[s].vs_mode, g_space[GUEST_4K], next_asid++);
        dkt_dpi_set_pool(space[s], PAGE_4K);
        g_space[s] = g_space[GUEST_4K];
      end else if (shapes[s].host) begin
        space[s] = host_space(shapes[s].vs_mode);
      end else begin
        space[s] = guest_space(shapes[s].g_mode, shapes[s].vs_mode, PAGE_4K, g_space[s]);
      end
      for (int i = 0; i < pool_size[s]; i++) begin
        pool[s][i] = map_twins(s);
        check_address(pool[s][i], $sformatf("a page of shape %0d", s));
      end
    end
  endfunction

  function longint unsigned fresh(int s);
    longint unsigned page;
    if (used[s] >= pool_size[s]) begin
      tb_log::error($sformatf("test setup: shape %0d has no unused page left", s));
      return pool[s][0];
    end
    page = pool[s][used[s]];
    used[s]++;
    return page;
  endfunction

  function longint unsigned twin(int s, longint unsigned base, int i);
    return base ^ (64'(i) << shift_of(shapes[s].size));
  endfunction

  function string shape_name(int s);
    core_req_t context_req = request(space[s], 0, ACC_LOAD);
    string name;
    if (shapes[s].host) name = $sformatf("host %s", mode_name(shapes[s].vs_mode, 1'b0));
    else
      name = $sformatf(
          "%s over %s vmid %0d",
          mode_name(
              shapes[s].vs_mode, 1'b0
          ),
          mode_name(
              shapes[s].g_mode, 1'b1
          ),
          context_req.hgatp.id
      );
    if (s == OTHER_ASID) name = {name, " other asid"};
    return {name, " ", size_name(shapes[s].size)};
  endfunction

  function string source_name(int source);
    case (source)
      FROM_L1:   return "l1 hit";
      FROM_L2:   return "l2 hit";
      FROM_WALK: return "walk";
      default:   return "identity";
    endcase
  endfunction

  // an address inside the page, another 4K page of it when the page is larger
  function longint unsigned fence_address(int s, longint unsigned page);
    return page + (shapes[s].size == PAGE_4K ? 64'h40 : 64'h3040);
  endfunction

  function core_req_t form_fence(int s, int form, longint unsigned page, bit broadcast);
    longint unsigned va = fence_address(s, page);
    req_op_e op = form < VVMA_ALL ? OP_HFENCE_GVMA : (form < SFENCE_ALL ? OP_HFENCE_VVMA : OP_SFENCE_VMA);
    int operands = form % 4;
    longint unsigned rs1 = op == OP_HFENCE_GVMA ? final_gpa(space[s], va) >> 2 : va;
    bit rs1_x0 = op == OP_HFENCE_GVMA ? operands < 2 : operands == 0 || operands == 2;
    bit rs2_x0 = op == OP_HFENCE_GVMA ? operands == 0 || operands == 2 : operands < 2;
    return fence(space[s], op, rs1_x0, rs1, rs2_x0, broadcast);
  endfunction

  function core_req_t identity(bit virt);
    core_req_t req = '0;
    req.op = OP_TRANSLATE;
    req.rs1 = 64'h0000_0123_4567_8000;
    req.access = ACC_LOAD;
    req.priv_s = 1'b1;
    req.virt = virt;
    return req;
  endfunction

  // flips write on the leaf of va, on every entry of a napot range, after checking that the
  // fence covers the change
  function int flip_leaf(int s, longint unsigned va, core_req_t fence_req);
    longint unsigned addr = leaf_addr(space[s], va);
    longint unsigned first = addr;
    int count = 1;
    if (addr == NO_ADDRESS) begin
      tb_log::error("test setup: no leaf to change");
      return dkt_dpi_version();
    end
    if ((dkt_dpi_peek(addr) & PTE_NAPOT) != 0) begin
      first = addr & ~64'h7f;
      count = 16;
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned entry = first + 64'(8 * k);
      if (dkt_dpi_covers(pack_request(fence_req), entry, dkt_dpi_peek(entry) ^ PTE_WRITE) == 0)
        tb_log::error($sformatf(
                      "test setup: %s does not cover the change at %h", fence_name(fence_req), entry
                      ));
      dkt_dpi_poke(entry, dkt_dpi_peek(entry) ^ PTE_WRITE);
    end
    return dkt_dpi_version();
  endfunction

  function bit read_since(longint unsigned addr, longint from);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == (addr & ~64'h7) && env.read_cycle[i] >= from) return 1'b1;
    return 1'b0;
  endfunction

  function bit reads_between(longint from, longint to);
    foreach (env.read_cycle[i])
    if (env.read_cycle[i] >= from && env.read_cycle[i] <= to) return 1'b1;
    return 1'b0;
  endfunction

  // holder, fencing core, warming core and probing core, the holder above and below the fencer
  function void pick_cores(output int holder, output int fencer, output int warm, output int probe);
    int table_cores[6][4] = '{
        '{6, 1, 2, 5},
        '{1, 6, 5, 2},
        '{7, 0, 3, 4},
        '{0, 7, 4, 3},
        '{3, 4, 0, 7},
        '{4, 3, 7, 0}
    };
    int row = passes % 6;
    holder = table_cores[row][0];
    fencer = table_cores[row][1];
    warm   = table_cores[row][2];
    probe  = table_cores[row][3];
  endfunction

  // The held lookup is set up to come from its source, and its handshake-to-valid time is
  // measured on a lookup in the same state. The probing and holding cores first use the context
  // on a neighbour page, so that neither waits for a context resolve.
  task prepare(case_t c, core_req_t lookup, longint unsigned base, int holder, int warm, int probe,
               string name, output longint latency);
    tb_item measured;
    core_req_t twin_lookup;
    latency = 2;
    case (c.source)
      FROM_L1: begin
        void'(send(holder, lookup, {name, " warm"}));
        drain({name, " warm-up"});
        measured = send(holder, lookup, {name, " probe"});
        drain({name, " probe"});
        latency = measured.valid_cycle - measured.accept_cycle;
        if (latency != 2)
          tb_log::error($sformatf(
                        "%s: an l1 hit in an idle block valid %0d cycles after its handshake, 2 expected",
                        name,
                        latency
                        ));
      end
      FROM_L2: begin
        twin_lookup = lookup;
        twin_lookup.rs1 = twin(c.held_shape, base, 1) + (lookup.rs1 & 64'hfff);
        void'(send(warm, lookup, {name, " warm"}));
        drain({name, " warm-up"});
        void'(send(probe, twin_lookup, {name, " context"}));
        void'(send(holder, twin_lookup, {name, " context"}));
        drain({name, " context"});
        env.wait_cycles(20);
        clear_reads();
        measured = send(probe, lookup, {name, " probe"});
        drain({name, " probe"});
        latency = measured.valid_cycle - measured.accept_cycle;
        if (env.read_addr.size() != 0 || latency > 8)
          tb_log::error($sformatf(
                        "%s: an l1 miss on a page in the l2 read memory %0d times and was valid %0d cycles after its handshake, at most 8 with no read expected",
                        name,
                        env.read_addr.size(),
                        latency
                        ));
      end
      FROM_WALK: begin
        twin_lookup = lookup;
        twin_lookup.rs1 = twin(c.held_shape, base, 0) + (lookup.rs1 & 64'hfff);
        void'(send(warm, twin_lookup, {name, " warm"}));
        drain({name, " warm-up"});
        void'(send(probe, twin_lookup, {name, " context"}));
        void'(send(holder, twin_lookup, {name, " context"}));
        drain({name, " context"});
        env.wait_cycles(20);
        clear_reads();
        twin_lookup.rs1 = twin(c.held_shape, base, 1) + (lookup.rs1 & 64'hfff);
        measured = send(probe, twin_lookup, {name, " probe"});
        drain({name, " probe"});
        env.wait_cycles(20);
        latency = measured.valid_cycle - measured.accept_cycle;
        if (env.read_addr.size() == 0)
          tb_log::error($sformatf("%s: the probe of a cold page read no memory", name));
      end
      default: ;
    endcase
  endtask

  // One pass: the holder's lookup becomes valid in cycle v and the fence is handshaken in cycle
  // v + aimed. The offset seen is returned.
  task pass(case_t c, int aimed, output longint offset);
    int holder;
    int fencer;
    int warm;
    int probe;
    longint unsigned base;
    longint unsigned target;
    longint unsigned fenced;
    core_req_t fence_req;
    core_req_t lookup;
    tb_item held;
    tb_item fence_item;
    tb_item after[$];
    longint latency;
    longint start;
    longint handshake;
    longint hold_end;
    longint released;
    int version;
    bit at_effect;
    bit flipped;
    string name;

    pick_cores(holder, fencer, warm, probe);
    passes++;
    if (c.source == FROM_IDENTITY) begin
      base   = 0;
      target = 0;
      lookup = identity(!shapes[c.held_shape].host);
    end else begin
      base   = fresh(c.held_shape);
      target = c.source == FROM_WALK ? twin(c.held_shape, base, 2) : base;
      lookup = request(space[c.held_shape], target + 64'h1c8, ACC_LOAD);
    end
    fenced = c.covered ? target : fresh(c.fence_shape);
    fence_req = form_fence(c.fence_shape, c.form, fenced, c.broadcast);
    name = $sformatf(
        "%s on %s, %s held on core %0d from %s%s, fence on core %0d at %0d",
        fence_name(
            fence_req
        ),
        shape_name(
            c.fence_shape
        ),
        c.covered ? "covered" : "uncovered",
        holder,
        c.covered ? "" : {shape_name(
            c.held_shape
        ), " "},
        source_name(
            c.source
        ),
        fencer,
        aimed
    );

    // the fenced page is in the arrays when it is not the held one
    if (!c.covered) begin
      void'(send(
          warm, request(space[c.fence_shape], fenced + 64'h88, ACC_LOAD), {name, " fenced page"}
      ));
      drain({name, " fenced page"});
    end
    prepare(c, lookup, base, holder, warm, probe, name, latency);

    flipped = 1'b0;
    if (!c.covered || c.source != FROM_WALK) begin
      version = flip_leaf(c.fence_shape, fenced, fence_req);
      flipped = 1'b1;
    end
    clear_reads();
    env.cores[holder].ready_percent = 0;
    start = env.cycle + 4;
    handshake = start + latency + longint'(aimed);
    held = send_at(holder, lookup, {name, " held"}, start);
    fence_item = send_at(fencer, fence_req, name, handshake);

    // a walked response carries the old leaf when the change lands after the leaf read
    while (!flipped && !env.hung) begin
      if (read_since(
              leaf_addr(space[c.fence_shape], fenced), start
          ) || env.cycle >= handshake - 3) begin
        version = flip_leaf(c.fence_shape, fenced, fence_req);
        flipped = 1'b1;
      end else begin
        @(posedge env.vif.clk);
      end
    end

    while ((held.valid_cycle < 0 || fence_item.accept_cycle < 0) && !env.hung &&
           env.cycle < start + env.response_bound())
      @(posedge env.vif.clk);
    if (held.valid_cycle < 0 || fence_item.accept_cycle < 0) begin
      tb_log::error($sformatf("%s: held lookup or fence not answered within the bound", name));
      env.cores[holder].ready_percent = 100;
      drain(name);
      offset = -1000;
      return;
    end
    offset = fence_item.accept_cycle - held.valid_cycle;
    at_effect = held.valid_cycle <= fence_item.accept_cycle + 2;
    hold_end = (held.valid_cycle > fence_item.accept_cycle ? held.valid_cycle :
                fence_item.accept_cycle) + longint'(HOLD);
    while (env.cycle < hold_end && !env.hung) @(posedge env.vif.clk);

    if (c.covered && at_effect && fence_item.valid_cycle >= 0)
      tb_log::error($sformatf(
                    "%s: fence handshaken in cycle %0d answered in cycle %0d while core %0d held a covered response valid since cycle %0d",
                    name,
                    fence_item.accept_cycle,
                    fence_item.valid_cycle,
                    holder,
                    held.valid_cycle
                    ));
    if (!c.covered && at_effect) begin
      if (fence_item.valid_cycle >= 0) answered_uncovered++;
      else waited_uncovered++;
    end

    env.cores[holder].ready_percent = 100;
    released = env.cycle + 1;
    drain(name);
    if (!held.answered || !fence_item.answered) return;

    if (c.covered && at_effect && fence_item.valid_cycle <= held.answer_cycle)
      tb_log::error($sformatf(
                    "%s: fence valid in cycle %0d, the covered response valid since cycle %0d accepted in cycle %0d",
                    name,
                    fence_item.valid_cycle,
                    held.valid_cycle,
                    held.answer_cycle
                    ));
    if (c.covered && is_old(held, version) && held.answer_cycle >= fence_item.answer_cycle)
      tb_log::error($sformatf(
                    "%s: old translation accepted in cycle %0d, the fence response in cycle %0d",
                    name,
                    held.answer_cycle,
                    fence_item.answer_cycle
                    ));
    if (fence_item.valid_cycle >= released) begin
      if (fence_item.valid_cycle - released > release_worst)
        release_worst = fence_item.valid_cycle - released;
      if (fence_item.valid_cycle - released > env.response_bound())
        tb_log::error($sformatf(
                      "%s: answered %0d cycles after ready rose, past the response bound",
                      name,
                      fence_item.valid_cycle - released
                      ));
    end
    if (c.covered && is_old(held, version)) held_old++;

    // the fenced page seen after the answer
    foreach (env.cores[k])
      if (k == holder || k == fencer || k == warm)
        after.push_back(
            send(k, request(space[c.fence_shape], fenced + 64'h2f0, ACC_LOAD), {name, " after"}));
    drain({name, " after"});
    foreach (after[i])
      if (is_old(after[i], version))
        tb_log::error($sformatf(
                      "%s: core %0d looked the page up after the fence was answered and saw the old tables",
                      name,
                      after[i].core
                      ));
    tb_log::info($sformatf(
                 "%s: held valid in cycle %0d, fence handshake %0d (offset %0d), held accepted %0d, fence valid %0d, held answer %s",
                 name,
                 held.valid_cycle,
                 fence_item.accept_cycle,
                 offset,
                 held.answer_cycle,
                 fence_item.valid_cycle,
                 is_old(
                     held, version
                 ) ? "old" : "current"
                 ));
  endtask

  // offsets of -2 to 2 must be met exactly, earlier ones need only land before the response
  task aim(case_t c, int aimed);
    longint offset = -1000;
    int tries = aimed >= -2 ? ATTEMPTS : 1;
    for (int attempt = 0; attempt < tries && !env.hung; attempt++) begin
      pass(c, aimed, offset);
      if (offset == longint'(aimed)) break;
    end
    if (env.hung) return;
    if (aimed >= -2 && offset != longint'(aimed)) begin
      tb_log::error($sformatf(
                    "%s on %s, %s: fence handshake %0d cycles from the held response not met in %0d attempts, last %0d",
                    fence_name(
                        form_fence(c.fence_shape, c.form, pool[c.fence_shape][0], c.broadcast)
                    ),
                    shape_name(
                        c.fence_shape
                    ),
                    source_name(
                        c.source
                    ),
                    aimed,
                    ATTEMPTS,
                    offset
                    ));
    end else begin
      string key = $sformatf("%s %0d", source_name(c.source), offset < -2 ? -3 : offset);
      if (!reached.exists(key)) reached[key] = 0;
      reached[key]++;
    end
  endtask

  task sweep(case_t c);
    for (int aimed = LOWEST; aimed <= HIGHEST && !env.hung; aimed++) aim(c, aimed);
  endtask

  task forms_group(bit broadcast, bit second);
    if (!second) begin
      for (int form = 0; form < SFENCE_ASID; form++)
      sweep(make_case(GUEST_4K, form, broadcast, GUEST_4K, FROM_L1, 1));
      return;
    end
    for (int form = SFENCE_ASID; form < FORMS; form++)
      sweep(make_case(GUEST_4K, form, broadcast, GUEST_4K, FROM_L1, 1));
    sweep(make_case(BARE_4K, GVMA_VMID, broadcast, BARE_4K, FROM_L1, 1));
    sweep(make_case(BARE_4K, GVMA_GPA, broadcast, BARE_4K, FROM_L1, 1));
    sweep(make_case(BARE_4K, GVMA_GPA_VMID, broadcast, BARE_4K, FROM_L1, 1));
    for (int form = SFENCE_ALL; form < FORMS; form++)
      sweep(make_case(HOST_4K, form, broadcast, HOST_4K, FROM_L1, 1));
  endtask

  // every source of the shapes, each offset with its own form
  task shapes_group(int list[$], int guest_forms[$], int host_forms[$]);
    foreach (list[i]) begin
      int s = list[i];
      for (int source = FROM_L1; source <= FROM_WALK; source++)
      for (int aimed = -3; aimed <= HIGHEST && !env.hung; aimed++) begin
        int k = aimed + 3 + source;
        int form = shapes[s].host ? host_forms[k%host_forms.size()] : guest_forms[k%guest_forms.size()];
        aim(make_case(s, form, (k + i) % 2 == 1, s, source, 1), aimed);
      end
    end
  endtask

  // the fenced page and the held one lie in different contexts or pages
  task uncovered_group();
    case_t cases[$];
    cases.push_back(make_case(GUEST_4K, GVMA_VMID, 0, OTHER_VM, FROM_L1, 0));
    cases.push_back(make_case(GUEST_4K, GVMA_GPA_VMID, 1, OTHER_VM, FROM_L2, 0));
    cases.push_back(make_case(GUEST_4K, GVMA_ALL, 0, HOST_4K, FROM_L1, 0));
    cases.push_back(make_case(BARE_4K, GVMA_VMID, 1, GUEST_4K, FROM_L1, 0));
    cases.push_back(make_case(GUEST_4K, VVMA_ALL, 0, HOST_4K, FROM_WALK, 0));
    cases.push_back(make_case(GUEST_4K, VVMA_ALL, 1, OTHER_VM, FROM_L1, 0));
    cases.push_back(make_case(GUEST_4K, VVMA_ASID, 0, OTHER_ASID, FROM_L1, 0));
    cases.push_back(make_case(GUEST_4K, VVMA_VA_ASID, 1, OTHER_ASID, FROM_L2, 0));
    cases.push_back(make_case(GUEST_4K, VVMA_VA, 0, GUEST_4K, FROM_L1, 0));
    cases.push_back(make_case(GUEST_4K, SFENCE_ALL, 1, HOST_4K, FROM_L1, 0));
    cases.push_back(make_case(HOST_4K, SFENCE_ALL, 0, GUEST_4K, FROM_L1, 0));
    cases.push_back(make_case(HOST_4K, SFENCE_ASID, 1, OTHER_HOST, FROM_L1, 0));
    cases.push_back(make_case(HOST_4K, SFENCE_VA, 0, OTHER_HOST, FROM_WALK, 0));
    cases.push_back(make_case(GUEST_4K, GVMA_ALL, 1, GUEST_4K, FROM_IDENTITY, 0));
    cases.push_back(make_case(HOST_4K, SFENCE_ALL, 0, HOST_4K, FROM_IDENTITY, 0));
    foreach (cases[i])
      for (int aimed = -2; aimed <= HIGHEST && !env.hung; aimed += 2) begin
        longint offset;
        pass(cases[i], aimed, offset);
      end
  endtask

  virtual task body();
    int guest_forms[$];
    int host_forms [$];
    quiet_memory(2);
    env.log_reads = 1'b1;
    watch = new(env);
    fork
      watch.run();
    join_none

    guest_forms = '{
        GVMA_VMID,
        VVMA_VA_ASID,
        SFENCE_ALL,
        GVMA_GPA,
        VVMA_ASID,
        VVMA_VA,
        SFENCE_VA_ASID
    };
    host_forms = '{SFENCE_ALL, SFENCE_VA, SFENCE_ASID, SFENCE_VA_ASID};
    case (group)
      0, 1, 2, 3: forms_group(group >= 2, group % 2 == 1);
      4: shapes_group('{GUEST_4K, GUEST_64K, GUEST_2M, GUEST_1G}, guest_forms, host_forms);
      5: begin
        int bare_forms[$] = '{GVMA_VMID, VVMA_VA_ASID, GVMA_GPA_VMID, SFENCE_VA, VVMA_ALL};
        shapes_group('{BARE_4K, BARE_64K, BARE_2M, BARE_1G, HOST_4K, HOST_2M, HOST_1G}, bare_forms,
                     host_forms);
      end
      default: uncovered_group();
    endcase
    watch.final_check();

    foreach (reached[key])
      tb_log::measure($sformatf("fence_held_offsets %s", key), $sformatf("%0d", reached[key]));
    tb_log::measure("fence_held_passes", $sformatf("%0d", passes));
    tb_log::measure("fence_held_old_answers", $sformatf("%0d", held_old));
    tb_log::measure("fence_held_valid_after_release_max", $sformatf("%0d", release_worst));
    if (group == 6) begin
      tb_log::measure("fence_held_uncovered_waited", $sformatf("%0d", waited_uncovered));
      tb_log::measure("fence_held_uncovered_answered_while_held", $sformatf(
                      "%0d", answered_uncovered));
    end else if (held_old == 0) begin
      tb_log::error("no held response carried the old translation");
    end
  endtask
endclass
