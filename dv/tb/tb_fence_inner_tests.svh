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
    longint stamp;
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

  // lookups granted by a bank ahead of a covering probe that waited there
  static int banks = 0;
  static longint slot_stamp[NUM_CORES][L1_SLOTS];
  static longint last_tick = 0;
  static longint period = 1;
  static longint bank_guarded = 0;
  static longint bank_guarded_before = 0;
  static longint bank_lead_max = 0;
  static longint bank_hits_before = 0;
  static longint bank_absent = 0;

  static function void reset();
    queued.delete();
  endfunction

  static function void tick();
    cycle++;
    if ($time > last_tick) period = $time - last_tick;
    last_tick = $time;
  endfunction

  static function longint now();
    return longint'($time);
  endfunction

  static function int register_bank();
    return banks++;
  endfunction

  // a lookup handshaken after the probe was issued must miss while the probe waits in its bank
  static function void bank_guard(int bank, int core, logic [SLOT_W-1:0] slot, longint vpn,
                                  int size, longint handshake, longint granted, longint since,
                                  longint popped, logic present, logic hit, logic stale);
    bit after = handshake > since;
    longint lead = (popped - granted) / period;
    if (trace)
      tb_log::info($sformatf(
                   "guard watch: bank %0d core %0d slot %0d page %h size %0d %s, %s the probe, granted %0d cycles before its pop, entry %s, stale %b",
                   bank,
                   core,
                   slot,
                   vpn,
                   size,
                   hit ? "hits" : "misses",
                   after ? "looked up after" : "looked up before",
                   lead,
                   present ? "held" : "absent",
                   stale
                   ));
    if (!present) begin
      bank_absent++;
      return;
    end
    if (!after) begin
      if (hit) begin
        bank_hits_before++;
        return;
      end
      bank_guarded_before++;
      if (lead > bank_lead_max) bank_lead_max = lead;
      return;
    end
    if (hit) begin
      tb_log::error($sformatf(
                    "l2 bank %0d hit for core %0d slot %0d page %h, granted %0d cycles before it took a covering probe issued before the lookup",
                    bank,
                    core,
                    slot,
                    vpn,
                    lead
                    ));
      return;
    end
    bank_guarded++;
    if (lead > bank_lead_max) bank_lead_max = lead;
  endfunction

  static function void probe(logic [VPN_W-1:0] vpn);
    probe_t entry;
    entry.vpn = vpn;
    entry.cycle = cycle;
    entry.stamp = now();
    entry.first_miss = -1;
    queued.push_back(entry);
  endfunction

  // time at which the newest probe of a page still queued was issued to dkt_l2
  static function longint issued(logic [VPN_W-1:0] vpn);
    for (int q = queued.size() - 1; q >= 0; q--)
    if (queued[q].vpn == vpn && queued[q].stamp < now()) return queued[q].stamp;
    return now();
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
    slot_stamp[core][slot] = now();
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

// one L2 bank: its lookups of the watched page against the probes that wait in its queue
class tb_bank_guard;
  typedef struct {
    int core;
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    page_size_e size;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic stale;
    longint granted;
    longint handshake;
    logic [dkt_l2_pkg::PROBE_DEPTH-1:0] waiting;
    longint waiting_since[dkt_l2_pkg::PROBE_DEPTH];
    logic [dkt_l2_pkg::PROBE_DEPTH-1:0] confirmed;
    longint popped[dkt_l2_pkg::PROBE_DEPTH];
    logic present;
    bit answered;
    logic hit;
  } grant_t;

  typedef struct {
    logic [VPN_W-1:0] vpn;
    page_size_e size;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } held_t;

  int bank;
  dkt_l2_pkg::l2_probe_t ring_held[dkt_l2_pkg::PROBE_DEPTH];
  logic [dkt_l2_pkg::PROBE_DEPTH-1:0] ring_live;
  logic [dkt_l2_pkg::PROBE_DEPTH-1:0] ring_popped;
  longint ring_since[dkt_l2_pkg::PROBE_DEPTH];
  grant_t grants[$];
  held_t held[$];

  function new();
    bank = tb_guard_watch::register_bank();
    reset();
  endfunction

  function void reset();
    ring_live   = '0;
    ring_popped = '0;
    grants.delete();
    held.delete();
  endfunction

  function logic watched_page(logic [VPN_W-1:0] vpn, page_size_e size);
    return ((vpn ^ tb_guard_watch::watched) & size_mask(size)) == '0;
  endfunction

  function logic covers(dkt_l2_pkg::l2_probe_t probe, logic [VPN_W-1:0] vpn, page_size_e size,
                        logic [VMID_IDX_W-1:0] vmid_idx, logic [CTX_IDX_W-1:0] ctx_idx);
    return ((probe.vpn ^ vpn) & size_mask(size)) == '0 &&
        (probe.vmid_mask[vmid_idx] || probe.ctx_mask[ctx_idx]);
  endfunction

  // an entry that hit here and has not been removed by a probe or a kill since
  function logic present(logic [VPN_W-1:0] vpn, page_size_e size);
    foreach (held[h])
    if (held[h].size == size && ((held[h].vpn ^ vpn) & size_mask(size)) == '0) return 1'b1;
    return 1'b0;
  endfunction

  function void forget(dkt_l2_pkg::l2_probe_t probe);
    for (int h = held.size() - 1; h >= 0; h--)
    if (covers(probe, held[h].vpn, held[h].size, held[h].vmid_idx, held[h].ctx_idx)) held.delete(h);
  endfunction

  // A grant is settled once it is answered and each probe it waited on has been taken by this
  // bank or has left the ring. Returns whether a held entry was kept from a lookup.
  function logic settle();
    logic seen = 1'b0;
    while (grants.size() > 0 && grants[0].answered && grants[0].waiting == '0) begin
      grant_t entry = grants.pop_front();
      for (int i = 0; i < dkt_l2_pkg::PROBE_DEPTH; i++) begin
        if (!entry.confirmed[i]) continue;
        tb_guard_watch::bank_guard(bank, entry.core, entry.slot, longint'(entry.vpn),
                                   int'(entry.size), entry.handshake, entry.granted,
                                   entry.waiting_since[i], entry.popped[i], entry.present,
                                   entry.hit, entry.stale);
        seen |= entry.present && !entry.hit;
        break;
      end
    end
    return seen;
  endfunction

  function logic step(
      logic [NUM_CORES-1:0] lookup_valid, dkt_l2_pkg::l2_lookup_t [NUM_CORES-1:0] lookup,
      logic [NUM_CORES-1:0] lookup_grant, logic result_valid, dkt_l2_pkg::l2_result_t result,
      logic probe_valid, dkt_l2_pkg::l2_probe_ref_t probe_ref, logic probe_pop, logic probe_finish,
      logic [dkt_l2_pkg::PROBE_INDEX_W-1:0] probe_finish_index,
      logic [dkt_l2_pkg::PROBE_DEPTH-1:0] ring_valid,
      dkt_l2_pkg::l2_probe_t [dkt_l2_pkg::PROBE_DEPTH-1:0] ring, dkt_l2_pkg::ctx_select_t kill);
    longint now = tb_guard_watch::now();
    int index;

    // ring entries, a new one starts untaken
    for (int i = 0; i < dkt_l2_pkg::PROBE_DEPTH; i++) begin
      if (!ring_valid[i] || !ring_live[i] || ring[i] != ring_held[i]) begin
        ring_popped[i] = 1'b0;
        foreach (grants[g]) grants[g].waiting[i] = 1'b0;
      end
      if (ring_valid[i] && (!ring_live[i] || ring[i] != ring_held[i])) begin
        ring_held[i]  = ring[i];
        ring_since[i] = tb_guard_watch::issued(ring[i].vpn);
      end
      ring_live[i] = ring_valid[i];
    end

    // probe taken by this bank
    if (probe_valid && probe_pop) begin
      index = int'(probe_ref.index);
      ring_popped[index] = 1'b1;
      if (tb_guard_watch::trace && watched_page(ring_held[index].vpn, SIZE_4K))
        tb_log::info($sformatf(
                     "guard watch: bank %0d takes the probe in ring entry %0d in cycle %0d, size %0d",
                     bank,
                     index,
                     tb_guard_watch::cycle,
                     int'(probe_ref.size)
                     ));
      foreach (grants[g])
      if (grants[g].waiting[index]) begin
        grants[g].waiting[index] = 1'b0;
        if (probe_ref.size == grants[g].size) begin
          grants[g].confirmed[index] = 1'b1;
          grants[g].popped[index] = now;
        end
      end
    end

    // entries of the watched page
    if (probe_finish) forget(ring_held[probe_finish_index]);
    if (kill.valid)
      for (int h = held.size() - 1; h >= 0; h--)
      if (kill.vmid_mask[held[h].vmid_idx] || kill.ctx_mask[held[h].ctx_idx]) held.delete(h);

    // lookups of the watched page granted here
    for (int c = 0; c < NUM_CORES; c++)
    if (lookup_valid[c] && lookup_grant[c] && watched_page(lookup[c].vpn, lookup[c].size)) begin
      grant_t entry;
      entry.core = c;
      entry.slot = lookup[c].slot;
      entry.vpn = lookup[c].vpn;
      entry.size = lookup[c].size;
      entry.vmid_idx = lookup[c].vmid_idx;
      entry.ctx_idx = lookup[c].ctx_idx;
      entry.stale = lookup[c].stale;
      entry.granted = now;
      entry.handshake = -1;
      entry.confirmed = '0;
      entry.answered = 1'b0;
      entry.hit = 1'b0;
      entry.present = present(lookup[c].vpn, lookup[c].size);
      for (int i = 0; i < dkt_l2_pkg::PROBE_DEPTH; i++) begin
        entry.waiting[i] = ring_live[i] && !ring_popped[i] && covers(
            ring_held[i], lookup[c].vpn, lookup[c].size, lookup[c].vmid_idx, lookup[c].ctx_idx);
        entry.waiting_since[i] = ring_since[i];
        entry.popped[i] = -1;
      end
      if (tb_guard_watch::trace)
        tb_log::info($sformatf(
                     "guard watch: bank %0d grants core %0d slot %0d in cycle %0d, ring %b untaken %b covering %b, entry %s, stale %b",
                     bank,
                     c,
                     lookup[c].slot,
                     tb_guard_watch::cycle,
                     ring_live,
                     ring_live & ~ring_popped,
                     entry.waiting,
                     entry.present ? "held" : "absent",
                     lookup[c].stale
                     ));
      grants.push_back(entry);
    end

    // bank result of a granted lookup
    if (result_valid)
      foreach (grants[g])
      if (!grants[g].answered && grants[g].core == int'(result.core)
          && grants[g].slot == result.slot && grants[g].size == result.size) begin
        grants[g].answered = 1'b1;
        grants[g].hit = result.hit;
        grants[g].handshake = tb_guard_watch::slot_stamp[grants[g].core][grants[g].slot];
        if (result.hit && !present(grants[g].vpn, grants[g].size)) begin
          held_t entry;
          entry.vpn = grants[g].vpn;
          entry.size = grants[g].size;
          entry.vmid_idx = grants[g].vmid_idx;
          entry.ctx_idx = grants[g].ctx_idx;
          held.push_back(entry);
        end
        break;
      end

    return settle();
  endfunction
endclass

// An address fence's probe waits in its L2 bank behind the probes of a fence stream, while aged
// host lookups take every other bank cycle. The page's old translation is still in the L2. The
// fencing core looks it up in the cycle after its fence handshake, and a cold core at an offset
// from the fence offer, so that a lookup made after the probe can age and win the bank while the
// probe still waits. Such a lookup must miss, and once the fence is answered every core must see
// the new tables.
class tb_fence_probe_guard_test extends tb_fence_base;
  localparam int BUSY_PAGES = 120;
  localparam int WARM_CORE = 0;
  localparam int FENCE_CORE = 1;
  localparam int CONFIRM_CORE = 2;
  localparam int PROBE_CORE = 6;
  localparam int LOOKUP_CORE = 7;
  localparam int LEAD = 40;
  localparam int PASSES = 160;
  localparam int FIRST_OFFSET = -12;
  localparam int OFFSETS = 20;

  int vs;
  int g;
  int busy_space;
  int probe_vs;
  int probe_g;
  longint unsigned page;
  longint unsigned busy[BUSY_PAGES];
  bit busy_on;
  int passes;
  int old_answers;
  bit superpage;

  function new(tb_env test_env);
    super.new(test_env);
    superpage = $test$plusargs("superpage");
    busy_on = 1'b0;
    passes = 0;
    old_answers = 0;
  endfunction

  // A 4K page shares its banks with the pages of its 2M region that agree in bits 16 and 12. The
  // bank of a 2M entry never holds a 4K entry of its own region, so its busy pages are taken
  // from other regions by the bank of their 4K entries.
  function bit same_bank(longint unsigned va);
    if (!superpage) return va[16] == page[16] && va[12] == page[12];
    return dkt_l2_pkg::l2_place(
        VPN_W'(va >> 12), SIZE_4K
    ).bank == dkt_l2_pkg::l2_place(
        VPN_W'(page >> 12), SIZE_2M
    ).bank;
  endfunction

  virtual function void build();
    longint unsigned base;
    longint unsigned gpa = 64'h2_0000_0000;
    int count = 0;

    if (superpage) begin
      base = nested(9, 9, PAGE_2M, PAGE_2M, vs, g);
      if (base == NO_ADDRESS) return;
      page = base + 64'h5_3000;
    end else begin
      vs   = guest_space(9, 9, PAGE_4K, g);
      page = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      check_address(page, "the fenced page");
      if (page == NO_ADDRESS) return;
      void'(dkt_dpi_cover(vs, page, PAGE_4K, G_RWX));
      base = page & ~64'h1f_ffff;
    end

    busy_space = host_space(9);
    probe_vs   = guest_space(9, 9, PAGE_4K, probe_g);
    for (int group = 1; group <= (superpage ? 64 : 1); group++)
    for (int index = 0; index < 512 && count < BUSY_PAGES; index++) begin
      longint unsigned region = superpage ? base ^ (longint'(group) << 21) : base;
      longint unsigned va = region | (longint'(index) << 12);
      if (!same_bank(va) || va == page) continue;
      busy[count] = va;
      if (dkt_dpi_map(busy_space, va, gpa + (longint'(count) << 12), PAGE_4K, VS_RWX) != 0)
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

  // The warming core looks up host pages only, so its L1 keeps the guest entry of the page.
  function bit busy_core(int core);
    return core == WARM_CORE || (core >= CONFIRM_CORE && core < PROBE_CORE);
  endfunction

  // Host lookups from five cores age in the bank, and address fences of another VM keep the
  // probe queue as full as the L2 lets it be.
  task keep_busy();
    int next[NUM_CORES];
    int fences = 0;
    foreach (next[c]) next[c] = c * 17;
    while (busy_on && !env.hung) begin
      for (int c = 0; c < NUM_CORES; c++)
      if (busy_core(c) && env.cores[c].queue.size() < 2) begin
        void'(send(c, request(busy_space, busy[next[c]%BUSY_PAGES] + 64'h10, ACC_LOAD), "busy"));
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
    for (int c = 0; c < NUM_CORES; c++)
      if (busy_core(c) || c == PROBE_CORE) env.cores[c].queue.delete();
  endtask

  // The lookup queued behind the fence is handshaken in the cycle after it and reaches dkt_l2
  // two cycles after the probe. The cold core looks up from 12 cycles before the fence offer,
  // so that its lookup can age in the bank before the probe arrives, to 7 cycles after it,
  // which covers a fence that waits for its grant.
  task pass(int delay);
    string name = $sformatf("probe guard pass %0d", delay);
    core_req_t fence_req = fence(vs, OP_HFENCE_VVMA, 1'b0, page, 1'b0);
    int offset = FIRST_OFFSET + delay % OFFSETS;
    longint start;
    tb_item fence_item;
    tb_item behind;
    tb_item first;
    tb_item again;
    tb_item looking_again;
    tb_item warm_again;
    tb_item cold;
    int version;

    // clear the page everywhere, then hold its old translation in the l2 and in one l1
    void'(send(FENCE_CORE, fence_req, {name, " clean-up"}));
    drain({name, " clean-up"});
    void'(send(WARM_CORE, request(vs, page + 64'h40, ACC_LOAD), {name, " warm"}));
    drain({name, " warm"});
    // A lookup from another core just after the warming walk still misses in the L2 and walks,
    // so the hit that marks the entry as held comes from a third core.
    void'(send(CONFIRM_CORE, request(vs, page + 64'h20, ACC_LOAD), {name, " l2 lookup"}));
    drain({name, " l2 lookup"});
    void'(send(CONFIRM_CORE + 1, request(vs, page + 64'h30, ACC_LOAD), {name, " l2 hit"}));
    drain({name, " l2 hit"});
    version = flip(leaf_addr(vs, page), PTE_WRITE);

    busy_on = 1'b1;
    fork
      keep_busy();
    join_none
    env.wait_cycles(LEAD + delay);

    start = env.cycle - longint'(FIRST_OFFSET) + 2;
    fence_item = send_at(FENCE_CORE, fence_req, name, start);
    behind = send(FENCE_CORE, request(vs, page + 64'hc0, ACC_LOAD), {name, " lookup behind"});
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
    wait_answered(behind);
    wait_answered(first);
    busy_on = 1'b0;
    @(posedge env.vif.clk);
    drain(name);
    if (is_old(behind, version)) old_answers++;
    if (is_old(first, version)) old_answers++;

    again = send(FENCE_CORE, request(vs, page + 64'h100, ACC_LOAD), {name, " again"});
    looking_again =
        send(LOOKUP_CORE, request(vs, page + 64'h120, ACC_LOAD), {name, " looking core again"});
    warm_again = send(WARM_CORE, request(vs, page + 64'h140, ACC_LOAD), {name, " warm core again"});
    cold = send(PROBE_CORE, request(vs, page + 64'h180, ACC_LOAD), {name, " other core"});
    drain({name, " check"});
    if (is_old(again, version))
      tb_log::error($sformatf("%s: the fencing core kept the old translation after the fence", name
                    ));
    if (is_old(looking_again, version))
      tb_log::error($sformatf(
                    "%s: the looking-up core kept the old translation after the fence", name));
    if (is_old(warm_again, version))
      tb_log::error($sformatf("%s: the warming core kept the old translation after the fence", name
                    ));
    if (is_old(cold, version))
      tb_log::error($sformatf("%s: another core saw the old translation after the fence", name));
    passes++;
  endtask

  virtual task body();
    quiet_memory(3);
    for (int i = 0; i < BUSY_PAGES; i++)
      void'(send(CONFIRM_CORE + i % 4, request(busy_space, busy[i], ACC_LOAD), "busy warm-up"));
    drain("busy warm-up");

    tb_guard_watch::trace    = $test$plusargs("trace_guard");
    tb_guard_watch::watched  = VPN_W'(page >> 12);
    tb_guard_watch::watching = 1'b1;
    for (int delay = 0; delay < PASSES && !env.hung; delay++) pass(delay);
    tb_guard_watch::watching = 1'b0;

    tb_log::measure("fence_probe_guard_passes", $sformatf("%0d", passes));
    tb_log::measure("fence_probe_guard_guarded_misses", $sformatf("%0d", tb_guard_watch::guarded));
    tb_log::measure("fence_probe_guard_miss_to_probe_done_max", $sformatf(
                    "%0d", tb_guard_watch::miss_lead_max));
    tb_log::measure("fence_probe_guard_probe_wait_max", $sformatf(
                    "%0d", tb_guard_watch::probe_wait_max));
    tb_log::measure("fence_probe_guard_bank_guarded_before", $sformatf(
                    "%0d", tb_guard_watch::bank_guarded_before));
    tb_log::measure("fence_probe_guard_bank_guarded_after", $sformatf(
                    "%0d", tb_guard_watch::bank_guarded));
    tb_log::measure("fence_probe_guard_bank_lead_max", $sformatf(
                    "%0d", tb_guard_watch::bank_lead_max));
    tb_log::info($sformatf(
                 "%0d hits of lookups made before the probe and granted ahead of it, %0d granted ahead of it with no entry held",
                 tb_guard_watch::bank_hits_before,
                 tb_guard_watch::bank_absent
                 ));
    tb_log::info($sformatf("%0d lookups behind the fence answered from the old tables", old_answers
                 ));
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
    if (tb_guard_watch::bank_guarded + tb_guard_watch::bank_guarded_before == 0)
      tb_log::error(
          "cover: no lookup of the fenced page won its bank while a covering probe waited there");
    if (!superpage && tb_guard_watch::bank_guarded == 0)
      tb_log::error(
          "cover: no lookup of the fenced page made after its probe was issued won the bank while that probe waited there");
  endtask
endclass
