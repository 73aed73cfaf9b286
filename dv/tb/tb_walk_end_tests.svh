// address fence handshake swept cycle by cycle from the last read of a walk past its commit,
// then the walked page is asked for again on the walking core and on a cold core
class tb_fence_walk_end_test extends tb_fence_base;
  localparam int BEFORE = 4;
  localparam int AFTER = 40;
  localparam int WALK_CORE = 1;
  localparam int FENCE_CORE = 3;
  localparam int COLD_CORE = 5;

  int vs;
  int g;
  longint unsigned page;
  longint unsigned neighbour;
  longint unsigned split_base;
  longint unsigned split_page;
  longint unsigned split_fenced;
  longint passes;

  function new(tb_env test_env);
    super.new(test_env);
    passes = 0;
  endfunction

  virtual function void build();
    vs   = guest_space(9, 9, PAGE_4K, g);
    page = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
    check_address(page, "the walked page");
    if (page == NO_ADDRESS) return;
    void'(dkt_dpi_cover(vs, page, PAGE_4K, G_RWX));

    // the neighbour shares every table of the walked page
    neighbour = page ^ 64'h1000;
    if (dkt_dpi_map(vs, neighbour, final_gpa(vs, page) ^ 64'h1000, PAGE_4K, VS_RWX) != 0)
      tb_log::error("test setup: neighbour page");
    void'(dkt_dpi_cover(vs, neighbour, PAGE_4K, G_RWX));

    // a vs 2M leaf over g 4K pages, walked at one inner page and fenced at another
    split_base = dkt_dpi_map_random(vs, PAGE_2M, VS_RWX);
    check_address(split_base, "the 2M leaf");
    if (split_base == NO_ADDRESS) return;
    split_page   = split_base + 64'h5000;
    split_fenced = split_base + 64'hc8000;
    if (dkt_dpi_cover(vs, split_page, PAGE_4K, G_RWX) < 0)
      tb_log::error("test setup: g page under the 2M leaf");
  endfunction

  // one pass, the fence handshaken offset cycles after the first access; a negative offset
  // runs the pass unfenced and returns the cycle of its last read data
  task pass(bit split, int offset, output longint data_offset);
    longint unsigned walked = split ? split_page : page;
    longint unsigned fenced_va = split ? split_fenced : page;
    longint unsigned leaf = leaf_addr(vs, walked);
    bit fenced = offset >= 0;
    string name = $sformatf("%s offset %0d", split ? "split leaf" : "4K leaf", offset);
    tb_item first;
    tb_item fence_item;
    tb_item again;
    tb_item cold;
    longint start;
    int version;

    // the clean-up fence leaves the page in no array
    void'(send(FENCE_CORE, fence(vs, OP_HFENCE_VVMA, 0, walked, 1), "clean-up"));
    drain({name, " clean-up"});
    if (!split) begin
      void'(send(WALK_CORE, request(vs, neighbour, ACC_LOAD), "warm neighbour"));
      drain({name, " set-up"});
    end

    clear_reads();
    version = fenced ? flip(leaf, PTE_WRITE) : dkt_dpi_version();
    start   = env.cycle + 4;
    first   = send_at(WALK_CORE, request(vs, walked + 64'h80, ACC_LOAD), {name, " first"}, start);
    if (fenced)
      fence_item = send_at(
          FENCE_CORE, fence(vs, OP_HFENCE_VVMA, 0, fenced_va, 0), name, start + longint'(offset)
      );
    drain(name);
    data_offset = env.data_cycle.size() > 0 ? env.data_cycle[$] - first.accept_cycle : -1;
    if (!fenced) return;

    again = send(WALK_CORE, request(vs, walked + 64'h100, ACC_LOAD), {name, " again"});
    drain({name, " again"});
    cold = send(COLD_CORE, request(vs, walked + 64'h180, ACC_LOAD), {name, " cold core"});
    drain({name, " cold core"});
    if (is_old(again, version))
      tb_log::error($sformatf("%s: the walking core saw the old leaf after the fence", name));
    if (is_old(cold, version))
      tb_log::error($sformatf("%s: another core saw the old leaf after the fence", name));
    passes++;
  endtask

  virtual task body();
    longint data_offset;
    quiet_memory(3);
    env.log_reads = 1'b1;

    for (int split = 0; split < 2; split++) begin
      longint last_read;
      pass(split[0], -1, last_read);
      tb_log::info($sformatf(
                   "%s walk: last read data %0d cycles after the request handshake",
                   split != 0 ? "split leaf" : "4K leaf",
                   last_read
                   ));
      if (last_read < 0) begin
        tb_log::error("unfenced pass read nothing from memory");
        continue;
      end
      for (int offset = int'(last_read) - BEFORE; offset <= int'(last_read) + AFTER; offset++)
      pass(split[0], offset, data_offset);
    end
    tb_log::measure("fence_walk_end_passes", $sformatf("%0d", passes));
  endtask
endclass
