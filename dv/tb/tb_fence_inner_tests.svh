// an address fence at another page of a vs superpage than the combined entry held in the l1 and l2
class tb_fence_inner_page_test extends tb_fence_base;
  localparam int SHAPES = 11;
  localparam int FORMS = 8;
  localparam int GUEST_FORMS = 6;
  localparam int SPOTS = 5;
  localparam int HOME_CORE = 2;
  localparam int COLD_CORE = 6;
  localparam int RACE_BEFORE = 6;
  localparam int RACE_AFTER = 40;
  localparam int RACES = 2;
  localparam int CROWD = 6;

  typedef struct {
    bit host;
    int mode;
    int vs_size;
    int g_size;
  } shape_t;

  typedef struct {
    req_op_e op;
    bit virt;
    bit rs2_x0;
  } form_t;

  shape_t shapes[SHAPES];
  form_t forms[FORMS];
  int vs[SHAPES];
  int g[SHAPES];
  longint unsigned base[SHAPES];
  int race_shapes[RACES];
  int crowd_vs[RACES][CROWD];
  longint unsigned crowd_page[RACES][CROWD];
  longint passes;

  function shape_t shape(int mode, int vs_size, int g_size, bit host = 1'b0);
    shape_t value;
    value.host = host;
    value.mode = mode;
    value.vs_size = vs_size;
    value.g_size = g_size;
    return value;
  endfunction

  function form_t form(req_op_e op, bit virt, bit rs2_x0);
    form_t value;
    value.op = op;
    value.virt = virt;
    value.rs2_x0 = rs2_x0;
    return value;
  endfunction

  function new(tb_env test_env);
    super.new(test_env);
    passes = 0;
    race_shapes = '{4, 2};

    // a host 512G leaf is held as 1G entries, so its g size reads 1G
    shapes = '{
        shape(8, PAGE_2M, PAGE_4K),
        shape(8, PAGE_2M, PAGE_64K),
        shape(8, PAGE_1G, PAGE_4K),
        shape(8, PAGE_1G, PAGE_64K),
        shape(9, PAGE_2M, PAGE_4K),
        shape(9, PAGE_2M, PAGE_64K),
        shape(9, PAGE_1G, PAGE_4K),
        shape(9, PAGE_1G, PAGE_64K),
        shape(9, PAGE_512G, PAGE_1G),
        shape(9, PAGE_512G, PAGE_4K),
        shape(9, PAGE_512G, PAGE_1G, 1'b1)
    };
    forms = '{
        form(OP_HFENCE_VVMA, 1, 0),
        form(OP_HFENCE_VVMA, 1, 1),
        form(OP_SFENCE_VMA, 1, 0),
        form(OP_SFENCE_VMA, 1, 1),
        form(OP_HFENCE_VVMA, 0, 0),
        form(OP_HFENCE_VVMA, 0, 1),
        form(OP_SFENCE_VMA, 0, 0),
        form(OP_SFENCE_VMA, 0, 1)
    };
  endfunction

  function longint unsigned bytes(int size);
    case (size)
      PAGE_4K:  return 64'h1 << 12;
      PAGE_64K: return 64'h1 << 16;
      PAGE_2M:  return 64'h1 << 21;
      PAGE_1G:  return 64'h1 << 30;
      default:  return 64'h1 << 39;
    endcase
  endfunction

  function longint unsigned combined(int s);
    return bytes(shapes[s].vs_size < shapes[s].g_size ? shapes[s].vs_size : shapes[s].g_size);
  endfunction

  // the looked-up page is the fourth combined page of the leaf
  function longint unsigned looked_up(int s);
    return base[s] + 3 * combined(s);
  endfunction

  virtual function void build();
    foreach (shapes[s]) begin
      g[s] = -1;
      vs[s] = shapes[s].host ? host_space(shapes[s].mode) :
          guest_space(shapes[s].mode, shapes[s].mode, PAGE_4K, g[s]);
      base[s] = dkt_dpi_map_random(vs[s], shapes[s].vs_size, VS_RWX);
      check_address(base[s], $sformatf("the %s leaf", size_name(shapes[s].vs_size)));
      if (base[s] == NO_ADDRESS || shapes[s].host) continue;
      if (dkt_dpi_cover(vs[s], looked_up(s), shapes[s].g_size, G_RWX) < 0)
        tb_log::error($sformatf(
                      "test setup: g %s page under the %s leaf",
                      size_name(
                          shapes[s].g_size
                      ),
                      size_name(
                          shapes[s].vs_size
                      )
                      ));
    end

    // vms of the same shape whose cold walks end just ahead of the raced one
    foreach (race_shapes[r])
    foreach (crowd_vs[r][i]) begin
      int s = race_shapes[r];
      int crowd_g;
      longint unsigned leaf_base;
      crowd_vs[r][i] = guest_space(shapes[s].mode, shapes[s].mode, PAGE_4K, crowd_g);
      leaf_base = dkt_dpi_map_random(crowd_vs[r][i], shapes[s].vs_size, VS_RWX);
      check_address(leaf_base, "a crowd leaf");
      crowd_page[r][i] = leaf_base + 64'h5000;
      if (leaf_base != NO_ADDRESS && dkt_dpi_cover(
              crowd_vs[r][i], crowd_page[r][i], shapes[s].g_size, G_RWX
          ) < 0)
        tb_log::error("test setup: g page of a crowd leaf");
    end
  endfunction

  function int crowd_core(int i);
    int cores[CROWD] = '{0, 1, 3, 4, 5, 7};
    return cores[i];
  endfunction

  function string shape_name(int s);
    if (shapes[s].host)
      return $sformatf("host %s %s", mode_name(shapes[s].mode, 1'b0), size_name(shapes[s].vs_size));
    return $sformatf(
        "%s vs %s over g %s",
        mode_name(
            shapes[s].mode, 1'b0
        ),
        size_name(
            shapes[s].vs_size
        ),
        size_name(
            shapes[s].g_size
        )
    );
  endfunction

  // hfence.vvma from hs mode carries the host satp, which is bare here
  function core_req_t inner_fence(int s, int f, longint unsigned va);
    core_req_t req = fence(vs[s], forms[f].op, 1'b0, va, forms[f].rs2_x0);
    req.virt = forms[f].virt;
    if (!forms[f].virt && forms[f].op == OP_HFENCE_VVMA) req.satp = '0;
    return req;
  endfunction

  function longint leaf_read_cycle(longint unsigned addr, longint from);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == (addr & ~64'h7) && env.read_cycle[i] >= from) return env.read_cycle[i];
    return -1;
  endfunction

  task check_after(int s, string name, int version);
    tb_item again;
    tb_item cold;
    longint unsigned x = looked_up(s);
    again = send(HOME_CORE, request(vs[s], x + 64'h100, ACC_LOAD), {name, " again"});
    drain({name, " again"});
    cold = send(COLD_CORE, request(vs[s], x + 64'h180, ACC_LOAD), {name, " cold core"});
    drain({name, " cold core"});
    if (is_old(again, version))
      tb_log::error($sformatf("%s: the fencing core kept the old translation of %h", name, x));
    if (is_old(cold, version))
      tb_log::error($sformatf("%s: another core got the old translation of %h", name, x));
    passes++;
  endtask

  // the entry is settled in the home core's l1 and in the l2 before the leaf changes
  task settled(int s, int f, longint unsigned spot);
    longint unsigned x = looked_up(s);
    longint unsigned fenced = base[s] + spot * combined(s) + 64'h80;
    core_req_t fence_req = inner_fence(s, f, fenced);
    string name = $sformatf(
        "%s, %s at combined page %0d", shape_name(s), fence_name(fence_req), spot
    );
    tb_item fence_item;
    int version;

    void'(send(HOME_CORE, request(vs[s], x + 64'h40, ACC_LOAD), {name, " fill"}));
    drain({name, " fill"});
    void'(send(HOME_CORE, request(vs[s], x + 64'h48, ACC_LOAD), {name, " hit"}));
    drain({name, " hit"});
    version = flip(leaf_addr(vs[s], x), PTE_WRITE);
    fence_item = send(HOME_CORE, fence_req, name);
    drain(name);
    check_after(s, name, version);
  endtask

  // the fence handshake swept over the end of a walk whose walk caches were all cold, and with a
  // crowd cold walks of other vms end just before it, so its commit waits behind theirs
  task race(int r, bit crowded, int f, int offset, output longint answer);
    int s = race_shapes[r];
    longint unsigned x = looked_up(s);
    longint unsigned leaf = leaf_addr(vs[s], x);
    core_req_t fence_req = inner_fence(s, f, base[s] + 64'h80);
    core_req_t clean = fence(vs[s], OP_HFENCE_GVMA, 1'b1, 0, crowded);
    string name = $sformatf(
        "%s%s, %s offset %0d",
        shape_name(
            s
        ),
        crowded ? " crowded" : "",
        fence_name(
            fence_req
        ),
        offset
    );
    tb_item first;
    longint start;
    int version;
    bit read;

    void'(send(COLD_CORE, clean, {name, " clean-up"}));
    drain({name, " clean-up"});
    clear_reads();
    start = env.cycle + 6;
    if (crowded)
      foreach (crowd_vs[r][i])
        void'(send_at(
            crowd_core(
                i
            ),
            request(
                crowd_vs[r][i], crowd_page[r][i] + 64'h40, ACC_LOAD
            ),
            {
              name, " crowd"
            },
            start - 2
        ));
    first = send_at(HOME_CORE, request(vs[s], x + 64'h40, ACC_LOAD), {name, " first"}, start);
    if (offset < 0) begin
      drain(name);
      answer = first.valid_cycle - first.accept_cycle;
      return;
    end
    void'(send_at(HOME_CORE, fence_req, name, start + longint'(offset)));

    // the change lands after the leaf read, or two cycles before the fence if that is earlier
    version = -1;
    read = 1'b0;
    while (version < 0 && !env.hung) begin
      @(posedge env.vif.clk);
      if (leaf_read_cycle(leaf, start) >= 0) read = 1'b1;
      if (read || env.cycle + 2 >= start + longint'(offset)) version = flip(leaf, PTE_WRITE);
    end
    drain(name);
    answer = first.valid_cycle - first.accept_cycle;
    check_after(s, name, version);
  endtask

  virtual task body();
    quiet_memory(3);
    env.log_reads = 1'b1;

    foreach (shapes[s]) begin
      longint unsigned count = bytes(shapes[s].vs_size) / combined(s);
      longint unsigned spots[SPOTS] = '{0, 1, 5, count / 2 + 1, count - 1};
      if (base[s] == NO_ADDRESS) continue;
      foreach (forms[f])
      if ((f >= GUEST_FORMS) == shapes[s].host)
        foreach (spots[i]) if (!env.hung) settled(s, f, spots[i]);
    end

    foreach (race_shapes[r])
      for (int crowded = 0; crowded < 2; crowded++)
        for (int f = 0; f < 2 && !env.hung; f++) begin
          longint answer;
          longint seen;
          race(r, crowded[0], f, -1, answer);
          race(r, crowded[0], f, -1, answer);
          tb_log::info($sformatf(
                       "%s%s: the raced walk answered %0d cycles after its handshake",
                       shape_name(
                           race_shapes[r]
                       ),
                       crowded != 0 ? " crowded" : "",
                       answer
                       ));
          for (
              int offset = int'(answer) - RACE_BEFORE; offset <= int'(answer) + RACE_AFTER; offset++
          )
          if (!env.hung) race(r, crowded[0], f, offset, seen);
        end
    tb_log::measure("fence_inner_page_passes", $sformatf("%0d", passes));
  endtask
endclass

// a walk's l2 fill held back by lookups of another vm to its bank while a fence of its own vm lands
class tb_fence_fill_wait_test extends tb_fence_base;
  localparam int FORMS = 6;
  localparam int BUSY_PAGES = 128;
  localparam int WALK_CORE = 0;
  localparam int FENCE_CORE = 1;
  localparam int FIRST_BUSY_CORE = 2;
  localparam int LAST_BUSY_CORE = 5;
  localparam int PROBE_CORE = 6;
  localparam int CHECK_CORE = 7;
  localparam int LEAD = 40;
  localparam int BEFORE = 8;
  localparam int AFTER = 40;

  typedef struct {
    req_op_e op;
    bit rs1_x0;
    bit rs2_x0;
  } form_t;

  form_t forms[FORMS];
  int vs;
  int g;
  int busy_vs;
  int busy_g;
  int probe_vs;
  int probe_g;
  bit probe_stream;
  longint unsigned page;
  longint unsigned neighbour;
  longint unsigned busy[BUSY_PAGES];
  bit busy_on;
  longint passes;

  function form_t make(req_op_e op, bit rs1_x0, bit rs2_x0);
    form_t value;
    value.op = op;
    value.rs1_x0 = rs1_x0;
    value.rs2_x0 = rs2_x0;
    return value;
  endfunction

  function new(tb_env test_env);
    super.new(test_env);
    passes = 0;
    busy_on = 1'b0;
    probe_stream = 1'b0;
    forms = '{
        make(OP_HFENCE_GVMA, 1, 0),
        make(OP_HFENCE_VVMA, 1, 1),
        make(OP_HFENCE_VVMA, 1, 0),
        make(OP_HFENCE_VVMA, 0, 0),
        make(OP_HFENCE_VVMA, 0, 1),
        make(OP_HFENCE_GVMA, 0, 0)
    };
  endfunction

  // +probe_stream=1 adds address fences of a third vm on the busy pages, whose probes go ahead of fills
  virtual function void configure();
    int value = 0;
    if ($value$plusargs("probe_stream=%d", value)) probe_stream = value != 0;
  endfunction

  // the busy pages share the walked page's 2M region and bits 16 and 12, so its 4K bank
  virtual function void build();
    longint unsigned region;
    longint unsigned gpa = 64'h2_0000_0000;
    int count = 0;

    vs   = guest_space(9, 9, PAGE_4K, g);
    page = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(page, "the walked page");
    if (page == NO_ADDRESS) return;
    void'(dkt_dpi_cover(vs, page, PAGE_4K, G_RWX));

    busy_vs = guest_space(9, 9, PAGE_4K, busy_g);
    region  = page & ~64'h1f_ffff;
    for (int index = 0; index < 512 && count < BUSY_PAGES; index++) begin
      longint unsigned va = region | (longint'(index) << 12);
      if (va[16] != page[16] || va[12] != page[12]) continue;
      busy[count] = va;
      if (dkt_dpi_map(
              busy_vs, va, gpa + (longint'(count) << 12), PAGE_4K, VS_RWX
          ) != 0 || dkt_dpi_cover(
              busy_vs, va, PAGE_4K, G_RWX
          ) < 0)
        tb_log::error("test setup: busy page");
      count++;
    end

    probe_vs = guest_space(9, 9, PAGE_4K, probe_g);
    if (dkt_dpi_map(
            probe_vs, busy[0], gpa, PAGE_4K, VS_RWX
        ) != 0 || dkt_dpi_cover(
            probe_vs, busy[0], PAGE_4K, G_RWX
        ) < 0)
      tb_log::error("test setup: probe stream page");
  endfunction

  function core_req_t form_fence(int f);
    longint unsigned address = page;
    if (forms[f].op == OP_HFENCE_GVMA) address = final_gpa(vs, page) >> 2;
    return fence(vs, forms[f].op, forms[f].rs1_x0, address, forms[f].rs2_x0);
  endfunction

  // hfence.gvma covers a change of the g leaf, every other form one of the vs leaf
  function longint unsigned changed_leaf(int f);
    if (forms[f].op == OP_HFENCE_GVMA) return g_leaf_addr(vs, g, page);
    return leaf_addr(vs, page);
  endfunction

  // every busy core walks the busy pages in order, more of them than its l1 holds
  task keep_busy();
    int next[NUM_CORES];
    int fences = 0;
    foreach (next[c]) next[c] = c * 17;
    while (busy_on && !env.hung) begin
      for (int c = FIRST_BUSY_CORE; c <= LAST_BUSY_CORE; c++)
      if (env.cores[c].queue.size() < 2) begin
        longint unsigned va = busy[next[c]%BUSY_PAGES] + 64'h10;
        void'(send(c, request(busy_vs, va, ACC_LOAD), "busy"));
        next[c]++;
      end
      if (probe_stream && env.cores[PROBE_CORE].queue.size() < 2) begin
        longint unsigned va = busy[fences%BUSY_PAGES];
        void'(send(PROBE_CORE, fence(probe_vs, OP_HFENCE_VVMA, 1'b0, va, 1'b0), "probe stream"));
        fences++;
      end
      @(posedge env.vif.clk);
    end
    for (int c = FIRST_BUSY_CORE; c <= PROBE_CORE; c++) env.cores[c].queue.delete();
  endtask

  function longint first_read(longint unsigned addr, longint from);
    foreach (env.read_addr[i])
    if (env.read_addr[i] == (addr & ~64'h7) && env.read_cycle[i] >= from) return env.read_cycle[i];
    return -1;
  endfunction

  // the form itself clears the page and leaves a context epoch unused
  task prepare(int f, string name);
    void'(send(FENCE_CORE, form_fence(f), {name, " clean-up"}));
    drain({name, " clean-up"});
    clear_reads();
    busy_on = 1'b1;
    fork
      keep_busy();
    join_none
    env.wait_cycles(LEAD);
  endtask

  task finish(string name);
    busy_on = 1'b0;
    @(posedge env.vif.clk);
    drain(name);
  endtask

  // an unfenced pass gives the cycles of the leaf read and of the answer under the busy traffic
  task timing(int f, output longint leaf_read, output longint answer);
    string  name = $sformatf("%s timing", fence_name(form_fence(f)));
    tb_item first;
    prepare(f, name);
    first = send(WALK_CORE, request(vs, page + 64'h80, ACC_LOAD), {name, " first"});
    wait_answered(first);
    finish(name);
    leaf_read = first_read(changed_leaf(f), first.accept_cycle);
    if (leaf_read >= 0) leaf_read -= first.accept_cycle;
    answer = first.valid_cycle - first.accept_cycle;
    if (leaf_read < 0)
      tb_log::error($sformatf("test setup: %s read no leaf at %h", name, changed_leaf(f)));
  endtask

  task pass(int f, int offset);
    core_req_t fence_req = form_fence(f);
    longint unsigned leaf = changed_leaf(f);
    string name = $sformatf("%s offset %0d", fence_name(fence_req), offset);
    tb_item first;
    tb_item fence_item;
    tb_item next;
    tb_item cold;
    longint start;
    int version;
    bit read;

    prepare(f, name);
    start = env.cycle + 4;
    first = send_at(WALK_CORE, request(vs, page + 64'h80, ACC_LOAD), {name, " first"}, start);
    fence_item = send_at(FENCE_CORE, fence_req, name, start + longint'(offset));
    version = -1;
    read = 1'b0;
    while (version < 0 && !env.hung) begin
      @(posedge env.vif.clk);
      if (first_read(leaf, start) >= 0) read = 1'b1;
      if (read || env.cycle + 2 >= start + longint'(offset)) version = flip(leaf, PTE_WRITE);
    end
    wait_answered(first);
    wait_answered(fence_item);
    env.wait_cycles(AFTER);
    finish(name);

    next = send(WALK_CORE, request(vs, page + 64'h100, ACC_LOAD), {name, " next"});
    drain({name, " next"});
    cold = send(CHECK_CORE, request(vs, page + 64'h180, ACC_LOAD), {name, " other core"});
    drain({name, " other core"});
    if (is_old(next, version))
      tb_log::error($sformatf("%s: the walking core saw the old tables after the fence", name));
    if (is_old(cold, version))
      tb_log::error($sformatf("%s: another core saw the old tables after the fence", name));
    passes++;
  endtask

  virtual task body();
    quiet_memory(3);
    env.log_reads = 1'b1;

    for (int i = 0; i < BUSY_PAGES; i++)
      void'(send(FIRST_BUSY_CORE + i % 4, request(busy_vs, busy[i], ACC_LOAD), "busy warm-up"));
    void'(send(PROBE_CORE, request(probe_vs, busy[0], ACC_LOAD), "probe warm-up"));
    drain("busy warm-up");

    foreach (forms[f]) begin
      longint leaf_read;
      longint answer;
      if (env.hung) break;
      timing(f, leaf_read, answer);
      timing(f, leaf_read, answer);
      tb_log::info($sformatf(
                   "%s: leaf read %0d and answer %0d cycles after the request",
                   fence_name(
                       form_fence(f)
                   ),
                   leaf_read,
                   answer
                   ));
      if (leaf_read < 0) continue;
      for (
          longint offset = leaf_read - longint'(BEFORE);
          offset <= answer + longint'(AFTER) && !env.hung;
          offset++
      )
      pass(f, int'(offset));
    end
    tb_log::measure("fence_fill_wait_passes", $sformatf("%0d", passes));
  endtask
endclass

// lookups, hits and misses of one watched page against the address probes queued in dkt_l2
class tb_guard_watch;
  typedef struct {
    logic [VPN_W-1:0] vpn;
    longint cycle;
    longint first_miss;
  } probe_t;

  static longint cycle = 0;
  static probe_t queued[$];
  static logic [VPN_W-1:0] slot_vpn[NUM_CORES][L1_SLOTS];
  static longint slot_cycle[NUM_CORES][L1_SLOTS];
  static bit watching = 1'b0;
  static logic [VPN_W-1:0] watched = '0;
  static longint guarded = 0;
  static longint hits_under_probe = 0;
  static longint miss_lead_max = 0;
  static longint unmatched_done = 0;
  static longint probe_wait_max = 0;
  static bit trace = 1'b0;

  static function void reset();
    queued.delete();
  endfunction

  static function void tick();
    cycle++;
  endfunction

  static function void probe(logic [VPN_W-1:0] vpn);
    probe_t entry;
    entry.vpn = vpn;
    entry.cycle = cycle;
    entry.first_miss = -1;
    queued.push_back(entry);
  endfunction

  static function void done();
    probe_t entry;
    if (queued.size() == 0) begin
      unmatched_done++;
      return;
    end
    entry = queued.pop_front();
    if (cycle - entry.cycle > probe_wait_max) probe_wait_max = cycle - entry.cycle;
    if (!watching || entry.vpn != watched) return;
    if (trace)
      tb_log::info($sformatf("guard watch: probe of cycle %0d done in cycle %0d", entry.cycle, cycle
                   ));
    if (entry.first_miss < 0) return;
    if (cycle - entry.first_miss > miss_lead_max) miss_lead_max = cycle - entry.first_miss;
    guarded++;
  endfunction

  static function void lookup(int core, logic [SLOT_W-1:0] slot, logic [VPN_W-1:0] vpn);
    slot_vpn[core][slot]   = vpn;
    slot_cycle[core][slot] = cycle;
    if (trace && watching && vpn == watched)
      tb_log::info($sformatf(
                   "guard watch: core %0d slot %0d looks up in cycle %0d, %0d probes queued",
                   core,
                   slot,
                   cycle,
                   queued.size()
                   ));
  endfunction

  // a lookup made after the probe was issued must not hit while the probe waits
  static function void hit(int core, logic [SLOT_W-1:0] slot);
    if (!watching || slot_vpn[core][slot] != watched) return;
    if (trace)
      tb_log::info($sformatf("guard watch: core %0d slot %0d hits in cycle %0d", core, slot, cycle
                   ));
    foreach (queued[q])
    if (queued[q].vpn == watched && slot_cycle[core][slot] > queued[q].cycle) begin
      hits_under_probe++;
      tb_log::error($sformatf(
                    "l2 hit for core %0d slot %0d page %h, looked up in cycle %0d after the probe of cycle %0d that is still queued",
                    core,
                    slot,
                    watched,
                    slot_cycle[core][slot],
                    queued[q].cycle
                    ));
      return;
    end
  endfunction

  // the page's old entry is valid in the l2, so a miss before its probe is done was suppressed
  static function void miss(int core, logic [SLOT_W-1:0] slot);
    if (!watching || slot_vpn[core][slot] != watched) return;
    if (trace)
      tb_log::info($sformatf("guard watch: core %0d slot %0d misses in cycle %0d", core, slot, cycle
                   ));
    foreach (queued[q])
    if (queued[q].vpn == watched && queued[q].first_miss < 0) queued[q].first_miss = cycle;
  endfunction
endclass

// An address fence's probe waits behind a stream of probes to the same bank while a cold core
// looks up the fenced page, whose old translation is still in the L2. No lookup made after the
// probe was issued may hit while it waits, and once the fence is answered the core must see the
// new tables.
class tb_fence_probe_guard_test extends tb_fence_base;
  localparam int BUSY_PAGES = 120;
  localparam int WARM_CORE = 0;
  localparam int FENCE_CORE = 1;
  localparam int FIRST_BUSY_CORE = 2;
  localparam int LAST_BUSY_CORE = 5;
  localparam int PROBE_CORE = 6;
  localparam int LOOKUP_CORE = 7;
  localparam int LEAD = 40;
  localparam int FIRST_OFFSET = -16;
  localparam int LAST_OFFSET = 16;

  int vs;
  int g;
  int busy_vs;
  int busy_g;
  int probe_vs;
  int probe_g;
  longint unsigned page;
  longint unsigned busy[BUSY_PAGES];
  bit busy_on;
  int passes;
  int old_answers;

  function new(tb_env test_env);
    super.new(test_env);
    busy_on = 1'b0;
    passes = 0;
    old_answers = 0;
  endfunction

  // the busy pages share the fenced page's 2M region and bits 16 and 12, so all its banks
  virtual function void build();
    longint unsigned region;
    longint unsigned gpa = 64'h2_0000_0000;
    int count = 0;

    vs   = guest_space(9, 9, PAGE_4K, g);
    page = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(page, "the fenced page");
    if (page == NO_ADDRESS) return;
    void'(dkt_dpi_cover(vs, page, PAGE_4K, G_RWX));

    busy_vs  = guest_space(9, 9, PAGE_4K, busy_g);
    probe_vs = guest_space(9, 9, PAGE_4K, probe_g);
    region   = page & ~64'h1f_ffff;
    for (int index = 0; index < 512 && count < BUSY_PAGES; index++) begin
      longint unsigned va = region | (longint'(index) << 12);
      if (va[16] != page[16] || va[12] != page[12] || va == page) continue;
      busy[count] = va;
      if (dkt_dpi_map(
              busy_vs, va, gpa + (longint'(count) << 12), PAGE_4K, VS_RWX
          ) != 0 || dkt_dpi_cover(
              busy_vs, va, PAGE_4K, G_RWX
          ) < 0)
        tb_log::error("test setup: busy page");
      if (dkt_dpi_map(
              probe_vs, va, gpa + (longint'(count) << 12), PAGE_4K, VS_RWX
          ) != 0 || dkt_dpi_cover(
              probe_vs, va, PAGE_4K, G_RWX
          ) < 0)
        tb_log::error("test setup: probe stream page");
      count++;
    end
    if (count < BUSY_PAGES) tb_log::error("test setup: too few busy pages");
  endfunction

  // lookups of another vm age in the banks, and address fences of a third vm fill the probe queue
  task keep_busy();
    int next[NUM_CORES];
    int fences = 0;
    foreach (next[c]) next[c] = c * 17;
    while (busy_on && !env.hung) begin
      for (int c = FIRST_BUSY_CORE; c <= LAST_BUSY_CORE; c++)
      if (env.cores[c].queue.size() < 2) begin
        void'(send(c, request(busy_vs, busy[next[c]%BUSY_PAGES] + 64'h10, ACC_LOAD), "busy"));
        next[c]++;
      end
      if (env.cores[PROBE_CORE].queue.size() < 2) begin
        void'(send(
            PROBE_CORE,
            fence(
                probe_vs, OP_HFENCE_VVMA, 1'b0, busy[fences%BUSY_PAGES], 1'b0
            ),
            "probe stream"
        ));
        fences++;
      end
      @(posedge env.vif.clk);
    end
    for (int c = FIRST_BUSY_CORE; c <= PROBE_CORE; c++) env.cores[c].queue.delete();
  endtask

  task pass(int offset);
    string name = $sformatf("probe guard offset %0d", offset);
    core_req_t fence_req = fence(vs, OP_HFENCE_VVMA, 1'b0, page, 1'b0);
    tb_item warm;
    tb_item fence_item;
    tb_item first;
    tb_item again;
    tb_item cold;
    longint start;
    int version;

    // clear the page everywhere, then hold its old translation in the l2 and in one l1
    void'(send(FENCE_CORE, fence_req, {name, " clean-up"}));
    drain({name, " clean-up"});
    warm = send(WARM_CORE, request(vs, page + 64'h40, ACC_LOAD), {name, " warm"});
    drain({name, " warm"});
    version = flip(leaf_addr(vs, page), PTE_WRITE);

    busy_on = 1'b1;
    fork
      keep_busy();
    join_none
    env.wait_cycles(LEAD);

    start = env.cycle - longint'(FIRST_OFFSET) + 2;
    fence_item = send_at(FENCE_CORE, fence_req, name, start);
    first = send_at(
        LOOKUP_CORE,
        request(
            vs, page + 64'h80, ACC_LOAD
        ),
        {
          name, " lookup"
        },
        start + longint'(offset)
    );
    wait_answered(fence_item);
    wait_answered(first);
    busy_on = 1'b0;
    @(posedge env.vif.clk);
    drain(name);
    if (is_old(first, version)) old_answers++;

    again = send(LOOKUP_CORE, request(vs, page + 64'h100, ACC_LOAD), {name, " again"});
    cold  = send(WARM_CORE, request(vs, page + 64'h180, ACC_LOAD), {name, " warm core again"});
    drain({name, " check"});
    if (is_old(again, version))
      tb_log::error($sformatf(
                    "%s: the looking-up core kept the old translation after the fence", name));
    if (is_old(cold, version))
      tb_log::error($sformatf("%s: the warming core kept the old translation after the fence", name
                    ));
    passes++;
  endtask

  virtual task body();
    quiet_memory(3);
    for (int i = 0; i < BUSY_PAGES; i++)
      void'(send(FIRST_BUSY_CORE + i % 4, request(busy_vs, busy[i], ACC_LOAD), "busy warm-up"));
    drain("busy warm-up");

    tb_guard_watch::trace    = $test$plusargs("trace_guard");
    tb_guard_watch::watched  = VPN_W'(page >> 12);
    tb_guard_watch::watching = 1'b1;
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET && !env.hung; offset++) pass(offset);
    tb_guard_watch::watching = 1'b0;

    tb_log::measure("fence_probe_guard_passes", $sformatf("%0d", passes));
    tb_log::measure("fence_probe_guard_guarded_misses", $sformatf("%0d", tb_guard_watch::guarded));
    tb_log::measure("fence_probe_guard_miss_to_probe_done_max", $sformatf(
                    "%0d", tb_guard_watch::miss_lead_max));
    tb_log::measure("fence_probe_guard_probe_wait_max", $sformatf(
                    "%0d", tb_guard_watch::probe_wait_max));
    tb_log::info($sformatf("%0d first lookups answered from the old tables", old_answers));
    if (tb_guard_watch::queued.size() != 0)
      tb_log::error($sformatf(
                    "%0d probes still queued after the drain, so the probe watch cannot run",
                    tb_guard_watch::queued.size()
                    ));
    if (tb_guard_watch::unmatched_done != 0)
      tb_log::error($sformatf(
                    "%0d probe_done pulses with no probe queued, so the probe watch cannot run",
                    tb_guard_watch::unmatched_done
                    ));
    if (tb_guard_watch::guarded == 0)
      tb_log::error("cover: no lookup of the fenced page missed before its probe was done");
  endtask
endclass
