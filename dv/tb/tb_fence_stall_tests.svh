// a fence as the stall watch follows it from its handshake to the acceptance of its response
class tb_stall_fence;
  tb_item item;
  int core;
  longint handshake;
  longint effect;
  longint valid_cycle;
  longint accept_cycle;
  longint held_mark;
  longint held_to_valid;
  longint held_to_accept;

  // ports whose translation response was valid two cycles after the handshake
  bit [NUM_CORES-1:0] earlier;
  bit snapped;
  longint last_release;
  bit uncovered_waiting;

  function new(tb_item fence_item, int fence_core, longint cycle, longint held);
    item = fence_item;
    core = fence_core;
    handshake = cycle;
    effect = cycle + 2;
    valid_cycle = -1;
    accept_cycle = -1;
    held_mark = held;
    held_to_valid = 0;
    held_to_accept = 0;
    earlier = '0;
    snapped = 1'b0;
    last_release = cycle;
    uncovered_waiting = 1'b0;
  endfunction
endclass

// Samples every port one time unit before the env does, so a fence answer is seen before the
// translations accepted in its cycle are checked, and steers the ready of toggling cores. No leaf
// of these tests is global, so an ASID fence covers every translation of its ASID.
class tb_stall_watch;
  tb_env env;
  bit toggle[NUM_CORES];
  int phase[NUM_CORES];

  // port state of the last cycle
  longint first_valid[NUM_CORES];
  bit was_valid[NUM_CORES];
  bit was_taken[NUM_CORES];

  // requests by core and id
  bit open[NUM_CORES][NUM_REQ_IDS];
  longint taken_cycle[NUM_CORES][NUM_REQ_IDS];
  longint taken_held[NUM_CORES][NUM_REQ_IDS];
  longint taken_fences[NUM_CORES][NUM_REQ_IDS];

  // the last acceptance on each port
  longint last_taken[NUM_CORES];
  longint last_taken_first[NUM_CORES];
  longint last_taken_handshake[NUM_CORES];
  bit last_taken_fence[NUM_CORES];

  tb_stall_fence fences[$];
  tb_stall_fence closed[$];

  // cycles in which at least one core held a response back
  longint held_cycles;
  longint fence_handshakes;
  longint handshakes;
  longint acceptances;
  longint covered_waited;
  longint answered_ahead;
  longint worst_latency;
  int late_shown;
  longint late_behind_fence;

  function new(tb_env test_env);
    env = test_env;
    foreach (toggle[c]) begin
      toggle[c] = 1'b0;
      phase[c]  = 0;
    end
    held_cycles = 0;
    fence_handshakes = 0;
    handshakes = 0;
    acceptances = 0;
    covered_waited = 0;
    answered_ahead = 0;
    worst_latency = 0;
    late_shown = 0;
    late_behind_fence = 0;
    clear_ports();
  endfunction

  function void clear_ports();
    foreach (first_valid[c]) begin
      first_valid[c] = -1;
      was_valid[c]   = 1'b0;
      was_taken[c]   = 1'b0;
      last_taken[c]  = -1;
      foreach (open[c][i]) open[c][i] = 1'b0;
    end
    fences.delete();
  endfunction

  task run();
    forever begin
      @(posedge env.vif.clk);
      #(DRIVE_DELAY + SAMPLE_DELAY - 1);
      observe();
    end
  endtask

  // one walk time of the response bound, granted for each fence handshaken while a request is open
  function longint walk_time();
    return 24 * (longint'(env.axi.response_bound()) + 8);
  endfunction

  function tb_stall_fence find_open(tb_item item);
    foreach (fences[i]) if (fences[i].item == item) return fences[i];
    return null;
  endfunction

  function tb_stall_fence record(tb_item item);
    foreach (closed[i]) if (closed[i].item == item) return closed[i];
    return find_open(item);
  endfunction

  function void observe();
    bit held = 1'b0;
    if (!env.vif.rst_n) begin
      clear_ports();
      return;
    end

    foreach (env.cores[c])
    if (env.vif.core_resp_valid[c] && !env.vif.core_resp_ready[c]) held = 1'b1;
    if (held) held_cycles++;

    // every port's first valid cycle is known before any fence answer of this cycle is judged
    foreach (env.cores[c])
    if (env.vif.core_resp_valid[c] && (!was_valid[c] || was_taken[c])) first_valid[c] = env.cycle;
    foreach (env.cores[c])
    if (env.vif.core_resp_valid[c] && first_valid[c] == env.cycle) offered(c);

    foreach (fences[i])
    if (!fences[i].snapped && env.cycle >= fences[i].handshake + 2) snap(fences[i]);

    // acceptances ahead of handshakes, because an id is free again in the cycle of its acceptance
    foreach (env.cores[c]) if (env.vif.core_resp_valid[c] && env.vif.core_resp_ready[c]) taken(c);
    foreach (env.cores[c]) if (env.vif.core_req_valid[c] && env.vif.core_req_ready[c]) handshake(c);

    foreach (env.cores[c]) begin
      was_valid[c] = env.vif.core_resp_valid[c];
      was_taken[c] = env.vif.core_resp_valid[c] && env.vif.core_resp_ready[c];
      if (toggle[c])
        env.cores[c].ready_percent = (env.cycle + 1 + longint'(phase[c])) % 2 == 0 ? 100 : 0;
    end
  endfunction

  function void snap(tb_stall_fence fence);
    fence.snapped = 1'b1;
    foreach (env.cores[c])
    if (env.vif.core_resp_valid[c]) begin
      tb_item item = env.cores[c].outstanding[env.vif.core_resp[c].id];
      if (item != null && item.req.op == OP_TRANSLATE) fence.earlier[c] = 1'b1;
    end
  endfunction

  function void offered(int c);
    core_resp_t resp = env.vif.core_resp[c];
    tb_item item = env.cores[c].outstanding[resp.id];
    longint latency;
    longint allowance;
    if (!open[c][resp.id] || item == null) begin
      tb_log::error($sformatf(
                    "core %0d offers a response with id %0d, which has no request outstanding: %s",
                    c,
                    resp.id,
                    describe_response(
                        resp
                    )
                    ));
      return;
    end

    // the response bound, without the cycles in which any core held a response back
    latency   = env.cycle - taken_cycle[c][resp.id] - (held_cycles - taken_held[c][resp.id]);
    allowance = env.response_bound() + (fence_handshakes - taken_fences[c][resp.id]) * walk_time();
    if (latency > worst_latency) worst_latency = latency;
    if (latency > allowance)
      tb_log::error($sformatf(
                    "core %0d %s id %0d: valid %0d cycles after its handshake in cycle %0d, not counting held cycles, bound %0d: %s",
                    c,
                    item.name,
                    resp.id,
                    latency,
                    taken_cycle[c][resp.id],
                    allowance,
                    describe_request(
                        item.req
                    )
                    ));
    if (item.req.op != OP_TRANSLATE) fence_offered(c, item);
  endfunction

  // every covered translation that was valid on a port when the fence took effect must have
  // been accepted in an earlier cycle
  function void fence_offered(int c, tb_item item);
    tb_stall_fence fence = find_open(item);
    if (fence == null) begin
      tb_log::error($sformatf(
                    "core %0d %s: answered before the watch saw its handshake", c, item.name));
      return;
    end
    if (!fence.snapped) snap(fence);
    fence.valid_cycle   = env.cycle;
    fence.held_to_valid = held_cycles - fence.held_mark;

    foreach (env.cores[k]) begin
      tb_item other;
      core_resp_t resp;
      if (k == c || !env.vif.core_resp_valid[k]) continue;
      resp  = env.vif.core_resp[k];
      other = env.cores[k].outstanding[resp.id];
      if (other == null || other.req.op != OP_TRANSLATE) continue;
      if (first_valid[k] <= fence.effect && covers_response(item.req, other.req, resp, 1'b1)) begin
        tb_log::error($sformatf(
                      "core %0d %s handshaken in cycle %0d: answered in cycle %0d while core %0d still holds %s, valid since cycle %0d and covered by the fence: %s",
                      c,
                      item.name,
                      fence.handshake,
                      env.cycle,
                      k,
                      other.name,
                      first_valid[k],
                      describe_response(
                          resp
                      )
                      ));
      end else if (fence.earlier[k]) begin
        fence.uncovered_waiting = 1'b1;
      end
    end
    if (fence.uncovered_waiting) answered_ahead++;
    if (env.cycle - fence.last_release > 64) late_answer(c, item, fence);
  endfunction

  // a fence answered long after the responses valid at its take-effect, with the acceptance just before it
  function void late_answer(int c, tb_item item, tb_stall_fence fence);
    int k = 0;
    foreach (last_taken[i]) if (last_taken[i] > last_taken[k]) k = i;
    if (last_taken_fence[k]) late_behind_fence++;
    if (late_shown >= 8) return;
    late_shown++;
    tb_log::info($sformatf(
                 "core %0d %s handshaken in cycle %0d: valid in cycle %0d, %0d cycles after the last response valid at its take-effect was accepted. The acceptance before it was on core %0d in cycle %0d, a %s response handshaken in cycle %0d and valid from cycle %0d.",
                 c,
                 item.name,
                 fence.handshake,
                 env.cycle,
                 env.cycle - fence.last_release,
                 k,
                 last_taken[k],
                 last_taken_fence[k] ? "fence" : "translation",
                 last_taken_handshake[k],
                 last_taken_first[k]
                 ));
  endfunction

  function void taken(int c);
    core_resp_t resp = env.vif.core_resp[c];
    tb_item item = env.cores[c].outstanding[resp.id];
    if (!open[c][resp.id]) return;
    open[c][resp.id] = 1'b0;
    acceptances++;
    last_taken[c] = env.cycle;
    last_taken_first[c] = first_valid[c];
    last_taken_handshake[c] = taken_cycle[c][resp.id];
    last_taken_fence[c] = item != null && item.req.op != OP_TRANSLATE;
    foreach (fences[i])
    if (fences[i].earlier[c] && fences[i].valid_cycle < 0) begin
      fences[i].earlier[c]   = 1'b0;
      fences[i].last_release = env.cycle;
      if (item != null && covers_response(
              fences[i].item.req, item.req, resp, 1'b1
          ) && first_valid[c] <= fences[i].effect)
        covered_waited++;
    end
    if (item != null && item.req.op != OP_TRANSLATE)
      for (int i = 0; i < fences.size(); i++)
      if (fences[i].item == item) begin
        fences[i].accept_cycle   = env.cycle;
        fences[i].held_to_accept = held_cycles - fences[i].held_mark;
        closed.push_back(fences[i]);
        fences.delete(i);
        break;
      end
  endfunction

  function void handshake(int c);
    core_req_t req = env.vif.core_req[c];
    tb_item item = env.cores[c].current;
    if (item == null) return;
    if (open[c][req.id])
      tb_log::error($sformatf("core %0d: id %0d handshaken while still outstanding", c, req.id));
    open[c][req.id] = 1'b1;
    taken_cycle[c][req.id] = env.cycle;
    taken_held[c][req.id] = held_cycles;
    taken_fences[c][req.id] = fence_handshakes;
    handshakes++;
    if (req.op != OP_TRANSLATE) begin
      tb_stall_fence fence = new(item, c, env.cycle, held_cycles);
      fences.push_back(fence);
      fence_handshakes++;
    end
  endfunction

  function void final_check();
    int left = 0;
    foreach (open[c, i]) if (open[c][i]) left++;
    if (left != 0 || handshakes != acceptances)
      tb_log::error($sformatf(
                    "%0d requests handshaken, %0d responses accepted, %0d still outstanding",
                    handshakes,
                    acceptances,
                    left
                    ));
    tb_log::info($sformatf(
                 "%0d requests and %0d fences followed, %0d held cycles, %0d covered responses accepted before their fence answers, %0d fences answered while an older uncovered response waited",
                 handshakes,
                 fence_handshakes,
                 held_cycles,
                 covered_waited,
                 answered_ahead
                 ));
  endfunction
endclass

// local fences of every form while cores hold their responses back
class tb_fence_stall_test extends tb_fence_base;
  localparam int FORMS = 16;
  localparam int PAGES = 8 * FORMS;
  localparam int LOOKUPS = 8;

  tb_stall_watch watch;
  int vs;
  int g;
  int host;
  int other_vs;
  int other_g;
  longint unsigned guest_page[PAGES];
  longint unsigned host_page[PAGES];
  int next_page;

  // figures by form
  longint idle_valid[FORMS];
  longint idle_accept[FORMS];
  longint release_worst;
  longint toggle_valid_worst;
  longint toggle_accept_worst;
  longint self_release_worst;
  int other_fences_during;
  int other_fences_sent;
  int held_old;

  function new(tb_env test_env);
    super.new(test_env);
    next_page = 0;
    release_worst = 0;
    toggle_valid_worst = 0;
    toggle_accept_worst = 0;
    self_release_worst = 0;
    other_fences_during = 0;
    other_fences_sent = 0;
    held_old = 0;
  endfunction

  virtual function void build();
    vs = guest_space(9, 9, PAGE_4K, g);
    host = host_space(9);
    other_vs = guest_space(8, 8, PAGE_4K, other_g);
    foreach (guest_page[p]) begin
      guest_page[p] = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
      check_address(guest_page[p], "a guest page");
      if (guest_page[p] != NO_ADDRESS) void'(dkt_dpi_cover(vs, guest_page[p], PAGE_4K, G_RWX));
      host_page[p] = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
      check_address(host_page[p], "a host page");
    end
  endfunction

  function bit guest_form(int form);
    return form < 10 || form >= 14;
  endfunction

  function core_req_t form_fence(int form, longint unsigned page);
    longint unsigned gpa = final_gpa(vs, page) >> 2;
    case (form)
      0: return fence(vs, OP_HFENCE_GVMA, 1, 0, 1);
      1: return fence(vs, OP_HFENCE_GVMA, 1, 0, 0);
      2: return fence(vs, OP_HFENCE_GVMA, 0, gpa, 0);
      3: return fence(vs, OP_HFENCE_GVMA, 0, gpa, 1);
      4: return fence(vs, OP_HFENCE_VVMA, 1, 0, 1);
      5: return fence(vs, OP_HFENCE_VVMA, 1, 0, 0);
      6: return fence(vs, OP_HFENCE_VVMA, 0, page, 1);
      7: return fence(vs, OP_HFENCE_VVMA, 0, page, 0);
      8: return fence(vs, OP_SFENCE_VMA, 1, 0, 1);
      9: return fence(vs, OP_SFENCE_VMA, 0, page, 0);
      10: return fence(host, OP_SFENCE_VMA, 1, 0, 1);
      11: return fence(host, OP_SFENCE_VMA, 1, 0, 0);
      12: return fence(host, OP_SFENCE_VMA, 0, page, 1);
      13: return fence(host, OP_SFENCE_VMA, 0, page, 0);
      14: return fence(vs, OP_HFENCE_GVMA, 1, 0, 0, 1);
      default: return fence(vs, OP_HFENCE_VVMA, 0, page, 0, 1);
    endcase
  endfunction

  // a fresh page of the form's own space for every pass, with the leaf the form orders
  function void take_page(int form, output longint unsigned page, output longint unsigned leaf,
                          output int space);
    int index = next_page % PAGES;
    next_page++;
    space = guest_form(form) ? vs : host;
    page  = guest_form(form) ? guest_page[index] : host_page[index];
    if (form < 4 || form == 14) leaf = g_leaf_addr(vs, g, page);
    else leaf = leaf_addr(space, page);
  endfunction

  // a page that the form does not cover
  function core_req_t unrelated_lookup(int form);
    if (guest_form(form)) return request(host, host_page[PAGES-1] + 64'h18, ACC_LOAD);
    return request(vs, guest_page[PAGES-1] + 64'h18, ACC_LOAD);
  endfunction

  function core_req_t other_vm_fence();
    return fence(other_vs, OP_HFENCE_VVMA, 1, 0, 1);
  endfunction

  task wait_valid(tb_item item, longint limit);
    longint start = env.cycle;
    while (item.valid_cycle < 0 && !env.hung && env.cycle - start < limit) @(posedge env.vif.clk);
  endtask

  task wait_until(longint cycle);
    while (env.cycle < cycle && !env.hung) @(posedge env.vif.clk);
  endtask

  function void ready_all();
    foreach (env.cores[c]) begin
      watch.toggle[c] = 1'b0;
      env.cores[c].ready_percent = 100;
    end
  endfunction

  // the block idle, every core ready
  task idle_pass(int form);
    longint unsigned page;
    longint unsigned leaf;
    int space;
    core_req_t fence_req;
    tb_item fence_item;
    string name;
    take_page(form, page, leaf, space);
    fence_req = form_fence(form, page);
    name = {fence_name(fence_req), " idle"};
    void'(send(1, request(space, page + 64'h40, ACC_LOAD), {name, " warm"}));
    drain({name, " warm-up"});
    env.wait_cycles(8);

    fence_item = send(0, fence_req, name);
    drain(name);
    idle_valid[form]  = fence_item.valid_cycle - fence_item.accept_cycle;
    idle_accept[form] = fence_item.answer_cycle - fence_item.accept_cycle;
    tb_log::measure($sformatf("fence_stall_idle_valid %s", fence_name(fence_req)), $sformatf(
                    "%0d", idle_valid[form]));
    tb_log::measure($sformatf("fence_stall_idle_accept %s", fence_name(fence_req)), $sformatf(
                    "%0d", idle_accept[form]));
  endtask

  // Core 2 holds an old covered response and core 3 an uncovered one while core 0 fences.
  // Cores 4 to 6 keep looking the page up and core 7 fences another VM. Core 2 lets go after
  // hold cycles, core 3 after another 200.
  task held_pass(int form, longint hold);
    longint unsigned page;
    longint unsigned leaf;
    int space;
    core_req_t fence_req;
    core_req_t lookup;
    tb_item fence_item;
    tb_item held;
    tb_item unrelated;
    tb_item others[$];
    tb_stall_fence entry;
    longint released;
    longint released_unrelated;
    longint end_cycle;
    int version;
    int during = 0;
    string name;

    take_page(form, page, leaf, space);
    fence_req = form_fence(form, page);
    lookup = request(space, page + 64'h88, ACC_LOAD);
    name = $sformatf("%s, core 2 holding %0d cycles", fence_name(fence_req), hold);
    for (int c = 1; c < NUM_CORES; c++) void'(send(c, lookup, {name, " warm"}));
    void'(send(3, unrelated_lookup(form), {name, " warm"}));
    drain({name, " warm-up"});

    version = flip(leaf, PTE_WRITE);
    env.cores[2].ready_percent = 0;
    env.cores[3].ready_percent = 0;
    held = send(2, lookup, {name, " held"});
    void'(send(2, lookup, {name, " behind the held one"}));
    unrelated = send(3, unrelated_lookup(form), {name, " uncovered held"});
    wait_valid(held, 64);
    wait_valid(unrelated, 64);
    if (held.valid_cycle < 0 || unrelated.valid_cycle < 0)
      tb_log::error($sformatf("%s: the held lookups were not answered", name));

    fence_item = send(0, fence_req, name);
    wait_accepted(fence_item);
    for (int i = 0; i < 3; i++)
      void'(send(2, lookup, {name, " after the fence on the holding core"}));
    end_cycle = fence_item.accept_cycle + hold;
    while (env.cycle < end_cycle && !env.hung) begin
      for (int c = 4; c <= 6; c++)
      if (env.cores[c].queue.size() == 0 && env.cores[c].in_flight() < 2)
        void'(send(c, lookup, {name, " lookup"}));
      if (env.cores[NUM_CORES-1].idle() && others.size() < 8) begin
        others.push_back(send(NUM_CORES - 1, other_vm_fence(), {name, " other vm fence"}));
        other_fences_sent++;
      end
      @(posedge env.vif.clk);
    end
    foreach (others[i]) if (others[i].valid_cycle >= 0) during++;
    other_fences_during += during;
    if (fence_item.valid_cycle >= 0)
      tb_log::error($sformatf(
                    "%s: answered in cycle %0d while core 2 held a covered response since cycle %0d",
                    name,
                    fence_item.valid_cycle,
                    held.valid_cycle
                    ));

    env.cores[2].ready_percent = 100;
    released = env.cycle + 1;
    wait_valid(fence_item, 200);
    env.cores[3].ready_percent = 100;
    released_unrelated = env.cycle + 1;
    wait_valid(fence_item, env.response_bound());
    drain(name);

    entry = watch.record(fence_item);
    if (fence_item.valid_cycle >= 0) begin
      longint after = fence_item.valid_cycle - released;
      if (fence_item.valid_cycle >= released_unrelated)
        after = fence_item.valid_cycle - released_unrelated;
      if (after > release_worst) release_worst = after;
      tb_log::info($sformatf(
                   "%s: handshake in cycle %0d, held response accepted in cycle %0d, fence valid in cycle %0d (%0d cycles after the last earlier response was accepted) and accepted in cycle %0d, the uncovered response released in cycle %0d, %0d of %0d other VM fences answered during the hold",
                   name,
                   fence_item.accept_cycle,
                   held.answer_cycle,
                   fence_item.valid_cycle,
                   entry != null ? fence_item.valid_cycle - entry.last_release : -1,
                   fence_item.answer_cycle,
                   released_unrelated,
                   during,
                   others.size()
                   ));
      if (fence_item.valid_cycle <= held.answer_cycle)
        tb_log::error($sformatf("%s: answered before the held covered response was accepted", name
                      ));
      if (after > env.response_bound())
        tb_log::error(
            $sformatf(
            "%s: answered %0d cycles after ready rose, past the response bound", name, after));
    end else begin
      tb_log::error($sformatf("%s: not answered after ready rose", name));
    end

    if (is_old(held, version)) held_old++;

    // every core sees the change once the fence is answered
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, {name, " after"}));
    drain({name, " after"});
  endtask

  // The fencing core holds its port. Without a translation of its own on the port, its fence is
  // answered and then held, while core 1 fences another VM. With a covered translation on its
  // port, the core holds until its fence's bound has passed.
  task self_pass(int form, bit with_translation, longint hold);
    longint unsigned page;
    longint unsigned leaf;
    int space;
    core_req_t fence_req;
    core_req_t lookup;
    tb_item fence_item;
    tb_item held;
    tb_item others[$];
    longint released;
    int during = 0;
    string name;

    take_page(form, page, leaf, space);
    fence_req = form_fence(form, page);
    lookup = request(space, page + 64'h1c0, ACC_LOAD);
    name = $sformatf(
        "%s, the fencing core holding %0d cycles%s",
        fence_name(
            fence_req
        ),
        hold,
        with_translation ? " behind a covered response" : ""
    );
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, {name, " warm"}));
    drain({name, " warm-up"});

    void'(flip(leaf, PTE_WRITE));
    env.cores[0].ready_percent = 0;
    if (with_translation) begin
      held = send(0, lookup, {name, " held"});
      wait_valid(held, 64);
    end
    fence_item = send(0, fence_req, name);
    wait_accepted(fence_item);

    if (!with_translation) begin
      wait_valid(fence_item, env.response_bound());
      if (fence_item.valid_cycle < 0) tb_log::error($sformatf("%s: never answered", name));
      else if (fence_item.valid_cycle - fence_item.accept_cycle != idle_valid[form])
        tb_log::info($sformatf(
                     "%s: answered %0d cycles after its handshake, %0d when idle",
                     name,
                     fence_item.valid_cycle - fence_item.accept_cycle,
                     idle_valid[form]
                     ));
    end

    while (env.cycle < fence_item.accept_cycle + hold && !env.hung) begin
      if (env.cores[1].idle() && others.size() < 8) begin
        others.push_back(send(1, other_vm_fence(), {name, " other vm fence"}));
        other_fences_sent++;
      end
      if (env.cores[2].queue.size() == 0 && env.cores[2].in_flight() < 2)
        void'(send(2, lookup, {name, " lookup"}));
      @(posedge env.vif.clk);
    end
    foreach (others[i]) if (others[i].valid_cycle >= 0) during++;
    other_fences_during += during;
    if (with_translation && fence_item.valid_cycle >= 0)
      tb_log::error($sformatf("%s: answered while its own core held a covered response", name));

    env.cores[0].ready_percent = 100;
    released = env.cycle + 1;
    drain(name);
    if (with_translation && fence_item.valid_cycle >= 0) begin
      longint after = fence_item.valid_cycle - released;
      if (after > self_release_worst) self_release_worst = after;
      if (after > env.response_bound())
        tb_log::error(
            $sformatf(
            "%s: answered %0d cycles after ready rose, past the response bound", name, after));
    end
    tb_log::info($sformatf(
                 "%s: handshake in cycle %0d, valid in cycle %0d, accepted in cycle %0d, ready rose in cycle %0d, %0d of %0d other VM fences answered during the hold",
                 name,
                 fence_item.accept_cycle,
                 fence_item.valid_cycle,
                 fence_item.answer_cycle,
                 released,
                 during,
                 others.size()
                 ));
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, {name, " after"}));
    drain({name, " after"});
  endtask

  // Every core toggles its ready in every cycle while lookups meet the fence, neighbouring cores
  // in opposite phases. A pass without a lookup handshaken at t+2 is run again on a new page.
  task toggle_pass(int form, bit last_try, output bit measured);
    longint unsigned page;
    longint unsigned leaf;
    int space;
    core_req_t fence_req;
    core_req_t lookup;
    tb_item fence_item;
    tb_item lookups[$];
    int version;
    int figure;
    int last_old;
    bit seen_t1;
    bit seen_t2;
    longint start;
    string name;

    take_page(form, page, leaf, space);
    fence_req = form_fence(form, page);
    lookup = request(space, page + 64'h2a8, ACC_LOAD);
    name = {fence_name(fence_req), " with ready toggling"};
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, {name, " warm"}));
    drain({name, " warm-up"});

    version = flip(leaf, PTE_WRITE);
    begin
      int flip_phase = rng.below(2);
      foreach (env.cores[c]) begin
        watch.phase[c]  = (c + flip_phase) % 2;
        watch.toggle[c] = 1'b1;
      end
    end
    start = env.cycle + 6;
    fence_item = send_at(0, fence_req, name, start);
    for (int c = 1; c < NUM_CORES; c++)
      for (int i = 0; i < LOOKUPS; i++)
        lookups.push_back(send_at(c, lookup, $sformatf("%s lookup %0d", name, i), start - 3));
    drain(name);
    ready_all();

    figure   = take_effect(fence_item, lookups, version, last_old, seen_t1, seen_t2);
    measured = seen_t2;
    if (fence_item.valid_cycle - fence_item.accept_cycle > toggle_valid_worst)
      toggle_valid_worst = fence_item.valid_cycle - fence_item.accept_cycle;
    if (fence_item.answer_cycle - fence_item.accept_cycle > toggle_accept_worst)
      toggle_accept_worst = fence_item.answer_cycle - fence_item.accept_cycle;
    tb_log::info($sformatf(
                 "%s: handshake in cycle %0d, valid after %0d cycles, accepted after %0d, last old answer for a lookup at t%s%0d, lookups at t+1 %0d and t+2 %0d",
                 name,
                 fence_item.accept_cycle,
                 fence_item.valid_cycle - fence_item.accept_cycle,
                 fence_item.answer_cycle - fence_item.accept_cycle,
                 last_old < 0 ? "" : "+",
                 last_old,
                 seen_t1,
                 seen_t2
                 ));
    if (!seen_t2 && last_try)
      tb_log::error($sformatf("%s: no lookup handshaken at t+2, take-effect not measured", name));
    if (last_old < -3)
      tb_log::error($sformatf(
                    "%s: no lookup before the fence saw the old tables, not measured", name));
    if (context_form(fence_req) && figure > 2)
      tb_log::error($sformatf(
                    "%s took effect %0d cycles after its handshake, at most 2 allowed", name, figure
                    ));
    for (int c = 0; c < NUM_CORES; c++) void'(send(c, lookup, {name, " after"}));
    drain({name, " after"});
  endtask

  virtual task body();
    longint long_hold;
    quiet_memory(2);
    watch = new(env);
    fork
      watch.run();
    join_none
    long_hold = env.response_bound() + 64;

    for (int form = 0; form < FORMS && !env.hung; form++) idle_pass(form);
    for (int form = 0; form < FORMS && !env.hung; form++)
      held_pass(form, form % 4 == 0 ? long_hold : 300);
    for (int form = 0; form < FORMS && !env.hung; form++) self_pass(form, 1'b0, 400);
    for (int form = 0; form < FORMS && !env.hung; form += 5) self_pass(form, 1'b1, long_hold);
    for (int form = 0; form < FORMS && !env.hung; form++)
      for (int attempt = 0; attempt < 3 && !env.hung; attempt++) begin
        bit measured;
        toggle_pass(form, attempt == 2, measured);
        if (measured) break;
      end
    watch.final_check();

    begin
      longint low = idle_valid[0];
      longint high = idle_valid[0];
      longint accept_high = idle_accept[0];
      foreach (idle_valid[f]) begin
        if (idle_valid[f] < low) low = idle_valid[f];
        if (idle_valid[f] > high) high = idle_valid[f];
        if (idle_accept[f] > accept_high) accept_high = idle_accept[f];
      end
      tb_log::measure("fence_stall_idle_valid_min", $sformatf("%0d", low));
      tb_log::measure("fence_stall_idle_valid_max", $sformatf("%0d", high));
      tb_log::measure("fence_stall_idle_accept_max", $sformatf("%0d", accept_high));
    end
    tb_log::measure("fence_stall_valid_after_release_max", $sformatf("%0d", release_worst));
    tb_log::measure("fence_stall_own_core_valid_after_release_max", $sformatf(
                    "%0d", self_release_worst));
    tb_log::measure("fence_stall_toggle_valid_max", $sformatf("%0d", toggle_valid_worst));
    tb_log::measure("fence_stall_toggle_accept_max", $sformatf("%0d", toggle_accept_worst));
    tb_log::measure("fence_stall_other_vm_fences_answered_during_holds", $sformatf(
                    "%0d of %0d", other_fences_during, other_fences_sent));
    tb_log::measure("fence_stall_latency_max_without_held_cycles", $sformatf(
                    "%0d", watch.worst_latency));
    tb_log::measure("fence_stall_held_old_answers", $sformatf("%0d of %0d", held_old, FORMS));
    if (watch.covered_waited == 0)
      tb_log::error("no fence met a covered response held on a port, nothing was tested");
    if (held_old == 0) tb_log::error("no held response carried the old translation");
  endtask
endclass

// fence_random in phases of 500 to 4,000 cycles, in each of which up to three cores hold their
// responses back: at a low rate, toggling in every cycle, in long stretches, or past the response bound
class tb_fence_stall_random_test extends tb_fence_random_test;
  localparam int READY = 0;
  localparam int RATE = 1;
  localparam int TOGGLE = 2;
  localparam int STRETCHES = 3;
  localparam int PAST_BOUND = 4;

  tb_stall_watch watch;
  longint phase_end;
  int mode[NUM_CORES];
  longint stretch_end[NUM_CORES];
  int modes_used[5];
  int phases;

  function new(tb_env test_env);
    super.new(test_env);
    requests = 20000;
    phase_end = 0;
    phases = 0;
    foreach (mode[c]) begin
      mode[c] = READY;
      stretch_end[c] = 0;
    end
    modes_used = '{0, 0, 0, 0, 0};
  endfunction

  function void next_phase();
    int chosen[$];
    int count = rng.below(4);
    bit past_bound = 1'b0;
    // a run that reaches half its requests without a stall past the bound gets one now
    bit force_past = modes_used[PAST_BOUND] == 0 && issued >= requests / 2;
    if (force_past && count == 0) count = 1;
    phases++;
    phase_end = env.cycle + longint'(rng.range(500, 4000));
    foreach (mode[c]) begin
      mode[c] = READY;
      watch.toggle[c] = 1'b0;
      env.cores[c].ready_percent = 100;
    end
    if (count == 0) modes_used[READY]++;

    while (chosen.size() < count) begin
      int c = rng.below(NUM_CORES);
      int pick = rng.below(100);
      if (mode[c] != READY) continue;
      if (force_past && !past_bound) pick = 99;
      chosen.push_back(c);
      if (pick < 25) begin
        mode[c] = RATE;
        env.cores[c].ready_percent = rng.range(5, 60);
      end else if (pick < 50) begin
        mode[c] = TOGGLE;
        watch.phase[c] = rng.below(2);
        watch.toggle[c] = 1'b1;
      end else if (pick < 95 || past_bound) begin
        mode[c] = STRETCHES;
        env.cores[c].ready_percent = 0;
        stretch_end[c] = env.cycle + longint'(rng.range(50, 1500));
      end else begin
        mode[c] = PAST_BOUND;
        past_bound = 1'b1;
        env.cores[c].ready_percent = 0;
        if (phase_end < env.cycle + env.response_bound() + 64)
          phase_end = env.cycle + env.response_bound() + 64;
      end
      modes_used[mode[c]]++;
    end
  endfunction

  // a stretch of ready low, then a short one of ready high
  function void next_stretch(int c);
    if (env.cores[c].ready_percent == 0) begin
      env.cores[c].ready_percent = 100;
      stretch_end[c] = env.cycle + longint'(rng.range(1, 200));
    end else begin
      env.cores[c].ready_percent = 0;
      stretch_end[c] = env.cycle + longint'(rng.range(50, 1500));
    end
  endfunction

  function longint worst_of(longint values[$]);
    longint worst = 0;
    foreach (values[i]) if (values[i] > worst) worst = values[i];
    return worst;
  endfunction

  virtual task body();
    longint valid[$];
    longint accepted[$];
    longint unheld[$];
    longint after_release[$];
    longint quiet_valid[$];
    longint quiet_accept[$];
    watch = new(env);
    fork
      watch.run();
    join_none
    env.axi.latency_min = 1;
    env.axi.latency_max = 12;
    env.randomize_rates();
    foreach (env.cores[c]) env.cores[c].ready_percent = 100;

    // A core held past the response bound stops every answer and, behind the fences that wait for
    // it, every handshake, so the watchdog allows that hold on top of its usual limit.
    env.hang_cycles += env.response_bound() + 64;

    while (issued < requests && !env.hung) begin
      feed_mixed(2);
      if (env.cycle >= phase_end) next_phase();
      foreach (mode[c]) if (mode[c] == STRETCHES && env.cycle >= stretch_end[c]) next_stretch(c);
      @(posedge env.vif.clk);
    end
    foreach (env.cores[c]) begin
      watch.toggle[c] = 1'b0;
      env.cores[c].ready_percent = 100;
    end
    drain("random traffic with fences and held responses");
    if (dkt_dpi_uncovered() != 0)
      tb_log::error(
          $sformatf(
          "test setup: %0d table changes left without a covering fence", dkt_dpi_uncovered()));
    if (env.sb.checked != requests + changes)
      tb_log::error($sformatf(
                    "%0d requests issued, %0d answered", requests + changes, env.sb.checked));
    watch.final_check();

    foreach (watch.closed[i]) begin
      tb_stall_fence entry = watch.closed[i];
      valid.push_back(entry.valid_cycle - entry.handshake);
      accepted.push_back(entry.accept_cycle - entry.handshake);
      unheld.push_back(entry.valid_cycle - entry.handshake - entry.held_to_valid);
      after_release.push_back(entry.valid_cycle - entry.last_release);
      if (entry.held_to_accept == 0) begin
        quiet_valid.push_back(entry.valid_cycle - entry.handshake);
        quiet_accept.push_back(entry.accept_cycle - entry.handshake);
      end
    end
    tb_log::info($sformatf(
                 "%0d random fences, %0d table changes with their fences, %0d phases: %0d with every core ready, cores at a low rate %0d, toggling %0d, in stretches %0d, past the response bound %0d",
                 random_fences,
                 changes,
                 phases,
                 modes_used[READY],
                 modes_used[RATE],
                 modes_used[TOGGLE],
                 modes_used[STRETCHES],
                 modes_used[PAST_BOUND]
                 ));
    tb_log::measure("fence_stall_random_fences", $sformatf("%0d", watch.closed.size()));
    tb_log::measure("fence_stall_random_valid_max", $sformatf("%0d", worst_of(valid)));
    tb_log::measure("fence_stall_random_accept_max", $sformatf("%0d", worst_of(accepted)));
    tb_log::measure("fence_stall_random_valid_max_without_held_cycles", $sformatf(
                    "%0d", worst_of(unheld)));
    tb_log::measure("fence_stall_random_quiet_fences", $sformatf("%0d", quiet_valid.size()));
    tb_log::measure("fence_stall_random_quiet_valid_max", $sformatf("%0d", worst_of(quiet_valid)));
    tb_log::measure("fence_stall_random_quiet_accept_max", $sformatf("%0d", worst_of(quiet_accept)
                    ));
    tb_log::measure("fence_stall_random_valid_after_last_earlier_accept_max", $sformatf(
                    "%0d", worst_of(after_release)));
    tb_log::measure("fence_stall_random_latency_max_without_held_cycles", $sformatf(
                    "%0d", watch.worst_latency));
    tb_log::measure("fence_stall_random_held_cycles", $sformatf(
                    "%0d of %0d", watch.held_cycles, env.cycle));
    tb_log::measure("fence_stall_random_covered_waits", $sformatf("%0d", watch.covered_waited));
    tb_log::measure("fence_stall_random_answered_ahead_of_uncovered", $sformatf(
                    "%0d", watch.answered_ahead));
    tb_log::measure("fence_stall_random_late_answers_behind_a_fence_response", $sformatf(
                    "%0d", watch.late_behind_fence));
    if (modes_used[PAST_BOUND] == 0)
      tb_log::error("no core held its responses past the response bound");
    if (watch.covered_waited == 0)
      tb_log::error("no fence met a covered response held on a port, nothing was tested");
  endtask
endclass
