class tb_test;
  tb_env env;
  tb_random rng;
  bit completed;
  real malformed;
  real axi_error;
  int next_vmid;
  int next_asid;

  function new(tb_env test_env);
    env = test_env;
    rng = env.rng;
    completed = 1'b0;
    malformed = 0.0;
    axi_error = 0.0;
    next_vmid = 1;
    next_asid = 1;
  endfunction

  virtual function void configure();
  endfunction

  virtual function void build();
  endfunction

  virtual task body();
  endtask

  task run(longint unsigned seed);
    configure();
    dkt_dpi_init(longint'(seed), malformed, axi_error);
    build();
    dkt_dpi_seal();
    env.reset_dut(8, 3);
    body();
    completed = !env.hung;
  endtask

  // spaces, each with a fresh asid and vmid
  function int host_space(int mode);
    int asid = 0;
    if (mode != 0) asid = next_asid++;
    return dkt_dpi_space(SPACE_HOST, mode, -1, asid);
  endfunction

  function int guest_space(int g_mode, int vs_mode, int pool, output int g);
    int vs;
    int vmid = 0;
    int asid = 0;
    if (g_mode != 0) vmid = next_vmid++;
    if (vs_mode != 0) asid = next_asid++;
    g  = dkt_dpi_space(SPACE_G, g_mode, -1, vmid);
    vs = dkt_dpi_space(SPACE_VS, vs_mode, g, asid);
    dkt_dpi_set_pool(vs, pool);
    return vs;
  endfunction

  function core_req_t request(int space, longint unsigned va, access_e access);
    request_bits_t bits;
    core_req_t req;
    dkt_dpi_context(space, bits);
    req = unpack_request(bits);
    req.op = OP_TRANSLATE;
    req.rs1 = va;
    req.access = access;
    req.priv_s = 1'b1;
    return req;
  endfunction

  function tb_item send(int core, core_req_t req, string name);
    tb_item item = new(req, name);
    env.cores[core].queue.push_back(item);
    return item;
  endfunction

  task drain(string what);
    env.wait_idle(4 * env.response_bound() + 20000, what);
  endtask

  // page-table editing
  function void modify(longint unsigned addr, longint unsigned set_bits,
                       longint unsigned clear_bits);
    if (addr == NO_ADDRESS) begin
      tb_log::error("test setup: no page-table entry at the address asked for");
      return;
    end
    dkt_dpi_poke(addr, (dkt_dpi_peek(addr) & ~clear_bits) | set_bits);
  endfunction

  function longint unsigned leaf_addr(int space, longint unsigned va);
    int level = dkt_dpi_leaf_level(space, va);
    if (level < 0) return NO_ADDRESS;
    return dkt_dpi_pte_addr(space, va, level);
  endfunction

  // guest-physical address that the vs leaf gives for va
  function longint unsigned final_gpa(int vs, longint unsigned va);
    int level = dkt_dpi_leaf_level(vs, va);
    longint unsigned pte;
    longint unsigned mask;
    if (level < 0) return NO_ADDRESS;
    pte  = dkt_dpi_peek(dkt_dpi_pte_addr(vs, va, level));
    mask = (pte & PTE_NAPOT) != 0 ? 64'hffff : (64'h1 << (12 + 9 * level)) - 1;
    return (((pte >> PTE_PPN_LSB) & ((64'h1 << PPN_W) - 1)) << 12) & ~mask | (va & mask);
  endfunction

  function string size_name(int size);
    case (size)
      0: return "4K";
      1: return "64K";
      2: return "2M";
      3: return "1G";
      4: return "512G";
      default: return "bare";
    endcase
  endfunction

  function string mode_name(int mode, bit g_stage);
    if (mode == 0) return "bare";
    return g_stage ? (mode == 8 ? "Sv39x4" : "Sv48x4") : (mode == 8 ? "Sv39" : "Sv48");
  endfunction
endclass
