// every level of the vs walk cache, deepest match first
task automatic test_vswc_levels();
  bit [VPN_W-1:0] page;
  bit [VPN_W-1:0] other;
  bit [PPN_W-1:0] table_ppn[4];
  bit [PPN_W-1:0] newer;
  vswc_fill_t fill;

  page = pick_page();
  vs_expect(1, 64, page, 0, 0, '0);

  // fill from the root down
  for (int level = 3; level >= 0; level--) begin
    table_ppn[level] = random_ppn();
    vs_put(1, 64, page, level, table_ppn[level]);
    vs_expect(1, 64, page, 1, level, table_ppn[level]);
  end

  // a page that leaves the path below some level finds the table above it
  for (int level = 0; level < 4; level++) begin
    other = page ^ (VPN_W'(1) << (9 * level + $urandom_range(0, 8)));
    if (level == 3) other = page ^ (VPN_W'(1) << 27);
    vs_expect(1, 64, other, 1, level, table_ppn[level]);
  end
  vs_expect(1, 64, page ^ (VPN_W'(1) << 36), 0, 0, '0);
  vs_expect(1, 3, page, 0, 0, '0);
  vs_expect(2, 64, page, 0, 0, '0);

  // a fill for a present key replaces its table
  newer = random_ppn();
  vs_put(1, 64, page ^ VPN_W'(5), 1, newer);
  vs_expect(1, 64, page ^ (VPN_W'(1) << 10), 1, 1, newer);

  // stale epochs are dropped
  fill = '{
      vmid_idx: 1,
      ctx_idx: 64,
      epoch: '{vs_epoch: vs_epoch[1] - 1'b1, ctx_epoch: cx_epoch[64]},
      vpn: page ^ (VPN_W'(1) << 20),
      level: 2'd0,
      table_ppn: random_ppn(),
      global_map: 1'b0
  };
  vs_fill_q.push_back(fill);
  fill.epoch = '{vs_epoch: vs_epoch[1], ctx_epoch: cx_epoch[64] - 1'b1};
  vs_fill_q.push_back(fill);
  run(3);
  vs_expect(1, 64, page ^ (VPN_W'(1) << 20), 1, 2, table_ppn[2]);

  // more tables than entries
  for (int i = 0; i < 90; i++) begin
    vs_put(2, 3, page ^ (VPN_W'(i + 1) << 9), 0, random_ppn());
  end
  num_vmids = 2;
  num_ctxs = 2;
  vmid_pool[0] = 2;
  ctx_pool[0] = 3;
  region[0] = page;
  rate_vs_req = 80;
  run(400);
  rate_vs_fill = 30;
  run(2000);
endtask

// kills and address probes against the vs walk cache
task automatic test_vswc_fence();
  bit [VPN_W-1:0] page;
  bit [PPN_W-1:0] table_ppn[4];
  bit [PPN_W-1:0] side;

  page = pick_page();
  for (int level = 0; level < 4; level++) begin
    table_ppn[level] = random_ppn();
    vs_put(1, 3, page, level, table_ppn[level]);
    vs_put(1, 9, page, level, table_ppn[level]);
    vs_put(2, 3, page, level, table_ppn[level]);
  end
  side = random_ppn();
  vs_put(1, 3, page ^ (VPN_W'(1) << 12), 0, side);

  // context kill
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.ctx_mask[9] = 1'b1;
  step();
  vs_expect(1, 9, page, 0, 0, '0);
  vs_expect(1, 3, page, 1, 0, table_ppn[0]);

  // vmid kill, with a lookup in the same cycle
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.vmid_mask[2] = 1'b1;
  vs_req_q.push_back('{walker: 4'd1, vmid_idx: 2, ctx_idx: 3, vpn: page});
  step();
  run(2);
  vs_expect(2, 3, page, 0, 0, '0);

  // an address probe ends the path of its page and spares the next leaf table
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page ^ VPN_W'(7);
  next_va_probe.vmid_mask[1] = 1'b1;
  step();
  vs_expect(1, 3, page, 0, 0, '0);
  vs_expect(1, 3, page ^ (VPN_W'(1) << 12), 1, 0, side);

  // a probe by context only
  vs_put(1, 3, page, 2, table_ppn[2]);
  vs_put(1, 9, page, 2, table_ppn[2]);
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page;
  next_va_probe.ctx_mask[9] = 1'b1;
  step();
  vs_expect(1, 9, page, 0, 0, '0);
  vs_expect(1, 3, page, 1, 2, table_ppn[2]);

  // fills meeting a kill or a probe in their own cycle
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.ctx_mask[9] = 1'b1;
  vs_fill_q.push_back('{1, 9, '{vs_epoch[1], cx_epoch[9]}, page, 2'd1, random_ppn(), 1'b0});
  step();
  run(2);
  vs_expect(1, 9, page, 0, 0, '0);

  side = random_ppn();
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page ^ (VPN_W'(1) << 30);
  next_va_probe.vmid_mask[1] = 1'b1;
  vs_fill_q.push_back('{1, 9, '{vs_epoch[1], cx_epoch[9]}, page, 2'd0, side, 1'b0});
  step();
  run(2);
  vs_expect(1, 9, page, 1, 0, side);

  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page;
  next_va_probe.vmid_mask[1] = 1'b1;
  vs_fill_q.push_back('{1, 9, '{vs_epoch[1], cx_epoch[9]}, page, 2'd3, random_ppn(), 1'b0});
  step();
  run(2);
  vs_expect(1, 9, page, 0, 0, '0);

  // random fences against the model
  num_vmids = 3;
  num_ctxs = 3;
  region[0] = page;
  rate_vs_req = 70;
  rate_vs_fill = 40;
  rate_kill = 20;
  rate_va_probe = 80;
  rate_stale = 5;
  run(6000);
endtask

// g bit of the answering table, which is the deepest match
task automatic test_vswc_global();
  bit [VPN_W-1:0] page;
  bit [VPN_W-1:0] other;
  bit [PPN_W-1:0] table_ppn[4];
  bit global_map[4];
  bit first;
  int deepest;
  int global_hits;
  int local_hits;
  int fenced_hits;

  page  = pick_page();
  first = $urandom_range(0, 1) != 0;
  vs_expect(1, 64, page, 0, 0, '0);

  // every level with the bit set and clear, the second round replacing the first
  for (int round = 0; round < 2; round++) begin
    for (int level = 3; level >= 0; level--) begin
      global_map[level] = first ^ level[0] ^ round[0];
      table_ppn[level]  = random_ppn();
      vs_put(1, 64, page, level, table_ppn[level], global_map[level]);
      deepest = round == 0 ? level : 0;
      vs_expect(1, 64, page, 1, deepest, table_ppn[deepest], global_map[deepest]);
    end

    for (int level = 0; level < 4; level++) begin
      other = page ^ (VPN_W'(1) << (9 * level + $urandom_range(0, 8)));
      if (level == 3) other = page ^ (VPN_W'(1) << 27);
      vs_expect(1, 64, other, 1, level, table_ppn[level], global_map[level]);
    end
    vs_expect(1, 64, page ^ (VPN_W'(1) << 36), 0, 0, '0);
  end

  // the same table in another context keeps its own bit
  vs_put(1, 3, page, 0, table_ppn[0], !global_map[0]);
  vs_expect(1, 3, page, 1, 0, table_ppn[0], !global_map[0]);
  vs_expect(1, 64, page, 1, 0, table_ppn[0], global_map[0]);

  // a kill in the lookup cycle
  vs_put(1, 64, page, 0, table_ppn[0], 1'b1);
  vs_expect(1, 64, page, 1, 0, table_ppn[0], 1'b1);
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.ctx_mask[3] = 1'b1;
  vs_expect(1, 64, page, 1, 0, table_ppn[0], 1'b1);
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.ctx_mask[64] = 1'b1;
  vs_expect(1, 64, page, 0, 0, '0);
  vs_expect(1, 64, page, 0, 0, '0);

  // probes in the lookup cycle, on and off the path of the deepest match
  for (int level = 3; level >= 0; level--) begin
    table_ppn[level] = random_ppn();
    vs_put(2, 9, page, level, table_ppn[level], 1'b1);
  end
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page ^ (VPN_W'(1) << 9);
  next_va_probe.vmid_mask[2] = 1'b1;
  vs_expect(2, 9, page, 1, 0, table_ppn[0], 1'b1);
  vs_expect(2, 9, page ^ (VPN_W'(1) << 9), 0, 0, '0);
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page;
  next_va_probe.ctx_mask[3] = 1'b1;
  vs_expect(2, 9, page, 1, 0, table_ppn[0], 1'b1);
  next_va_probe = '0;
  next_va_probe.valid = 1'b1;
  next_va_probe.vpn = page ^ VPN_W'($urandom_range(0, 511));
  next_va_probe.ctx_mask[9] = 1'b1;
  vs_expect(2, 9, page, 0, 0, '0);
  vs_expect(2, 9, page, 0, 0, '0);

  // random fills of both kinds against the model
  global_hits = stat_vs_global_hits;
  local_hits = stat_vs_hits - stat_vs_global_hits;
  fenced_hits = stat_vs_fenced_hits;
  num_vmids = 3;
  num_ctxs = 3;
  region[0] = page;
  rate_vs_req = 70;
  rate_vs_fill = 40;
  rate_kill = 40;
  rate_va_probe = 160;
  rate_stale = 5;
  run(8000);
  global_hits = stat_vs_global_hits - global_hits;
  local_hits  = stat_vs_hits - stat_vs_global_hits - local_hits;
  fenced_hits = stat_vs_fenced_hits - fenced_hits;
  $display("vswc_global: %0d global hits, %0d other hits, %0d hits fenced in their cycle",
           global_hits, local_hits, fenced_hits);
  if (global_hits < 200 || local_hits < 200 || fenced_hits < 40) begin
    fail("too few hits of either kind or too few fenced in their lookup cycle");
  end
endtask

// every g leaf size, latency per probed size and offsets within the leaf
task automatic test_gtlb_sizes();
  bit [GPPN_W-1:0] leaf[4];
  bit [PPN_W-1:0] base[4];
  bit [GPPN_W-1:0] page;
  bit [GPPN_W-1:0] offset;
  gtlb_resp_t resp;
  longint latency;
  longint start;

  for (int size = 0; size < 4; size++) begin
    leaf[size] = (VPN_W'(size + 1) << 30 | VPN_W'($urandom)) & size_cover(size);
    base[size] = random_ppn();
    g_put(2, leaf[size], size, base[size]);
  end
  if (g_sizes[2] != 4'hf) fail($sformatf("g sizes %0h after four fills", g_sizes[2]));

  // a hit at the n-th probed size answers in 1 + n cycles
  for (int size = 0; size < 4; size++) begin
    repeat (3) begin
      offset = GPPN_W'($urandom) & ~size_cover(size);
      page   = leaf[size] | offset;
      g_expect(2, page, 1, size, page_in_leaf(base[size], size, page), longint'(size) + 2);
    end
  end
  g_expect(2, leaf[0] ^ (GPPN_W'(1) << 37), 0, 0, '0, 5);

  // one size held, and none
  g_put(33, leaf[2], 2, base[2]);
  g_expect(33, leaf[2] | GPPN_W'(77), 1, 2, page_in_leaf(base[2], 2, leaf[2] | GPPN_W'(77)), 2);
  g_expect(33, leaf[1], 0, 0, '0, 2);
  g_expect(63, leaf[1], 0, 0, '0, 2);

  // extra size bits only add probes
  extra_sizes[33] = 4'hf;
  run(1);
  g_expect(33, leaf[2] | GPPN_W'(5), 1, 2, page_in_leaf(base[2], 2, leaf[2] | GPPN_W'(5)), 4);
  g_expect(33, leaf[3], 0, 0, '0, 5);
  extra_sizes[33] = 4'h0;

  // a 4k leaf inside a 2m leaf is found first
  page = leaf[2] | GPPN_W'(300);
  g_put(2, page, 0, base[0]);
  g_expect(2, page, 1, 0, base[0], 2);
  g_expect(2, page ^ GPPN_W'(1), 1, 2, page_in_leaf(base[2], 2, page ^ GPPN_W'(1)), 4);

  // one lookup per cycle when a single size is held
  start = cycle;
  for (int w = 0; w < 12; w++) begin
    g_req_q.push_back('{walker: WALKER_W'(w), vmid_idx: 33, gppn: leaf[2] | GPPN_W'(w)});
  end
  while (g_req_q.size() != 0 || g_req_valid || g_pending() != 0) step();
  if (cycle - start > 12 + 4) fail($sformatf("12 lookups took %0d cycles", cycle - start));

  // random lookups over the four leaves
  vmid_pool[0] = 2;
  vmid_pool[1] = 33;
  num_vmids = 2;
  for (int size = 0; size < 4; size++) region[size] = leaf[size];
  num_regions = 4;
  rate_g_req  = 60;
  run(3000);
  rate_g_fill = 20;
  run(3000);
endtask

// replacement inside one set
task automatic test_gtlb_replace();
  bit [GPPN_W-1:0] key[5];
  bit [PPN_W-1:0] base[5];
  bit [GPPN_W-1:0] dead_key[4];
  gtlb_resp_t resp;
  longint latency;
  int hits;

  for (int i = 0; i < 5; i++) begin
    key[i]  = (GPPN_W'($urandom) << 7) | GPPN_W'(9);
    base[i] = random_ppn();
  end
  for (int i = 0; i < 4; i++) g_put(1, key[i], 0, base[i]);
  for (int i = 0; i < 4; i++) g_expect(1, key[i], 1, 0, base[i], 2);

  // a fifth key takes exactly one way
  g_put(1, key[4], 0, base[4]);
  hits = 0;
  for (int i = 0; i < 5; i++) begin
    g_lookup(6, 1, key[i], resp, latency);
    hits += int'(resp.leaf_hit);
  end
  if (hits != 4) fail($sformatf("%0d of five keys in one set hit", hits));

  // refilling a held key keeps the others
  base[4] = random_ppn();
  g_put(1, key[4], 0, base[4]);
  g_expect(1, key[4], 1, 0, base[4], 2);
  hits = 0;
  for (int i = 0; i < 5; i++) begin
    g_lookup(6, 1, key[i], resp, latency);
    hits += int'(resp.leaf_hit);
  end
  if (hits != 4) fail($sformatf("%0d of five keys hit after a refill", hits));

  // dead ways are taken before live ones
  for (int i = 0; i < 4; i++) begin
    dead_key[i] = (GPPN_W'($urandom) << 7) | GPPN_W'(100);
    g_put(2, dead_key[i], 0, random_ppn());
  end
  g_kill(2, 1'b1);
  run(2);
  for (int i = 0; i < 4; i++) begin
    dead_key[i] = (GPPN_W'($urandom) << 7) | GPPN_W'(100);
    base[i] = random_ppn();
    g_put(33, dead_key[i], 0, base[i]);
  end
  for (int i = 0; i < 4; i++) g_expect(33, dead_key[i], 1, 0, base[i], 2);

  // random fills into few sets
  num_vmids   = 2;
  region[0]   = key[0];
  num_regions = 1;
  rate_g_req  = 50;
  rate_g_fill = 40;
  run(6000);
endtask

// g epoch kills, with and without an advance
task automatic test_gtlb_epoch();
  bit [GPPN_W-1:0] leaf[4];
  bit [PPN_W-1:0] base[4];
  gtlb_resp_t resp;
  longint latency;

  for (int size = 0; size < 4; size++) begin
    leaf[size] = pick_page() & size_cover(size);
    base[size] = random_ppn();
    g_put(1, leaf[size], size, base[size]);
  end
  gw_put(1, leaf[0], 0, random_ppn());
  g_expect(1, leaf[3], 1, 3, page_in_leaf(base[3], 3, leaf[3]), 0);

  // a vs kill leaves g entries alone
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.vmid_mask[1] = 1'b1;
  step();
  g_expect(1, leaf[0], 1, 0, base[0], 0);

  // a g kill that advances ends every leaf and table of the vmid
  g_kill(1, 1'b1);
  for (int size = 0; size < 4; size++) g_expect(1, leaf[size], 0, 0, '0, 0);
  g_lookup(4, 1, leaf[0], resp, latency);
  if (resp.table_hit) fail("g walk cache entry survived its kill");

  // fills carrying the old epoch are dropped
  g_fill_q.push_back('{1, g_epoch[1] - 1'b1, leaf[0], SIZE_4K, base[0], '0, '0});
  gw_fill_q.push_back('{1, g_epoch[1] - 1'b1, leaf[0], 2'd0, random_ppn()});
  run(40);
  g_expect(1, leaf[0], 0, 0, '0, 0);

  // a kill without an advance clears the walk cache only
  gw_put(1, leaf[1], 1, random_ppn());
  g_kill(1, 1'b0);
  g_lookup(4, 1, leaf[1], resp, latency);
  if (resp.table_hit) fail("g walk cache entry survived a kill without an advance");

  // a fill in the cycle of a g kill is dropped
  g_fill_q.push_back('{1, g_epoch[1], leaf[2], SIZE_2M, base[2], '0, '0});
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.g_stage = 1'b1;
  next_kill.vmid_mask[1] = 1'b1;
  step();
  run(40);
  g_expect(1, leaf[2], 0, 0, '0, 0);

  // random kills and fills
  num_vmids = 3;
  rate_g_req = 50;
  rate_g_fill = 30;
  rate_gw_fill = 20;
  rate_kill = 30;
  rate_g_kill = 70;
  rate_stale = 10;
  run(8000);
endtask

// g walk cache
task automatic test_gwc();
  bit [GPPN_W-1:0] page;
  bit [GPPN_W-1:0] other;
  bit [PPN_W-1:0] table_ppn[4];
  gtlb_resp_t resp;
  longint latency;

  page = pick_page();
  for (int level = 3; level >= 0; level--) begin
    table_ppn[level] = random_ppn();
    gw_put(1, page, level, table_ppn[level]);
    g_lookup(2, 1, page, resp, latency);
    if (!resp.table_hit || int'(resp.table_level) != level || resp.table_ppn != table_ppn[level]) begin
      fail($sformatf("table level %0d not found", level));
    end
  end
  for (int level = 0; level < 4; level++) begin
    other = page ^ (GPPN_W'(1) << (9 * level + $urandom_range(0, 8)));
    if (level == 3) other = page ^ (GPPN_W'(1) << 27);
    g_lookup(2, 1, other, resp, latency);
    if (!resp.table_hit || int'(resp.table_level) != level) begin
      fail($sformatf("table level %0d not found off the leaf path", level));
    end
  end

  // a gpa probe ends the entries on its path
  send_gpa_probe(VMID_ENTRIES'(1) << 1, page ^ GPPN_W'(3));
  step();
  g_lookup(2, 1, page, resp, latency);
  if (resp.table_hit) fail("table on the probed path survived");
  gw_put(1, page ^ (GPPN_W'(1) << 9), 0, table_ppn[0]);

  // a fill in the cycle of a covering probe is dropped
  while (!probe_ready_hist[0]) step();
  step();
  next_gpa_probe = '{valid: 1'b1, gppn: page, vmid_mask: VMID_ENTRIES'(1) << 1};
  gw_fill_q.push_back('{1, g_epoch[1], page, 2'd1, random_ppn()});
  step();
  run(20);
  g_lookup(2, 1, page, resp, latency);
  if (resp.table_hit) fail("table filled in the cycle of its probe");

  // a g kill clears the walk cache of that vmid
  gw_put(1, page, 2, table_ppn[2]);
  gw_put(2, page, 2, table_ppn[2]);
  g_kill(1, 1'b0);
  g_lookup(2, 1, page, resp, latency);
  if (resp.table_hit) fail("table survived a g kill");
  g_lookup(2, 2, page, resp, latency);
  if (!resp.table_hit) fail("table of another vmid was killed");

  // more tables than entries, with random traffic
  for (int i = 0; i < 40; i++) gw_put(3, page ^ (GPPN_W'(i) << 9), 0, random_ppn());
  region[0] = page;
  num_regions = 2;
  rate_g_req = 60;
  rate_gw_fill = 40;
  rate_gpa_probe = 30;
  rate_kill = 5;
  rate_g_kill = 80;
  run(6000);
endtask

// lookups of a fenced vmid wait for the probe to finish
task automatic test_probe_hold();
  bit [GPPN_W-1:0] small_page;
  bit [GPPN_W-1:0] large_leaf;
  bit [GPPN_W-1:0] other;
  bit [PPN_W-1:0] base[3];
  gtlb_resp_t resp;
  longint latency;
  longint arrival;

  small_page = pick_page();
  large_leaf = (pick_page() ^ (GPPN_W'(1) << 33)) & size_cover(2);
  other = pick_page() ^ (GPPN_W'(1) << 34);
  foreach (base[i]) base[i] = random_ppn();
  g_put(1, small_page, 0, base[0]);
  g_put(1, large_leaf, 2, base[1]);
  g_put(2, other, 0, base[2]);
  g_put(1, other, 3, base[2]);

  // lookups handshaken in the arrival cycle
  while (!probe_ready_hist[0]) step();
  step();
  next_gpa_probe = '{valid: 1'b1, gppn: small_page, vmid_mask: VMID_ENTRIES'(1) << 1};
  g_seen[1] = 1'b0;
  g_seen[2] = 1'b0;
  g_seen[3] = 1'b0;
  g_req_q.push_back('{walker: 4'd1, vmid_idx: 1, gppn: small_page});
  g_req_q.push_back('{walker: 4'd2, vmid_idx: 1, gppn: large_leaf | GPPN_W'(9)});
  g_req_q.push_back('{walker: 4'd3, vmid_idx: 2, gppn: other});
  arrival = cycle;
  while (g_pending() != 0 || g_req_q.size() != 0 || g_req_valid) step();
  if (g_seen_resp[1].leaf_hit) fail("probed 4k leaf still hit");
  if (!g_seen_resp[2].leaf_hit) fail("2m leaf of the fenced vmid lost");
  if (!g_seen_resp[3].leaf_hit) fail("leaf of another vmid lost");
  if (g_seen_cycle[3] > arrival + 8) fail("lookup of another vmid was held");

  // a lookup with a read in flight when the probe arrives
  for (int delay = 1; delay <= 3; delay++) begin
    g_put(1, large_leaf, 2, base[1]);
    while (!probe_ready_hist[0]) step();
    g_seen[4] = 1'b0;
    g_req_q.push_back('{walker: 4'd4, vmid_idx: 1, gppn: large_leaf | GPPN_W'(17)});
    repeat (delay) step();
    next_gpa_probe = '{
        valid: 1'b1,
        gppn: large_leaf | GPPN_W'(200),
        vmid_mask: VMID_ENTRIES'(1) << 1
    };
    while (g_pending() != 0 || g_req_q.size() != 0 || g_req_valid) step();
    if (delay < 3 && g_seen_resp[4].leaf_hit) fail("lookup in flight answered from a probed leaf");
  end

  // back-to-back probes over several vmids, answered in order
  extra_sizes[1] = 4'hf;
  extra_sizes[2] = 4'hf;
  for (int i = 0; i < 12; i++) begin
    send_gpa_probe(VMID_ENTRIES'(3) << 1, pick_page());
    g_req_q.push_back('{walker: WALKER_W'(i), vmid_idx: i % 2 == 0 ? 1 : 2, gppn: pick_page()});
  end
  extra_sizes[1] = 4'h0;
  extra_sizes[2] = 4'h0;

  // random probes, fills and lookups on few pages
  num_vmids = 2;
  num_regions = 1;
  region[0] = small_page;
  rate_g_req = 60;
  rate_g_fill = 30;
  rate_gw_fill = 20;
  rate_gpa_probe = 60;
  run(8000);
endtask

// fills that race a probe at the port or in flight
task automatic test_probe_race();
  bit [GPPN_W-1:0] page;
  gtlb_fill_t fill;

  page = pick_page();

  // the second fill waits at the port while its probe arrives
  for (int delay = 0; delay < 4; delay++) begin
    while (!probe_ready_hist[0]) step();
    fill = '{2, g_epoch[2], pick_page(), SIZE_2M, random_ppn(), '0, '0};
    g_fill_q.push_back(fill);
    fill = '{1, g_epoch[1], page, SIZE_4K, random_ppn(), '0, '0};
    g_fill_q.push_back(fill);
    step();
    repeat (delay) step();
    next_gpa_probe = '{valid: 1'b1, gppn: page, vmid_mask: VMID_ENTRIES'(1) << 1};
    run(40);
    g_expect(1, page, 0, 0, '0, 0);
  end

  // a fill in flight when its probe arrives
  for (int delay = 0; delay < 6; delay++) begin
    while (!probe_ready_hist[0]) step();
    g_fill_q.push_back('{1, g_epoch[1], page, SIZE_64K, random_ppn(), '0, '0});
    repeat (delay + 1) step();
    next_gpa_probe = '{valid: 1'b1, gppn: page, vmid_mask: VMID_ENTRIES'(1) << 1};
    run(40);
    g_expect(1, page, 0, 0, '0, 0);
  end

  // a g kill without an advance while a fill waits at the port
  g_kill(1, 1'b1);
  run(2);
  g_fill_q.push_back('{2, g_epoch[2], pick_page(), SIZE_1G, random_ppn(), '0, '0});
  g_fill_q.push_back('{1, g_epoch[1], page, SIZE_4K, random_ppn(), '0, '0});
  run(2);
  g_kill(1, 1'b0);
  run(40);
  g_expect(1, page, 0, 0, '0, 0);

  // random races
  num_vmids = 2;
  num_regions = 1;
  region[0] = page;
  rate_g_req = 40;
  rate_g_fill = 60;
  rate_gw_fill = 40;
  rate_gpa_probe = 80;
  rate_kill = 10;
  rate_g_kill = 50;
  run(10000);
endtask

// dead ways are cleared within SCRUB_LATENCY of their set being taken
task automatic test_scrub();
  bit [GPPN_W-1:0] leaf[3];
  bit [PPN_W-1:0] base[3];
  bit [EPOCH_W-1:0] old_epoch;
  int order[$];
  int busy_takes;

  // leaves of one vmid must not overlap, or a lookup may hit either of them
  for (int size = 0; size < 3; size++) begin
    bit overlap;
    do begin
      leaf[size] = pick_page() & size_cover(size);
      overlap = 1'b0;
      for (int smaller = 0; smaller < size; smaller++) begin
        overlap |= (leaf[smaller] & size_cover(size)) == leaf[size];
      end
    end while (overlap);
    base[size] = random_ppn();
    g_put(1, leaf[size], size, base[size]);
    g_put(2, leaf[size], size, base[size]);
  end
  old_epoch = g_epoch[1];
  g_kill(1, 1'b1);
  run(2);

  // sweep with the sets of the dead leaves last
  for (int set = 0; set < G_SETS; set++) begin
    bit late;
    late = 1'b0;
    for (int size = 0; size < 3; size++) late |= set == set_of(leaf[size], size);
    if (!late) order.push_back(set);
  end
  for (int size = 0; size < 3; size++) order.push_back(set_of(leaf[size], size));
  foreach (order[i]) scrub_q.push_back(order[i]);
  while (scrub_q.size() != 0 || scrub_valid) step();
  while (cycle < last_scrub_take + longint'(SCRUB_LATENCY)) step();

  // the epoch comes back to the old value at the last edge the clear may take
  next_kill = '0;
  next_kill.valid = 1'b1;
  next_kill.g_stage = 1'b1;
  next_kill.vmid_mask[1] = 1'b1;
  next_g_advance[1] = 1'b1;
  next_g_override[1] = 1'b1;
  g_epoch_override[1] = old_epoch;
  step();
  run(2);
  for (int size = 0; size < 3; size++) g_expect(1, leaf[size], 0, 0, '0, 0);
  for (int size = 0; size < 3; size++) begin
    g_expect(2, leaf[size], 1, size, page_in_leaf(base[size], size, leaf[size]), 0);
  end

  // scrubs wait for idle cycles unless urgent
  num_vmids = 2;
  vmid_pool[0] = 2;
  vmid_pool[1] = 2;
  region[0] = leaf[0];
  num_regions = 1;
  rate_g_req = 100;
  run(50);
  busy_takes = stat_scrubs;
  for (int set = 0; set < G_SETS; set++) scrub_q.push_back(set);
  run(400);
  busy_takes = stat_scrubs - busy_takes;
  if (busy_takes > 20) fail($sformatf("%0d scrubs taken under full lookup load", busy_takes));
  scrub_urgent = 1'b1;
  run(400);
  if (scrub_q.size() != 0 || scrub_valid) fail("urgent sweep did not finish");
  scrub_urgent = 1'b0;

  // sweeps under random traffic with epoch kills
  vmid_pool[1] = 1;
  rate_g_req = 50;
  rate_g_fill = 30;
  rate_kill = 10;
  rate_g_kill = 80;
  scrub_run = 1'b1;
  run(6000);
  scrub_urgent = 1'b1;
  run(3000);
  scrub_urgent = 1'b0;
  scrub_run = 1'b0;
endtask

// a stream of probes does not starve another vmid
task automatic test_starve();
  extra_sizes[1] = 4'hf;
  probe_vmids_only = VMID_ENTRIES'(1) << 1;
  vmid_pool[0] = 2;
  vmid_pool[1] = 33;
  num_vmids = 2;
  rate_g_fill = 40;
  rate_gw_fill = 10;
  rate_g_req = 5;
  run(500);
  max_g_latency  = 0;
  rate_gpa_probe = 1000;
  run(5000);
  if (stat_probes < 300) fail($sformatf("only %0d probes in the stream", stat_probes));
  // under a saturating stream each read waits at most AGE_LIMIT + 1 cycles, for every size
  // of every older slot
  if (max_g_latency > 4 * 4 * 9 + 16) begin
    fail($sformatf("lookup waited %0d cycles behind probes", max_g_latency));
  end
  extra_sizes[1]   = 4'h0;
  probe_vmids_only = '0;
endtask

// g epochs wrap many times while sweeps keep the floors moving
task automatic test_epoch_wrap();
  num_vmids = 2;
  num_regions = 2;
  rate_g_req = 50;
  rate_g_fill = 50;
  rate_gw_fill = 20;
  rate_kill = 200;
  rate_g_kill = 90;
  scrub_run = 1'b1;
  scrub_urgent = 1'b1;
  run(20000);
  scrub_urgent = 1'b0;
  run(10000);
  scrub_run = 1'b0;
  if (g_advances[vmid_pool[0]] < 600) begin
    fail($sformatf("only %0d g advances of vmid %0d", g_advances[vmid_pool[0]], vmid_pool[0]));
  end
endtask

// urgent sweeps while lookups of every size and back-to-back fills keep the ram busy, then
// with a probe stream on top
task automatic test_urgent_bound();
  int probes_before;
  int takes_before;

  foreach (extra_sizes[v]) extra_sizes[v] = 4'hf;
  num_vmids = 4;
  num_regions = 4;
  rate_g_req = 100;
  rate_g_fill = 100;
  rate_gw_fill = 50;
  rate_vs_req = 50;
  rate_vs_fill = 20;
  run(200);

  max_scrub_wait = 0;
  stat_aged_scrubs = 0;
  takes_before = stat_scrubs;
  scrub_urgent = 1'b1;
  scrub_run = 1'b1;
  run(6000);
  if (stat_scrubs - takes_before < 4 * G_SETS) begin
    fail($sformatf("only %0d urgent sets taken under load", stat_scrubs - takes_before));
  end
  if (max_scrub_wait == 0) fail("no urgent set waited, the load did not reach the ram");
  $display("urgent under lookups and fills: %0d sets, %0d waited %0d or more, longest wait %0d",
           stat_scrubs - takes_before, stat_aged_scrubs, SCRUB_AGE, max_scrub_wait);

  max_scrub_wait = 0;
  stat_aged_scrubs = 0;
  takes_before = stat_scrubs;
  probes_before = stat_probes;
  rate_gpa_probe = 1000;
  run(6000);
  if (stat_probes - probes_before < 500) begin
    fail($sformatf("only %0d probes in the stream", stat_probes - probes_before));
  end
  if (stat_scrubs - takes_before < 2 * G_SETS) begin
    fail($sformatf("only %0d urgent sets taken under load and probes", stat_scrubs - takes_before));
  end
  if (max_scrub_wait < SCRUB_AGE) begin
    fail($sformatf(
         "urgent sets waited at most %0d cycles, the probes did not hold them", max_scrub_wait));
  end
  $display(
      "urgent under lookups, fills and probes: %0d sets, %0d waited %0d or more, longest wait %0d",
      stat_scrubs - takes_before, stat_aged_scrubs, SCRUB_AGE, max_scrub_wait);

  scrub_urgent = 1'b0;
  scrub_run = 1'b0;
  foreach (extra_sizes[v]) extra_sizes[v] = '0;
endtask

task automatic random_mix();
  rate_vs_req = $urandom_range(10, 80);
  rate_vs_fill = $urandom_range(5, 40);
  rate_g_req = $urandom_range(10, 90);
  rate_g_fill = $urandom_range(5, 50);
  rate_gw_fill = $urandom_range(5, 40);
  rate_kill = $urandom_range(0, 40);
  rate_g_kill = $urandom_range(10, 80);
  rate_va_probe = $urandom_range(0, 100);
  rate_gpa_probe = $urandom_range(0, 100);
  rate_stale = $urandom_range(0, 10);
  rate_withdraw = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 20);
  num_vmids = $urandom_range(1, 4);
  num_ctxs = $urandom_range(1, 4);
  num_regions = $urandom_range(1, 4);
  scrub_urgent = $urandom_range(0, 3) == 0;
endtask

task automatic test_random();
  scrub_run = 1'b1;
  for (int phase = 0; phase < 12; phase++) begin
    random_mix();
    run($urandom_range(1000, 3000));
  end
  scrub_run = 1'b0;
endtask

// reset in mid traffic, then requests in the first cycle after it
task automatic test_reset();
  gtlb_resp_t resp;
  longint latency;

  for (int round = 0; round < 4; round++) begin
    scrub_run = 1'b1;
    random_mix();
    run($urandom_range(300, 2000));
    #3;
    scrub_run = 1'b0;
    quiet();
    enter_reset($urandom_range(1, 4));
    vs_req_q.push_back('{walker: 4'd2, vmid_idx: 1, ctx_idx: 3, vpn: pick_page()});
    vs_fill_q.push_back('{1, 3, '{8'd0, 8'd0}, region[0], 2'd2, random_ppn(), 1'b0});
    g_req_q.push_back('{walker: 4'd7, vmid_idx: 1, gppn: pick_page()});
    g_fill_q.push_back('{1, 8'd0, region[0], SIZE_4K, random_ppn(), '0, '0});
    gw_fill_q.push_back('{1, 8'd0, region[0], 2'd0, random_ppn()});
    run(2);
    leave_reset();
    run(40);
    if (!g_seen[7] || g_seen_resp[7].leaf_hit) fail("first lookup after reset");
    g_expect(1, region[0], 1, 0, g_m[0].ppn, 2);
    g_lookup(8, 1, region[0], resp, latency);
    if (!resp.table_hit) fail("walk cache fill after reset lost");
  end
endtask
