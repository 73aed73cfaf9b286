// a local context fence handshaken around the cycle in which another instance's apply arrives
class tb_tree_meet_apply_local_test extends tb_tree_test;
  localparam int PROBES = 24;
  localparam int FIRST_OFFSET = -3;
  localparam int LAST_OFFSET = 6;
  localparam int MIN_MET = 6;

  int arrival[NUM_INSTANCES];
  int met;
  int held;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    met  = 0;
    held = 0;
  endfunction

  // two vms, so the local fence and the broadcast never cover each other's change
  virtual function void build();
    build_world(2, 2, 2, 16);
  endfunction

  function longint apply_cycle(int node, int origin, longint after);
    foreach (tree.effects[node][e])
    if (int'(tree.effects[node][e].flit.origin) == origin && tree.effects[node][e].cycle >= after)
      return tree.effects[node][e].cycle;
    return -1;
  endfunction

  // cycles from a broadcast's handshake to its apply in the node, with nothing else in flight
  task calibrate(int node, int origin);
    int space = guest_spaces[2];
    tb_tree_fence probe = tree.fence(
        origin, 0, fence_request(13, space, random_page(space), 1'b1), "calibration"
    );
    longint seen;
    drain_tree("calibration");
    seen = apply_cycle(node, origin, probe.item.accept_cycle);
    if (seen < 0) begin
      tb_log::error($sformatf("instance %0d: no apply from instance %0d seen", node, origin));
      arrival[node] = 0;
      return;
    end
    arrival[node] = int'(seen - probe.item.accept_cycle);
    tb_log::info($sformatf(
                 "instance %0d: apply from instance %0d arrives %0d cycles after its handshake",
                 node,
                 origin,
                 arrival[node]
                 ));
  endtask

  task pass(int node, int origin, int offset, int local_form, int remote_form);
    int local_space = guest_spaces[pass_space(offset, 0)];
    int remote_space = guest_spaces[pass_space(offset, 2)];
    longint unsigned local_va = random_page(local_space) + 64'h40;
    longint unsigned remote_va = random_page(remote_space) + 64'h40;
    core_req_t local_load = request(local_space, local_va, ACC_LOAD);
    core_req_t remote_load = request(remote_space, remote_va, ACC_LOAD);
    string name = $sformatf(
        "instance %0d, local %s at apply %s%0d of %s",
        node,
        form_name(
            local_form
        ),
        offset < 0 ? "" : "+",
        offset,
        form_name(
            remote_form
        )
    );
    tb_item local_probes[$];
    tb_item after[2];
    tb_tree_fence remote;
    tb_tree_fence local_fence;
    int local_version;
    int remote_version;
    int effect;
    int last_old = -1000;
    int at_t2 = 0;
    longint start;
    longint applied;
    longint gap;

    // cores 1 to 3 hold the local page and cores 4 to 6 the other, since both contexts have V set
    for (int c = 1; c < 7; c++)
      void'(tree.send(node, c, c < 4 ? local_load : remote_load, {"warm-up before ", name}));
    drain_tree({"warm-up before ", name});

    remap(local_form, local_space, local_va, name);
    local_version = dkt_dpi_version();

    remap(remote_form, remote_space, remote_va, name);
    remote_version = dkt_dpi_version();

    start = tree.cycle + 8;
    remote = tree.fence(
        origin,
        0,
        fence_request(
            remote_form, remote_space, remote_va, 1'b1
        ),
        {
          "broadcast for ", name
        }
    );
    remote.item.not_before = start;
    local_fence = tree.fence(node, 0, fence_request(local_form, local_space, local_va, 1'b0),
                             {"local ", name});
    local_fence.item.not_before = start + longint'(arrival[node]) + longint'(offset);
    for (int c = 1; c < 7; c++)
      for (int n = 0; n < PROBES; n++) begin
        tb_item probe = tree.send(node, c, c < 4 ? local_load : remote_load, {"probe of ", name});
        probe.not_before = local_fence.item.not_before - 3;
        if (c < 4) local_probes.push_back(probe);
      end
    drain_tree(name);
    if (!local_fence.answered || !remote.answered) return;

    // the local fence takes effect from its own handshake whatever the apply does
    foreach (local_probes[p]) begin
      longint k = local_probes[p].accept_cycle - local_fence.item.accept_cycle;
      if (k == 2) at_t2++;
      if (local_probes[p].seen_version >= 0 && local_probes[p].seen_version < local_version &&
          int'(k) > last_old)
        last_old = int'(k);
    end
    effect = last_old + 1;
    if (at_t2 == 0 || last_old < -3)
      tb_log::error(
          $sformatf(
          "%s: no lookup at t+2 or no old answer before the fence, take-effect not measured", name
          ));
    if (effect > 2)
      tb_log::error(
          $sformatf(
          "%s: the local fence took effect %0d cycles after its handshake, at most 2", name, effect
          ));

    applied = apply_cycle(node, origin, remote.item.accept_cycle);
    gap = local_fence.item.accept_cycle - applied;
    if (applied >= 0 && gap >= -1 && gap <= 2) met++;
    if (local_fence.item.accept_cycle > local_fence.item.not_before) held++;
    tb_log::info($sformatf(
                 "%s: apply in cycle %0d, local handshake %0d cycles after it (offered %0d after), last old local answer at t%s%0d, answers after %0d and %0d cycles",
                 name,
                 applied,
                 gap,
                 local_fence.item.not_before - applied,
                 last_old < 0 ? "" : "+",
                 last_old,
                 local_fence.item.valid_cycle - local_fence.item.accept_cycle,
                 remote.item.valid_cycle - remote.item.accept_cycle
                 ));

    // after the broadcast's answer the instance must see its change too
    after[0] = tree.send(node, 1, remote_load, {"after ", name});
    after[1] = tree.send(node, 5, remote_load, {"after ", name});
    drain_tree({"after ", name});
    foreach (after[k])
      if (after[k].answered && after[k].seen_version >= 0 && after[k].seen_version < remote_version)
        tb_log::error($sformatf(
                      "%s: core %0d saw the old translation after the broadcast was answered",
                      name,
                      after[k].core
                      ));

    // the local change reaches the other instances before the next pass
    void'(tree.fence(
        node, 0, fence_request(local_form, local_space, local_va, 1'b1), {"cover ", name}
    ));
    drain_tree({"cover after ", name});
  endtask

  function int pass_space(int offset, int base);
    return base + (offset & 1);
  endfunction

  virtual task body();
    int nodes[3] = '{1, 3, 0};
    int origins[3] = '{2, 2, 3};
    int local_forms[4] = '{9, 13, 5, 8};
    int remote_forms[2] = '{13, 9};
    tree.set_memory(1, 6);
    tree.set_rates(100, 100);
    foreach (nodes[n]) begin
      calibrate(nodes[n], origins[n]);
      for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET && !tree.hung(); offset++)
      pass(nodes[n], origins[n], offset, local_forms[(offset-FIRST_OFFSET)%4],
           remote_forms[(offset-FIRST_OFFSET)%2]);
    end
    tb_log::info($sformatf(
                 "%0d local fences handshaken within two cycles of an apply, %0d held by the grant",
                 met,
                 held
                 ));
    if (met < MIN_MET)
      tb_log::error($sformatf(
                    "cover: only %0d local fences met an apply, at least %0d wanted", met, MIN_MET
                    ));
  endtask
endclass
