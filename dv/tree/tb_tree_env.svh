class tb_tree_fence;
  tb_item item;
  int origin;
  bit broadcast;
  bit accepted;
  bit answered;
  longint completion;

  function new(tb_item fence, int node);
    item = fence;
    origin = node;
    broadcast = fence.req.broadcast;
    accepted = 1'b0;
    answered = 1'b0;
    completion = -1;
  endfunction

endclass

class tb_tree_env;
  tb_env envs[NUM_INSTANCES];
  virtual tb_link_if links[NUM_LINKS];
  tb_link_monitor monitors[NUM_LINKS][2];
  tb_tree_protocol protocol;
  tb_random rng;
  longint cycle;
  tb_tree_fence fences[$];
  tb_tree_fence finished[$];
  longint reset_count;

  function new(virtual tb_dut_if duts[NUM_INSTANCES], virtual tb_link_if link_ifs[NUM_LINKS],
               longint unsigned seed);
    rng = new(seed);
    foreach (envs[i]) begin
      envs[i] = new(duts[i], seed * 64'd1_000_003 + longint'(i));
      envs[i].sb.instance_index = i;
    end
    links = link_ifs;
    foreach (monitors[l]) begin
      monitors[l][0] = new(
          $sformatf("link %0d down (instance %0d to %0d)", l, LINK_PARENT[l], LINK_CHILD[l]), 1'b0);
      monitors[l][1] = new(
          $sformatf("link %0d up (instance %0d to %0d)", l, LINK_CHILD[l], LINK_PARENT[l]), 1'b1);
    end
    protocol = new();
    cycle = 0;
    reset_count = 0;
  endfunction

  task run();
    forever begin
      @(posedge envs[0].vif.clk);
      cycle++;
      foreach (envs[i]) envs[i].cycle = cycle;
      #(DRIVE_DELAY);
      foreach (envs[i]) envs[i].drive();
      #(SAMPLE_DELAY);
      sample_instances();
      sample_links();
      track_fences();
    end
  endtask

  function bit in_reset();
    return !envs[0].vif.rst_n;
  endfunction

  // Fence answers of every instance reach the model ahead of the translations answered in the
  // same cycle anywhere in the tree, because a broadcast binds all four from its answer cycle.
  function void sample_instances();
    bit fence_first[NUM_INSTANCES][NUM_CORES];
    if (in_reset()) begin
      foreach (envs[i]) envs[i].sample();
      return;
    end
    foreach (envs[i]) foreach (envs[i].cores[c]) envs[i].sample_accept(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) fence_first[i][c] = envs[i].fence_response(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) if (fence_first[i][c]) envs[i].sample_response(c);
    foreach (envs[i]) foreach (envs[i].cores[c]) if (!fence_first[i][c]) envs[i].sample_response(c);
    foreach (envs[i]) begin
      tb_env instance_env = envs[i];
      instance_env.axi.sample(cycle, instance_env.vif.axi_ar_valid, instance_env.vif.axi_ar,
                              instance_env.vif.axi_r_ready);
      if (!instance_env.idle() && cycle - instance_env.last_progress > instance_env.hang_cycles &&
          !instance_env.hung) begin
        instance_env.hung = 1'b1;
        tb_log::error($sformatf(
                      "instance %0d: no request accepted or answered for %0d cycles",
                      i,
                      instance_env.hang_cycles
                      ));
        instance_env.report_outstanding();
      end
      if (instance_env.bound_checks && cycle % 64 == 0) instance_env.check_bounds();
    end
  endfunction

  function void track_fences();
    tb_tree_fence open[$];
    if (in_reset()) return;
    foreach (fences[f]) begin
      tb_tree_fence fence = fences[f];
      if (!fence.accepted && fence.item.accept_cycle >= 0) begin
        fence.accepted = 1'b1;
        if (fence.broadcast) protocol.fence_accepted(fence.origin, fence.item);
      end
      if (fence.accepted && !fence.answered && fence.item.answered) begin
        fence.answered   = 1'b1;
        fence.completion = fence.item.valid_cycle - fence.item.accept_cycle;
        if (fence.broadcast) protocol.fence_answered(fence.origin, fence.item);
        finished.push_back(fence);
      end
      if (!fence.answered) open.push_back(fence);
    end
    fences = open;
  endfunction

  function void sample_links();
    if (in_reset()) begin
      foreach (links[l])
      if (links[l].down_valid || links[l].up_valid || links[l].down_credit_rx != '0 ||
          links[l].up_credit_rx != '0)
        tb_log::error($sformatf("link %0d: valid or credit output high in reset", l));
      foreach (monitors[l]) begin
        monitors[l][0].reset();
        monitors[l][1].reset();
      end
      protocol.reset();
      return;
    end
    foreach (links[l]) begin
      monitors[l][0].sample(cycle, links[l].down_valid, links[l].down_flit, links[l].down_credit_rx,
                            links[l].down_credit_tx);
      monitors[l][1].sample(cycle, links[l].up_valid, links[l].up_flit, links[l].up_credit_rx,
                            links[l].up_credit_tx);
      if (links[l].down_valid) protocol.flit(l, 1'b0, links[l].down_flit, cycle);
      if (links[l].up_valid) protocol.flit(l, 1'b1, links[l].up_flit, cycle);
    end
  endfunction

  // test interface
  // a fence covers the table changes made before its handshake
  function tb_tree_fence fence(int node, int core, core_req_t req, string name);
    tb_item item = new(req, name);
    tb_tree_fence made = new(item, node);
    envs[node].cores[core].queue.push_back(item);
    fences.push_back(made);
    return made;
  endfunction

  // requests not yet accepted are dropped, as a core in reset drops them
  function void drop_unsent(int node);
    tb_tree_fence kept[$];
    foreach (envs[node].cores[c]) begin
      envs[node].cores[c].queue.delete();
      envs[node].cores[c].current = null;
    end
    foreach (fences[f])
    if (fences[f].origin != node || fences[f].item.accept_cycle >= 0) kept.push_back(fences[f]);
    fences = kept;
  endfunction

  // false once a fence is answered or dropped by a reset
  function bit tracks(tb_tree_fence candidate);
    foreach (fences[f]) if (fences[f] == candidate) return 1'b1;
    return 1'b0;
  endfunction

  function tb_item send(int node, int core, core_req_t req, string name);
    tb_item item = new(req, name);
    envs[node].cores[core].queue.push_back(item);
    return item;
  endfunction

  function bit idle();
    foreach (envs[i]) if (!envs[i].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function bit hung();
    foreach (envs[i]) if (envs[i].hung) return 1'b1;
    return 1'b0;
  endfunction

  function bit links_quiet();
    foreach (monitors[l]) if (!monitors[l][0].quiet() || !monitors[l][1].quiet()) return 1'b0;
    return 1'b1;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge envs[0].vif.clk);
  endtask

  task wait_idle(longint limit, string what);
    longint start = cycle;
    while ((!idle() || !links_quiet()) && !hung()) begin
      @(posedge envs[0].vif.clk);
      if (cycle - start > limit) begin
        envs[0].hung = 1'b1;
        tb_log::error($sformatf("%s: traffic not drained after %0d cycles", what, limit));
        foreach (envs[i]) begin
          tb_log::info($sformatf("instance %0d:", i));
          envs[i].report_outstanding();
        end
        foreach (monitors[l]) begin
          tb_log::info(monitors[l][0].summary());
          tb_log::info(monitors[l][1].summary());
        end
      end
    end
  endtask

  // every node shares the reset, asserted inside a cycle and released after an edge
  task assert_reset(int offset);
    @(posedge envs[0].vif.clk);
    repeat (offset) #1;
    foreach (envs[i]) envs[i].vif.rst_n = 1'b0;
    reset_count++;
    foreach (envs[i]) envs[i].reset_count++;
    forget_fences();
  endtask

  task release_reset();
    @(posedge envs[0].vif.clk);
    #(DRIVE_DELAY + 1);
    foreach (envs[i]) envs[i].vif.rst_n = 1'b1;
  endtask

  task reset_tree(int cycles, int offset);
    assert_reset(offset);
    repeat (cycles - 1) @(posedge envs[0].vif.clk);
    release_reset();
  endtask

  // the fences a reset caught are dropped with their requests
  function void forget_fences();
    tb_tree_fence kept[$];
    foreach (fences[f]) if (fences[f].item.accept_cycle < 0) kept.push_back(fences[f]);
    fences = kept;
  endfunction

  function void set_rates(int valid_percent, int ready_percent);
    foreach (envs[i]) envs[i].set_rates(valid_percent, ready_percent);
  endfunction

  function void set_memory(int latency_min, int latency_max);
    foreach (envs[i]) begin
      envs[i].axi.latency_min = latency_min;
      envs[i].axi.latency_max = latency_max;
    end
  endfunction

  function void set_credit_delay(int link, int down_delay, int up_delay);
    if (down_delay > LINK_MAX_DELAY || up_delay > LINK_MAX_DELAY) begin
      tb_log::error($sformatf("test setup: credit delay beyond %0d", LINK_MAX_DELAY));
      return;
    end
    links[link].down_delay = down_delay;
    links[link].up_delay   = up_delay;
  endfunction

  function void final_check();
    protocol.final_check();
    foreach (monitors[l]) begin
      if (!monitors[l][0].quiet() || !monitors[l][1].quiet())
        tb_log::error($sformatf("link %0d: credits not all returned at the end", l));
    end
  endfunction

  function void report();
    foreach (envs[i]) begin
      tb_log::info($sformatf("instance %0d:", i));
      envs[i].sb.report();
      tb_log::info($sformatf("%0d memory reads", envs[i].axi.reads));
    end
    foreach (monitors[l]) begin
      tb_log::info(monitors[l][0].summary());
      tb_log::info(monitors[l][1].summary());
    end
    tb_log::info($sformatf(
                 "%0d cycles, %0d broadcast fences answered", cycle, protocol.answered_count));
  endfunction
endclass
