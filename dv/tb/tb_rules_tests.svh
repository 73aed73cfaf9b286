// a context fence covering a walk whose read is stalled on AR, waits for its beat, or is not offered yet
class tb_meet_fence_read_test extends tb_fence_base;
  localparam int STALLED = 4;
  localparam int LATENCY = 20;
  localparam int OFFSETS = 6;
  localparam int PASSES = STALLED + 3 * OFFSETS;

  int vs[PASSES];
  int g[PASSES];
  longint unsigned va[PASSES];

  // reads as first offered on AR
  longint offer_cycle[$];
  longint accept_cycle[$];
  int offer_id[$];
  longint unsigned offer_addr[$];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // while the beat is outstanding, as it arrives, and while the next read is formed
  function int offset_of(int index);
    return index == 0 ? 2 : LATENCY - 2 + index;
  endfunction

  virtual function void build();
    foreach (va[p]) va[p] = nested(9, 9, PAGE_4K, PAGE_4K, vs[p], g[p]);
  endfunction

  task watch_reads();
    bit pending = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      #(SAMPLE_DELAY);
      if (!env.vif.rst_n) begin
        pending = 1'b0;
        continue;
      end
      if (env.vif.axi_ar_valid && !pending) begin
        offer_cycle.push_back(env.cycle);
        accept_cycle.push_back(-1);
        offer_id.push_back(int'(env.vif.axi_ar.id));
        offer_addr.push_back(longint'(env.vif.axi_ar.addr));
        pending = 1'b1;
      end
      if (env.vif.axi_ar_valid && env.axi.ar_ready) begin
        accept_cycle[accept_cycle.size()-1] = env.cycle;
        pending = 1'b0;
      end
    end
  endtask

  function void forget_reads();
    offer_cycle.delete();
    accept_cycle.delete();
    offer_id.delete();
    offer_addr.delete();
  endfunction

  task wait_reads(int count, tb_item walk);
    while (offer_cycle.size() < count && !walk.answered && !env.hung) @(posedge env.vif.clk);
  endtask

  // a read formed in the cycle the fence takes effect is still offered one cycle later, so the
  // first read offered after that starts the walk again under its id
  function void check_restart(string name, tb_item fence_item, int first_id, longint unsigned root,
                              bit stalled);
    longint effect = fence_item.accept_cycle + 2;
    int later = -1;
    foreach (offer_cycle[i]) if (offer_cycle[i] > effect + 1 && later < 0) later = i;

    if (stalled) begin
      if (offer_cycle.size() == 0 || accept_cycle[0] <= effect)
        tb_log::error($sformatf(
                      "%s: the stalled read was not still on AR when the fence took effect in cycle %0d",
                      name,
                      effect
                      ));
    end
    if (later < 0) begin
      tb_log::error($sformatf("%s: no read after the fence took effect in cycle %0d", name, effect
                    ));
      return;
    end
    tb_log::info($sformatf(
                 "%s: fence handshake in cycle %0d, next read offered in cycle %0d, id %0d addr %h",
                 name,
                 fence_item.accept_cycle,
                 offer_cycle[later],
                 offer_id[later],
                 offer_addr[later]
                 ));
    if (offer_id[later] != first_id || offer_addr[later] != root) begin
      int again = -1;
      for (int i = later + 1; i < offer_cycle.size() && again < 0; i++)
      if (offer_id[i] == first_id && offer_addr[i] == root) again = i;
      tb_log::error($sformatf(
                    "%s: first read offered a cycle after the fence took effect (cycle %0d) is id %0d addr %h, the walk's root read is id %0d addr %h, offered again in cycle %0d",
                    name,
                    offer_cycle[later],
                    offer_id[later],
                    offer_addr[later],
                    first_id,
                    root,
                    again < 0 ? -1 : offer_cycle[again]
                    ));
    end
  endfunction

  task pass(int p);
    tb_item walk;
    tb_item fence_item;
    bit stalled = p < STALLED;
    int depth = stalled ? 1 : 1 + (p - STALLED) % 3;
    int offset = stalled ? p : offset_of((p - STALLED) / 3);
    string name = stalled ? $sformatf(
        "read stalled on AR, fence %0d cycles after its offer", offset
    ) : $sformatf(
        "read %0d of the walk, fence %0d cycles after its offer", depth, offset
    );

    quiet_memory(LATENCY);
    if (stalled) begin
      env.axi.stall_max = 1_000_000;
      env.axi.ar_ready_percent = 0;
    end
    forget_reads();
    walk = send(1, request(vs[p], va[p], ACC_LOAD), {name, " walk"});
    walk.expect_status(RESP_OK);
    wait_reads(depth, walk);
    if (offer_cycle.size() < depth) begin
      tb_log::error($sformatf("%s: the walk made fewer than %0d reads", name, depth));
      drain(name);
      return;
    end
    while (env.cycle < offer_cycle[depth-1] + longint'(offset) && !env.hung) @(posedge env.vif.clk);
    fence_item = send(2, fence(vs[p], OP_HFENCE_GVMA, 1, 0, 0), {name, " fence"});
    wait_accepted(fence_item);
    repeat (6) @(posedge env.vif.clk);
    env.axi.ar_ready_percent = 100;
    env.axi.stall_max = 4;
    drain(name);
    check_restart(name, fence_item, offer_id[0], offer_addr[0], stalled);
  endtask

  virtual task body();
    fork
      watch_reads();
    join_none
    for (int p = 0; p < PASSES && !env.hung; p++) pass(p);
  endtask
endclass

// fills take invalid or dead entries of their set before a victim, seen as L2 hits from another core
class tb_meet_fill_set_test extends tb_fence_base;
  localparam int SMALL_PAGES = 256;
  localparam int HUGE_PAGES = L2_HUGE_ENTRIES;
  localparam int ROUNDS = 2;

  int space[ROUNDS][2];
  longint unsigned small_va[ROUNDS][SMALL_PAGES];
  longint unsigned huge_va[ROUNDS][HUGE_PAGES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    for (int r = 0; r < ROUNDS; r++) begin
      space[r][0] = host_space(8);
      space[r][1] = host_space(8);
      foreach (small_va[r][i]) small_va[r][i] = dkt_dpi_map_random(space[r][0], PAGE_4K, VS_RWX);
      foreach (huge_va[r][i]) huge_va[r][i] = dkt_dpi_map_random(space[r][1], PAGE_1G, VS_RWX);
    end
  endfunction

  // the second core finds in the L2 every page that the first core filled
  task fill_then_hit(int r, int kind, int first_core);
    string name = $sformatf("round %0d, %s pages", r, kind == 0 ? "4K" : "1G");
    int pages = kind == 0 ? SMALL_PAGES : HUGE_PAGES;
    longint reads_start;
    for (int i = 0; i < pages; i++)
      void'(send(
          first_core,
          request(
              space[r][kind], kind == 0 ? small_va[r][i] : huge_va[r][i], ACC_LOAD
          ),
          $sformatf(
              "%s fill %0d", name, i)
      ));
    drain({name, " fills"});
    reads_start = env.axi.reads;
    for (int i = 0; i < pages; i++)
      void'(send(
          first_core + 1,
          request(
              space[r][kind], kind == 0 ? small_va[r][i] : huge_va[r][i], ACC_LOAD
          ),
          $sformatf(
              "%s lookup %0d", name, i)
      ));
    drain({name, " lookups"});
    tb_log::info($sformatf(
                 "%s: %0d pages filled, %0d memory reads when another core looked them up",
                 name,
                 pages,
                 env.axi.reads - reads_start
                 ));
    if (env.axi.reads != reads_start)
      tb_log::error($sformatf(
                    "%s: %0d memory reads for %0d pages that the L2 should hold, so a fill took a live entry while an invalid or dead one was free",
                    name,
                    env.axi.reads - reads_start,
                    pages
                    ));
  endtask

  virtual task body();
    quiet_memory(2);
    for (int r = 0; r < ROUNDS && !env.hung; r++) begin
      fill_then_hit(r, 0, 0);
      fill_then_hit(r, 1, 2);

      // every entry of the round dies, so the next round has dead entries to take
      for (int kind = 0; kind < 2; kind++) begin
        tb_item kill = send(4, fence(space[r][kind], OP_SFENCE_VMA, 1, 0, 0), "context fence");
        wait_answered(kill);
      end
    end
  endtask
endclass

function automatic tb_test create_rules_test(string name, tb_env env);
  case (name)
    "meet_fence_read": begin
      tb_meet_fence_read_test test = new(env);
      return test;
    end
    "meet_fill_set": begin
      tb_meet_fill_set_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
