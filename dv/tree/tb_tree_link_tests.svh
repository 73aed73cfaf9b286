// flit delay of one link direction, in the arguments of set_flit_delay
typedef struct {
  int request_delay;
  int request_spread;
  int response_delay;
  int response_spread;
  bit classes_apart;
} tb_flit_setting;

function automatic int tree_depth(int node);
  int depth = 0;
  for (int current = node; current != ROOT_INSTANCE; current = parent_of(current)) depth++;
  return depth;
endfunction

// local and broadcast fences over random traffic while every link delays its flits, then a
// restart hold raised at the deepest leaf and carried up and down through delayed links
class tb_bcast_flit_delay_test extends tb_bcast_walk_mix_test;
  localparam int PHASE_REQUESTS = 1200;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 0;
    fences = 1000000;
    stream_misses = 2;
  endfunction

  function void set_lines(tb_flit_setting settings[NUM_LINKS][2], int credit_delays[NUM_LINKS][2]);
    foreach (settings[l]) begin
      for (int d = 0; d < 2; d++) begin
        tb_flit_setting setting = settings[l][d];
        tree.set_flit_delay(l, d[0], setting.request_delay, setting.request_spread,
                            setting.response_delay, setting.response_spread, setting.classes_apart);
        tree.monitors[l][d].clear_transit();
      end
      tree.set_credit_delay(l, credit_delays[l][0], credit_delays[l][1]);
    end
  endfunction

  function longint passed_total(int flit_class);
    longint total = 0;
    foreach (tree.lines[l])
    for (int d = 0; d < 2; d++) total += tree.lines[l][d].passed[flit_class];
    return total;
  endfunction

  function longint starved_total(int flit_class);
    longint total = 0;
    foreach (tree.monitors[l])
    for (int d = 0; d < 2; d++) total += tree.monitors[l][d].starved_cycles[flit_class];
    return total;
  endfunction

  // A line that keeps the classes in order and has one delay for both delivers every flit exactly
  // that many cycles after it was sent.
  function void check_transit(string name, tb_flit_setting settings[NUM_LINKS][2]);
    foreach (settings[l])
    for (int d = 0; d < 2; d++) begin
      tb_link_monitor monitor = tree.monitors[l][d];
      tb_flit_setting setting = settings[l][d];
      string line = "";
      for (int c = 0; c < SDN_CLASSES; c++) begin
        line = {line, $sformatf(" %0d to %0d", monitor.transit_min[c], monitor.transit_max[c])};
        if (setting.classes_apart || setting.request_spread != 0 || setting.response_spread != 0 ||
            setting.request_delay != setting.response_delay)
          continue;
        if (monitor.transit_min[c] < 0)
          tb_log::error($sformatf(
                        "cover: %s carried no class %0d flit in phase %s", monitor.name, c, name));
        else if (monitor.transit_min[c] != setting.request_delay ||
                 monitor.transit_max[c] != setting.request_delay)
          tb_log::error($sformatf(
                        "%s: class %0d flits took %0d to %0d cycles in phase %s, the line delay is %0d",
                        monitor.name,
                        c,
                        monitor.transit_min[c],
                        monitor.transit_max[c],
                        name,
                        setting.request_delay
                        ));
      end
      tb_log::info($sformatf("%s: transit of request and response flits%s", monitor.name, line));
    end
  endfunction

  task phase(string name, tb_flit_setting settings[NUM_LINKS][2], int credit_delays[NUM_LINKS][2],
             bit stream_hold);
    longint passed_before[SDN_CLASSES];
    longint starved_before = starved_total(CLASS_REQUEST);
    drain_tree({"before ", name});
    set_lines(settings, credit_delays);
    foreach (passed_before[c]) passed_before[c] = passed_total(c);
    tb_log::info($sformatf("flit delay phase %s", name));
    tree.set_memory(1, 12);
    foreach (tree.envs[i]) tree.envs[i].randomize_rates();
    requests = sent + PHASE_REQUESTS;

    // a burst from every instance, then fences of every form, 60% of them broadcast
    for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = 6; c < NUM_CORES; c++) for (int n = 0; n < 2; n++) issue_fence(i, c, 100);
    traffic(64'h7fff_ffff_ffff, 60, 60);
    drain_tree(name);
    if (stream_hold) begin
      tree.set_rates(100, 100);
      tree.set_memory(40, 40);
      stream(3);
    end
    check_hold_spans(name);
    check_transit(name, settings);
    tb_log::info($sformatf(
                 "phase %s: %0d response flits passed earlier request flits, %0d request flits passed earlier responses, %0d cycles out of request credit",
                 name,
                 passed_total(
                     CLASS_RESPONSE
                 ) - passed_before[CLASS_RESPONSE],
                 passed_total(
                     CLASS_REQUEST
                 ) - passed_before[CLASS_REQUEST],
                 starved_total(
                     CLASS_REQUEST
                 ) - starved_before
                 ));
  endtask

  function void cover_passed(string name, longint responses_before);
    if (passed_total(CLASS_RESPONSE) == responses_before)
      tb_log::error($sformatf(
                    "cover: no response flit passed a request flit on the way in phase %s", name));
  endfunction

  virtual task body();
    tb_flit_setting settings[NUM_LINKS][2];
    int credit_delays[NUM_LINKS][2];
    longint responses_before;
    longint starved_before;

    // each link direction its own delay, both classes alike and in order
    settings[0][0] = '{3, 0, 3, 0, 1'b0};
    settings[0][1] = '{6, 0, 6, 0, 1'b0};
    settings[1][0] = '{1, 0, 1, 0, 1'b0};
    settings[1][1] = '{2, 0, 2, 0, 1'b0};
    settings[2][0] = '{9, 0, 9, 0, 1'b0};
    settings[2][1] = '{4, 0, 4, 0, 1'b0};
    credit_delays  = '{'{0, 0}, '{0, 0}, '{0, 0}};
    phase("fixed delays, classes in order", settings, credit_delays, 1'b0);

    // requests 1 to 24 cycles, responses 1 to 4, so responses pass requests, and a hold
    foreach (settings[l]) for (int d = 0; d < 2; d++) settings[l][d] = '{1, 23, 1, 3, 1'b1};
    credit_delays = '{'{0, 8}, '{5, 0}, '{16, 16}};
    responses_before = passed_total(CLASS_RESPONSE);
    phase("random delays, classes apart", settings, credit_delays, 1'b1);
    cover_passed("random delays, classes apart", responses_before);

    // requests near the longest delay, responses at once, and slow credits
    foreach (settings[l]) for (int d = 0; d < 2; d++) settings[l][d] = '{48, 16, 1, 1, 1'b1};
    credit_delays = '{'{24, 24}, '{24, 24}, '{24, 24}};
    responses_before = passed_total(CLASS_RESPONSE);
    starved_before = starved_total(CLASS_REQUEST);
    phase("slow requests, fast responses", settings, credit_delays, 1'b0);
    cover_passed("slow requests, fast responses", responses_before);
    if (starved_total(CLASS_REQUEST) == starved_before)
      tb_log::error(
          "cover: no link ran out of request credit in phase slow requests, fast responses");

    tree.set_rates(100, 100);
    tree.set_memory(1, 12);
    final_sweep();
    check_hold_spans("final sweep");
    check_one_per_cycle("flit delay");
    tb_log::info($sformatf(
                 "%0d translations, %0d fences, %0d hold spans checked, %0d hold rises",
                 sent,
                 fenced,
                 holds_checked,
                 hold_rises()
                 ));
  endtask
endclass

// a lone broadcast fence from every origin with the same flit delay on every link, against T
class tb_bcast_flit_time_test extends tb_tree_test;
  localparam int TREE_DEPTH = 2;
  localparam int IDLE_GAP = 16;

  int delays[$];
  longint worst_slack;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    delays = '{1, 8, 24};
    worst_slack = -1;
  endfunction

  virtual function void build();
    build_world(2, 1, 1, 4);
  endfunction

  // P of T. No translation is sent, so the arrays stay empty and no G leaf size is held, which
  // leaves 1 cycle for the G-TLB probe of hfence.gvma with an address.
  function int probe_cycles(int form);
    if (!form[1]) return 0;
    return form / 4 == GROUP_HFENCE_GVMA ? 1 : 3;
  endfunction

  task measure(int delay, int origin, int form, output longint completion);
    int space = random_space(guest_form(form));
    int depth = tree_depth(origin);
    int bound = 2 * (depth + TREE_DEPTH) * (2 + delay) + 10 + probe_cycles(form);
    string name = $sformatf("%s from instance %0d, flit delay %0d", form_name(form), origin, delay);
    tb_tree_fence fence;
    completion = 0;

    tree.wait_idle(4 * env.response_bound(), {"before ", name});
    tree.wait_cycles(IDLE_GAP);
    fence = tree.fence(origin, 7, fence_request(form, space, random_page(space), 1'b1), name);
    while (!fence.answered && !tree.hung()) @(posedge tree.envs[0].vif.clk);
    if (!fence.answered) return;
    completion = fence.completion;
    tb_log::info(
        $sformatf(
        "%s: answered %0d cycles after its handshake, T is %0d", name, fence.completion, bound));
    if (worst_slack < 0 || longint'(bound) - completion < worst_slack)
      worst_slack = longint'(bound) - completion;
    if (completion > longint'(bound))
      tb_log::error($sformatf(
                    "%s: answered %0d cycles after its handshake, T = 2 x (%0d + %0d) x (2 + %0d) + 10 + %0d = %0d",
                    name,
                    fence.completion,
                    depth,
                    TREE_DEPTH,
                    delay,
                    probe_cycles(
                        form
                    ),
                    bound
                    ));
  endtask

  virtual task body();
    int forms[4] = '{
        4 * GROUP_SFENCE_HOST + 0,
        4 * GROUP_HFENCE_GVMA + 1,
        4 * GROUP_HFENCE_VVMA + 3,
        4 * GROUP_HFENCE_GVMA + 3
    };
    tree.set_rates(100, 100);
    tree.set_memory(1, 4);
    foreach (delays[k]) begin
      longint slowest[NUM_INSTANCES];
      foreach (tree.links[l]) begin
        tree.set_flit_delay(l, 1'b0, delays[k], 0, delays[k], 0, 1'b0);
        tree.set_flit_delay(l, 1'b1, delays[k], 0, delays[k], 0, 1'b0);
        tree.monitors[l][0].clear_transit();
        tree.monitors[l][1].clear_transit();
      end
      foreach (slowest[i]) slowest[i] = 0;
      for (int origin = 0; origin < NUM_INSTANCES && !tree.hung(); origin++)
      foreach (forms[f]) begin
        longint completion;
        measure(delays[k], origin, forms[f], completion);
        if (completion > slowest[origin]) slowest[origin] = completion;
      end
      foreach (slowest[i])
      tb_log::measure($sformatf("bcast_flit_time_f%0d_from_%0d", delays[k], i), $sformatf(
                      "%0d", slowest[i]));

      // every flit of the round crossed its link in exactly F cycles
      foreach (tree.monitors[l])
      for (int d = 0; d < 2; d++)
      for (int c = 0; c < SDN_CLASSES; c++)
      if (tree.monitors[l][d].transit_min[c] != delays[k] ||
                tree.monitors[l][d].transit_max[c] != delays[k])
        tb_log::error($sformatf(
                      "%s: class %0d flits took %0d to %0d cycles, the line delay is %0d",
                      tree.monitors[l][d].name,
                      c,
                      tree.monitors[l][d].transit_min[c],
                      tree.monitors[l][d].transit_max[c],
                      delays[k]
                      ));
    end
    tb_log::measure("bcast_flit_time_least_slack", $sformatf("%0d", worst_slack));
  endtask
endclass
