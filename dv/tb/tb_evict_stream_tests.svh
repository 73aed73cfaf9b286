// core 0 switches through more contexts than the tables hold while cores 1 to 7 fence their own
// vms without pause
class tb_context_evict_stream_test extends tb_fence_base;
  localparam int GUESTS = 72;
  localparam int ASIDS = 2;
  localparam int HOST_EVERY = 4;
  localparam int PAGES = 3;
  localparam int STREAM_CORES = NUM_CORES - 1;
  localparam int STREAM_DEPTH = 2;

  // plusargs
  bit gvma;
  int passes;

  // core 0 contexts in switch order, PAGES pages each
  int context_space[$];
  string context_name[$];
  longint unsigned context_page[$];
  int guest_vmids;

  // one vm per stream core
  int stream_vs[STREAM_CORES];
  int stream_g[STREAM_CORES];
  longint unsigned stream_va[STREAM_CORES];
  longint unsigned stream_gpa[STREAM_CORES];

  bit stream_on;
  int stream_sent[NUM_CORES];
  tb_item stream_items[$];
  longint stream_start;
  longint stream_stop;

  bit starved;
  longint stopped_cycle;
  int switches;
  longint quiet_worst;
  longint stream_worst;
  string stream_worst_name;

  function new(tb_env test_env);
    super.new(test_env);
    gvma = 1'b0;
    passes = 2;
    guest_vmids = 0;
    stream_on = 1'b0;
    foreach (stream_sent[c]) stream_sent[c] = 0;
    stream_start = 0;
    stream_stop = 0;
    starved = 1'b0;
    stopped_cycle = -1;
    switches = 0;
    quiet_worst = 0;
    stream_worst = 0;
    stream_worst_name = "";
  endfunction

  virtual function void configure();
    int value;
    if ($value$plusargs("gvma=%d", value)) gvma = value != 0;
    void'($value$plusargs("passes=%d", passes));
  endfunction

  function void add_context(int space, string name);
    context_space.push_back(space);
    context_name.push_back(name);
    for (int p = 0; p < PAGES; p++) begin
      longint unsigned va = dkt_dpi_map_random(space, PAGE_4K, VS_RWX);
      check_address(va, name);
      if (va != NO_ADDRESS && dkt_dpi_cover(space, va, PAGE_4K, G_RWX) < 0)
        tb_log::error({"test setup: no g-stage page for ", name});
      context_page.push_back(va);
    end
  endfunction

  virtual function void build();
    int host_count = 0;

    // stream vms first, so their vmids and asids stay apart from core 0's
    foreach (stream_vs[k]) begin
      stream_vs[k] = guest_space(8, 8, PAGE_4K, stream_g[k]);
      stream_va[k] = dkt_dpi_map_random(stream_vs[k], PAGE_4K, VS_RWX);
      check_address(stream_va[k], "a stream page");
      if (stream_va[k] == NO_ADDRESS) continue;
      void'(dkt_dpi_cover(stream_vs[k], stream_va[k], PAGE_4K, G_RWX));
      stream_gpa[k] = final_gpa(stream_vs[k], stream_va[k]);
    end

    // guests of two asids each, with a host address space after every fourth
    for (int v = 0; v < GUESTS; v++) begin
      int g_mode = v % 3 == 2 ? 9 : 8;
      int vs_mode = v % 2 == 1 ? 9 : 8;
      int g;
      int vs = guest_space(g_mode, vs_mode, PAGE_4K, g);
      guest_vmids++;
      add_context(vs, $sformatf("guest %0d asid 0", v));
      for (int a = 1; a < ASIDS; a++) begin
        int other = dkt_dpi_space(SPACE_VS, vs_mode, g, next_asid);
        next_asid++;
        if (other < 0) begin
          tb_log::error("test setup: model out of address spaces");
          return;
        end
        dkt_dpi_set_pool(other, PAGE_4K);
        add_context(other, $sformatf("guest %0d asid %0d", v, a));
      end
      if (v % HOST_EVERY == HOST_EVERY - 1) begin
        int host = host_space(host_count % 2 == 0 ? 8 : 9);
        if (host < 0) begin
          tb_log::error("test setup: model out of address spaces");
          return;
        end
        add_context(host, $sformatf("host %0d", host_count));
        host_count++;
      end
    end

    if (context_space.size() <= CTX_ENTRIES || guest_vmids + STREAM_CORES <= VMID_ENTRIES)
      tb_log::error($sformatf(
                    "test setup: %0d contexts over %0d vmids fit the tables",
                    context_space.size(),
                    guest_vmids
                    ));
  endfunction

  function core_req_t stream_fence(int core);
    int k = core - 1;
    int n = stream_sent[core];
    if (gvma) begin
      int target = (k + n / 2) % STREAM_CORES;
      if (n % 2 == 0) return fence(stream_vs[target], OP_HFENCE_GVMA, 1, 0, 0);
      return fence(stream_vs[target], OP_HFENCE_GVMA, 0, stream_gpa[target] >> 2, 0);
    end
    case (n % 4)
      0: return fence(stream_vs[k], OP_SFENCE_VMA, 1, 0, 1);
      1: return fence(stream_vs[k], OP_HFENCE_VVMA, 1, 0, 1);
      2: return fence(stream_vs[k], OP_SFENCE_VMA, 1, 0, 0);
      default: return fence(stream_vs[k], OP_SFENCE_VMA, 0, stream_va[k], 0);
    endcase
  endfunction

  task stream();
    while (stream_on && !env.hung) begin
      for (int c = 1; c < NUM_CORES; c++)
      if (env.cores[c].queue.size() < STREAM_DEPTH) begin
        core_req_t req = stream_fence(c);
        stream_items.push_back(send(c, req, {"stream ", fence_name(req)}));
        stream_sent[c]++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  function longint fences_between(longint first, longint last);
    longint count = 0;
    foreach (stream_items[i])
    if (stream_items[i].accept_cycle >= first && stream_items[i].accept_cycle < last) count++;
    return count;
  endfunction

  // a few pages of one context, answered before the next switch
  task switch_to(int index, bit under_stream);
    tb_item items[PAGES];
    bit done;
    longint bound = env.response_bound();

    for (int p = 0; p < PAGES; p++) begin
      core_req_t req = request(
          context_space[index],
          context_page[index*PAGES+p] + 64'(8 * p),
          p == 1 ? ACC_STORE : ACC_LOAD
      );
      items[p] = send(0, req, $sformatf("%s page %0d", context_name[index], p));
    end
    switches++;

    done = 1'b0;
    while (!done && !env.hung) begin
      done = 1'b1;
      foreach (items[p]) begin
        if (!items[p].answered) done = 1'b0;
        if (!items[p].answered && items[p].accept_cycle >= 0 && !items[p].late_reported &&
            env.cycle - items[p].accept_cycle > bound)
          report_late(items[p]);
      end

      // the stream stops at the first late answer, to tell starvation by the fences from a hang
      if (starved && stopped_cycle < 0) begin
        stopped_cycle = env.cycle;
        if (stream_on) begin
          stream_on   = 1'b0;
          stream_stop = env.cycle;
        end
      end
      if (starved && env.cycle - stopped_cycle > bound) break;
      if (!done) @(posedge env.vif.clk);
    end

    foreach (items[p]) begin
      longint latency = items[p].answer_cycle - items[p].accept_cycle;
      if (!items[p].answered) begin
        if (items[p].late_reported)
          tb_log::error($sformatf(
                        "core 0 %s: still no response %0d cycles after the fence stream stopped",
                        items[p].name,
                        bound
                        ));
        continue;
      end
      if (items[p].late_reported)
        tb_log::info($sformatf(
                     "core 0 %s: answered in cycle %0d, %0d cycles after its handshake and %0d after the fence stream stopped",
                     items[p].name,
                     items[p].answer_cycle,
                     latency,
                     items[p].answer_cycle - stopped_cycle
                     ));
      else if (latency > bound)
        tb_log::error($sformatf(
                      "core 0 %s: answered %0d cycles after its handshake in cycle %0d, bound %0d",
                      items[p].name,
                      latency,
                      items[p].accept_cycle,
                      bound
                      ));
      if (under_stream && latency > stream_worst) begin
        stream_worst = latency;
        stream_worst_name = items[p].name;
      end
      if (!under_stream && latency > quiet_worst) quiet_worst = latency;
    end
  endtask

  function void report_late(tb_item item);
    item.late_reported = 1'b1;
    tb_log::error($sformatf(
                  "core 0 %s: no response %0d cycles after its handshake in cycle %0d, %0d fences of cores 1 to 7 handshaken meanwhile: %s",
                  item.name,
                  env.response_bound(),
                  item.accept_cycle,
                  fences_between(
                      item.accept_cycle, env.cycle
                  ),
                  describe_request(
                      item.req
                  )
                  ));
    if (!starved) env.report_outstanding();
    starved = 1'b1;
  endfunction

  function longint context_steps();
    longint sum = 0;
    foreach (tb_probe::context_steps[c]) sum += tb_probe::context_steps[c];
    return sum;
  endfunction

  function longint vmid_steps();
    longint sum = 0;
    foreach (tb_probe::vs_steps[v]) sum += tb_probe::vs_steps[v] + tb_probe::g_steps[v];
    return sum;
  endfunction

  virtual task body();
    string variant = gvma ? "gvma" : "vvma";
    longint fence_worst = 0;
    longint window;
    longint stream_fences;
    longint steps_ctx;
    longint steps_vmid;
    int stream_switches;
    quiet_memory(4);
    env.axi.latency_min = 2;
    env.axi.latency_max = 6;

    // stream vms hold translations, so their first fences advance live epochs
    foreach (stream_vs[k])
      void'(send(k + 1, request(stream_vs[k], stream_va[k], ACC_LOAD), "stream warm"));
    drain("stream warm-up");

    // one pass without fences fills both tables
    for (int i = 0; i < context_space.size() && !starved && !env.hung; i++) switch_to(i, 1'b0);
    drain("quiet pass");
    tb_log::info($sformatf(
                 "quiet pass: %0d contexts over %0d vmids, worst core 0 latency %0d",
                 context_space.size(),
                 guest_vmids,
                 quiet_worst
                 ));

    steps_ctx = context_steps();
    steps_vmid = vmid_steps();
    stream_on = 1'b1;
    stream_start = env.cycle;
    fork
      stream();
    join_none
    stream_switches = switches;
    for (int pass = 0; pass < passes && !starved && !env.hung; pass++)
      for (int i = 0; i < context_space.size() && !starved && !env.hung; i++) switch_to(i, 1'b1);
    if (stream_on) begin
      stream_on   = 1'b0;
      stream_stop = env.cycle;
    end
    stream_switches = switches - stream_switches;
    drain("fence stream");

    foreach (stream_items[i])
      if (stream_items[i].answered) begin
        longint latency = stream_items[i].answer_cycle - stream_items[i].accept_cycle;
        if (latency > fence_worst) fence_worst = latency;
        if (latency > env.response_bound())
          tb_log::error($sformatf(
                        "core %0d %s: answered %0d cycles after its handshake in cycle %0d, bound %0d",
                        stream_items[i].core,
                        stream_items[i].name,
                        latency,
                        stream_items[i].accept_cycle,
                        env.response_bound()
                        ));
      end
    window = stream_stop - stream_start;
    stream_fences = fences_between(stream_start, stream_stop);

    tb_log::info($sformatf(
                 "%s stream: %0d switches of core 0 over %0d contexts in %0d cycles, %0d fences of cores 1 to 7, worst fence answer %0d cycles",
                 variant,
                 stream_switches,
                 context_space.size(),
                 window,
                 stream_fences,
                 fence_worst
                 ));
    tb_log::info($sformatf(
                 "worst core 0 latency %0d (%s), bound %0d, %0d context and %0d vmid epoch steps under the stream",
                 stream_worst,
                 stream_worst_name,
                 env.response_bound(),
                 context_steps() - steps_ctx,
                 vmid_steps() - steps_vmid
                 ));
    if (2 * stream_fences < window)
      tb_log::error($sformatf(
                    "cover: fences were handshaken in only %0d of the %0d cycles of the stream",
                    stream_fences,
                    window
                    ));
    tb_log::measure($sformatf("context_evict_stream_%s_core0_latency_max", variant), $sformatf(
                    "%0d", stream_worst));
    tb_log::measure("context_evict_stream_quiet_core0_latency_max", $sformatf("%0d", quiet_worst));
    tb_log::measure($sformatf("context_evict_stream_%s_fences_per_cycle", variant), $sformatf(
                    "%0.3f", window > 0 ? real'(stream_fences) / real'(window) : 0.0));
  endtask
endclass
