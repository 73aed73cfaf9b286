// fence forms: bits 3:2 the instruction, bit 1 an address in rs1, bit 0 an id in rs2
localparam int NUM_FORMS = 16;
localparam int GROUP_SFENCE_HOST = 0;
localparam int GROUP_SFENCE_GUEST = 1;
localparam int GROUP_HFENCE_VVMA = 2;
localparam int GROUP_HFENCE_GVMA = 3;
localparam longint unsigned PPN_FIELD = ((64'h1 << PPN_W) - 1) << PTE_PPN_LSB;

function automatic string form_name(int form);
  string names[4] = '{"sfence.vma v=0", "sfence.vma v=1", "hfence.vvma", "hfence.gvma"};
  return $sformatf(
      "%s %s, %s",
      names[form/4],
      form[1] ? (form / 4 == 3 ? "gpa" : "va") : "x0",
      form[0] ? (form / 4 == 3 ? "vmid" : "asid") : "x0"
  );
endfunction

function automatic bit context_form(int form);
  return !form[1] || form / 4 == GROUP_HFENCE_GVMA;
endfunction

class tb_tree_test extends tb_case_list;
  tb_tree_env tree;

  // the world every node translates in
  int guest_spaces[$];
  int host_spaces[$];
  int g_of[int];
  longint unsigned pages[int][$];

  function new(tb_tree_env tree_env);
    super.new(tree_env.envs[0]);
    tree = tree_env;
  endfunction

  task run_tree(longint unsigned seed);
    configure();
    dkt_dpi_init(longint'(seed), malformed, axi_error);
    build();
    dkt_dpi_seal();

    // the tree tests map every leaf without G, a test that maps a global leaf clears this
    tree.held.no_globals = 1'b1;
    tree.reset_tree(8, 3);
    body();
    if (!tree.hung()) begin
      tree.settle_holds(64);
      tree.final_check();
    end
    completed = !tree.hung();
  endtask

  // A returned credit stays in its link's delay line for LINK_MAX_DELAY cycles, and a longer
  // delay set after the drain would return it a second time, so the drain waits it out.
  task drain_tree(string what);
    tree.wait_idle(4 * env.response_bound() + 20000, what);
    repeat (LINK_MAX_DELAY) @(posedge tree.envs[0].vif.clk);
  endtask

  // guests with several address spaces each, and host spaces
  function void build_world(int vms, int spaces_per_vm, int hosts, int pages_per_space);
    for (int v = 0; v < vms; v++) begin
      int g = dkt_dpi_space(SPACE_G, v % 2 == 0 ? 9 : 8, -1, next_vmid);
      next_vmid++;
      for (int s = 0; s < spaces_per_vm; s++) begin
        int vs = dkt_dpi_space(SPACE_VS, (v + s) % 2 == 0 ? 9 : 8, g, next_asid);
        next_asid++;
        dkt_dpi_set_pool(vs, PAGE_4K);
        guest_spaces.push_back(vs);
        g_of[vs] = g;
        for (int p = 0; p < pages_per_space; p++) begin
          longint unsigned va = dkt_dpi_map_random(vs, PAGE_4K, VS_RWX);
          check_address(va, "a guest page");
          if (va != NO_ADDRESS && dkt_dpi_cover(vs, va, PAGE_4K, G_RWX) >= 0)
            pages[vs].push_back(va);
        end
      end
    end
    for (int h = 0; h < hosts; h++) begin
      int host = host_space(h % 2 == 0 ? 9 : 8);
      host_spaces.push_back(host);
      for (int p = 0; p < pages_per_space; p++) begin
        longint unsigned va = dkt_dpi_map_random(host, PAGE_4K, VS_RWX);
        check_address(va, "a host page");
        if (va != NO_ADDRESS) pages[host].push_back(va);
      end
    end
  endfunction

  function int random_space(bit guest);
    if (guest) return guest_spaces[rng.below(guest_spaces.size())];
    return host_spaces[rng.below(host_spaces.size())];
  endfunction

  function longint unsigned random_page(int space);
    return pages[space][rng.below(pages[space].size())];
  endfunction

  function core_req_t random_translation();
    int space = random_space(rng.percent(70));
    longint unsigned va = random_page(space) + longint'(rng.below(512) * 8);
    int pick = rng.below(10);
    return request(space, va, pick < 6 ? ACC_LOAD : (pick < 9 ? ACC_STORE : ACC_EXEC));
  endfunction

  // the fence of a form that covers the page of space at va
  function core_req_t fence_request(int form, int space, longint unsigned va, bit broadcast);
    core_req_t req = request(space, va, ACC_LOAD);
    int group = form / 4;
    req.access = ACC_LOAD;
    req.priv_s = 1'b1;
    req.broadcast = broadcast;
    req.rs1_x0 = !form[1];
    req.rs2_x0 = !form[0];
    case (group)
      GROUP_SFENCE_HOST: begin
        req.op   = OP_SFENCE_VMA;
        req.virt = 1'b0;
        req.rs1  = va;
        req.rs2  = req.satp.id;
      end
      GROUP_SFENCE_GUEST: begin
        req.op   = OP_SFENCE_VMA;
        req.virt = 1'b1;
        req.rs1  = va;
        req.rs2  = req.satp.id;
      end
      GROUP_HFENCE_VVMA: begin
        req.op   = OP_HFENCE_VVMA;
        req.virt = 1'b0;
        req.rs1  = va;
        req.rs2  = req.satp.id;
      end
      default: begin
        req.op   = OP_HFENCE_GVMA;
        req.virt = 1'b0;
        req.rs1  = final_gpa(space, va) >> 2;
        req.rs2  = {2'b00, req.hgatp.id[VMID_W-1:0]};
      end
    endcase
    if (req.rs1_x0) req.rs1 = '0;
    if (req.rs2_x0) req.rs2 = '0;
    return req;
  endfunction

  // the leaf a fence of the form covers for the page
  function longint unsigned covered_leaf(int form, int space, longint unsigned va);
    if (form / 4 == GROUP_HFENCE_GVMA) return leaf_addr(g_of[space], final_gpa(space, va));
    return leaf_addr(space, va);
  endfunction

  // a g leaf may point anywhere, a vs leaf takes the guest page of another page of its space
  function longint unsigned new_frame(int form, int space, longint unsigned va,
                                      longint unsigned pte);
    longint unsigned frame = (pte & PPN_FIELD) >> PTE_PPN_LSB;
    if (form / 4 != GROUP_HFENCE_GVMA && pages[space].size() > 1) begin
      for (int attempt = 0; attempt < 8; attempt++) begin
        longint unsigned other = random_page(space);
        longint unsigned other_leaf = leaf_addr(space, other);
        longint unsigned other_frame;
        if (other == (va & ~64'hfff) || other_leaf == NO_ADDRESS) continue;
        other_frame = (dkt_dpi_peek(other_leaf) & PPN_FIELD) >> PTE_PPN_LSB;
        if (other_frame != frame) return other_frame;
      end
    end
    return frame ^ (64'h1 << rng.below(20));
  endfunction

  // remap one leaf so that a load or a store of the page answers differently
  function void remap(int form, int space, longint unsigned va, string what);
    longint unsigned addr = covered_leaf(form, space, va);
    longint unsigned pte;
    longint unsigned value;
    core_req_t load = request(space, va, ACC_LOAD);
    core_req_t store = request(space, va, ACC_STORE);
    core_resp_t old_load;
    core_resp_t old_store;
    int refs;
    if (addr == NO_ADDRESS) begin
      tb_log::error({"test setup: no leaf to remap for ", what});
      return;
    end
    old_load = model_response(load, dkt_dpi_version(), refs);
    old_store = model_response(store, dkt_dpi_version(), refs);
    pte = dkt_dpi_peek(addr);
    value = (pte & ~PPN_FIELD) | (new_frame(form, space, va, pte) << PTE_PPN_LSB);
    if (rng.percent(50)) begin
      longint unsigned pbmt = (((pte >> PTE_PBMT_LSB) & 3) + 1) % 3;
      value = (value & ~(64'h3 << PTE_PBMT_LSB)) | (pbmt << PTE_PBMT_LSB);
    end
    if (rng.percent(25)) value ^= PTE_WRITE;
    dkt_dpi_poke(addr, value);
    if (model_response(
            load, dkt_dpi_version(), refs
        ) == old_load && model_response(
            store, dkt_dpi_version(), refs
        ) == old_store)
      tb_log::error({"test setup: remap leaves the translation unchanged for ", what});
  endfunction

  function bit guest_form(int form);
    return form / 4 != GROUP_SFENCE_HOST;
  endfunction
endclass

// translations and local fences in all four instances, the links stay idle
class tb_tree_smoke_test extends tb_tree_test;
  int requests;

  function new(tb_tree_env tree_env);
    super.new(tree_env);
    requests = 3000;
  endfunction

  virtual function void configure();
    void'($value$plusargs("requests=%d", requests));
  endfunction

  virtual function void build();
    build_world(3, 2, 2, 16);
  endfunction

  virtual task body();
    int sent = 0;
    tree.set_memory(1, 12);
    foreach (tree.envs[i]) tree.envs[i].randomize_rates();
    while (sent < requests && !tree.hung()) begin
      for (int i = 0; i < NUM_INSTANCES; i++)
      for (int c = 0; c < NUM_CORES; c++)
      if (tree.envs[i].cores[c].queue.size() < 2) begin
        if (c == 7 && rng.percent(5)) begin
          int form = rng.below(NUM_FORMS);
          int space = random_space(guest_form(form));
          void'(tree.fence(
              i,
              c,
              fence_request(
                  form, space, random_page(space), 1'b0
              ),
              {
                "local ", form_name(form)
              }
          ));
        end else begin
          void'(tree.send(i, c, random_translation(), $sformatf("request %0d", sent)));
          sent++;
        end
      end
      @(posedge tree.envs[0].vif.clk);
    end
    drain_tree("smoke traffic");
    foreach (tree.monitors[l])
      if (tree.monitors[l][0].flits[CLASS_REQUEST] + tree.monitors[l][1].flits[CLASS_REQUEST] != 0)
        tb_log::error($sformatf("link %0d carried flits with no broadcast fence", l));
  endtask
endclass
