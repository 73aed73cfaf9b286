// global leaves in both current contexts of every slice, v alternating
class tb_l1_hit_global_test extends tb_l1_hit_rate_test;
  localparam longint unsigned PTE_GLOBAL = 64'h20;

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function void build();
    int g;
    foreach (guest[c]) begin
      guest[c] = guest_space(8, 8, PAGE_4K, g);
      host[c]  = host_space(9);
      for (int p = 0; p < PAGES; p++) begin
        guest_va[c][p] = dkt_dpi_map_random(guest[c], PAGE_4K, VS_RWX | PTE_GLOBAL);
        void'(dkt_dpi_cover(guest[c], guest_va[c][p], PAGE_4K, G_RWX));
        host_va[c][p] = dkt_dpi_map_random(host[c], PAGE_4K, VS_RWX | PTE_GLOBAL);
        check_address(guest_va[c][p], "a global guest page");
        check_address(host_va[c][p], "a global host page");
      end
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.bound_checks = 1'b1;

    foreach (env.cores[c])
      for (int p = 0; p < PAGES; p++) begin
        void'(send(c, request(guest[c], guest_va[c][p], ACC_LOAD), "warm global guest page"));
        void'(send(c, request(host[c], host_va[c][p], ACC_LOAD), "warm global host page"));
      end
    drain("l1 warm-up");

    measure("l1_hit_lookups_per_cycle_global_v_alternating", 1'b1);
  endtask
endclass

// refills of one v replacing full-slice entries of the other v on the same addresses, with
// lookups of the refilled address in every cycle around each refill
class tb_l1_replace_virt_test extends tb_case_list;
  localparam int SLICES = NUM_CORES / 2;
  localparam int PAGES = 64;
  localparam int STREAM = 12;

  int guest[SLICES];
  int host[SLICES];
  longint unsigned va[SLICES][PAGES];
  longint unsigned unmapped[SLICES];

  function new(tb_env test_env);
    super.new(test_env);
  endfunction

  // every address is mapped in the host space and in the guest space, to different pages
  virtual function void build();
    int g;
    foreach (guest[s]) begin
      guest[s] = guest_space(8, 8, PAGE_4K, g);
      host[s]  = host_space(8);
      for (int p = 0; p < PAGES; p++) begin
        va[s][p] = NO_ADDRESS;
        for (int attempt = 0; attempt < 64 && va[s][p] == NO_ADDRESS; attempt++) begin
          longint unsigned address = dkt_dpi_map_random(guest[s], PAGE_4K, VS_RWX);
          longint unsigned pa = 64'h40_0000_0000 + (longint'(s) * 64'd64 + longint'(p)) * 64'd4096
              + longint'(attempt) * 64'h100_0000;
          if (address == NO_ADDRESS) continue;
          if (dkt_dpi_map(host[s], address, pa, PAGE_4K, VS_RWX) == 0) va[s][p] = address;
        end
        check_address(va[s][p], "a page mapped in both spaces");
        if (va[s][p] != NO_ADDRESS) void'(dkt_dpi_cover(guest[s], va[s][p], PAGE_4K, G_RWX));
      end

      // a guest address with no leaf makes the guest context current and fills nothing
      unmapped[s] = NO_ADDRESS;
      for (int p = 0; p < PAGES && unmapped[s] == NO_ADDRESS; p++)
      if (dkt_dpi_leaf_level(guest[s], va[s][p] ^ 64'h4000_0000) < 0)
        unmapped[s] = va[s][p] ^ 64'h4000_0000;
      check_address(unmapped[s], "an unmapped guest address");
    end
  endfunction

  virtual task body();
    env.set_rates(100, 100);
    env.axi.latency_min = 2;
    env.axi.latency_max = 2;

    // host pages fill each slice in address order, one walk at a time
    for (int p = 0; p < PAGES; p++) begin
      for (int s = 0; s < SLICES; s++)
      void'(send(s, request(host[s], va[s][p], ACC_LOAD), $sformatf("host page %0d", p)));
      drain("host fill");
    end

    // the partner core puts the guest pages in the l2
    for (int s = 0; s < SLICES; s++)
      for (int p = 0; p < PAGES; p++)
        void'(send(s + SLICES, request(guest[s], va[s][p], ACC_LOAD), "guest page to the l2"));
    drain("l2 fill");

    for (int s = 0; s < SLICES; s++)
      void'(send(s, request(guest[s], unmapped[s], ACC_LOAD), "guest context"));
    drain("guest context");

    // each l2-hit refill replaces the host entry of the same address
    for (int p = 0; p < PAGES; p++) begin
      for (int s = 0; s < SLICES; s++)
      for (int i = 0; i < STREAM; i++)
      void'(send(
          s,
          request(
              guest[s], va[s][p] + longint'(i * 8), ACC_LOAD
          ),
          $sformatf(
              "guest page %0d lookup %0d", p, i)
      ));
      drain("guest refill");
    end
  endtask
endclass
