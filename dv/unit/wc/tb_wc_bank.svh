// One L2 bank, driven alone, for its arbitration, replacement and scrub clears. Expected
// values come from the bank rules: a fill or lookup that has waited AGE_LIMIT cycles takes
// the next open guard cycle, the guard closes for the cycle after every aged grant, an
// urgent scrub set waits at most SCRUB_BOUND cycles, and a fill replaces an invalid or dead
// way before the tree-PLRU victim.
localparam int BANK_SETS = 128;
localparam int BANK_WAYS = 8;
localparam longint BANK_AGE = 8;
// read and write each wait the age limit and one closed guard cycle, and the read result
// takes two cycles to come back before the write
localparam longint BANK_FILL_BOUND = 2 * (BANK_AGE + 2) + 3;
// progress check only, the bank rules give no figure for one slice among eight aged ones
localparam longint BANK_LOOKUP_WATCHDOG = 200;

logic [NUM_CORES-1:0] bk_lookup_valid;
dkt_l2_pkg::l2_lookup_t [NUM_CORES-1:0] bk_lookup;
logic [NUM_CORES-1:0] bk_lookup_grant;
logic bk_result_valid;
dkt_l2_pkg::l2_result_t bk_result;
logic bk_fill_valid;
dkt_l2_pkg::l2_fill_op_t bk_fill;
logic bk_fill_idle;
logic bk_probe_valid;
dkt_l2_pkg::l2_probe_ref_t bk_probe_ref;
logic bk_probe_pop;
logic bk_probe_finish;
logic [dkt_l2_pkg::PROBE_INDEX_W-1:0] bk_probe_finish_index;
logic [dkt_l2_pkg::PROBE_DEPTH-1:0] bk_ring_valid;
dkt_l2_pkg::l2_probe_t [dkt_l2_pkg::PROBE_DEPTH-1:0] bk_ring;
dkt_l2_pkg::vs_epochs_t bk_vs_epoch;
dkt_l2_pkg::ctx_epochs_t bk_ctx_epoch;
dkt_l2_pkg::ctx_select_t bk_kill;
dkt_l2_pkg::ctx_select_t bk_probe_ctx;
logic bk_scrub_valid;
logic bk_scrub_ready;
dkt_l2_pkg::l2_set_t bk_scrub_set;
logic bk_scrub_urgent;

// stimulus
dkt_l2_pkg::l2_lookup_t bk_look_q[$];
l2_fill_t bk_fill_q[$];
int bk_scrub_q[$];
bit bk_run_lookups;
bit bk_run_fills;
bit bk_run_probes;
bit bk_sweep;
bit [VPN_W-1:0] bk_region;
int bk_probe_next;

// observations
bit bk_seen[L1_SLOTS];
bit bk_hit[L1_SLOTS];
longint bk_lookup_wait[NUM_CORES];
longint bk_scrub_wait;
longint bk_max_scrub_wait;
longint bk_fill_since;
longint bk_max_fill;
longint bk_probe_cycles;
longint bk_probe_pops;
int bk_fills;
int bk_lookups;
int bk_scrubs;

function automatic bit [VPN_W-1:0] bank_page(int set, int key);
  bit [VPN_W-1:0] page;
  page = '0;
  page[VPN_W-1:9] = (VPN_W - 9)'(key);
  page[8:5] = 4'(set >> 3);
  page[3:1] = 3'(set);
  return page;
endfunction

function automatic l2_fill_t bank_fill_entry(bit [VPN_W-1:0] vpn, bit [VMID_IDX_W-1:0] vmid,
                                             bit [CTX_IDX_W-1:0] ctx);
  l2_fill_t fill;
  fill = '0;
  fill.vpn = vpn;
  fill.vmid_idx = vmid;
  fill.ctx_idx = ctx;
  fill.epoch.vs_epoch = bk_vs_epoch[vmid];
  fill.epoch.ctx_epoch = bk_ctx_epoch[ctx];
  fill.data.ppn = random_ppn();
  fill.data.size = SIZE_4K;
  fill.data.vs_size = SIZE_4K;
  return fill;
endfunction

function automatic dkt_l2_pkg::l2_lookup_t bank_lookup_of(
    int slot, bit [VPN_W-1:0] vpn, bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx);
  dkt_l2_pkg::l2_lookup_t lookup;
  lookup = '0;
  lookup.slot = SLOT_W'(slot);
  lookup.vpn = vpn;
  lookup.size = SIZE_4K;
  lookup.vmid_idx = vmid;
  lookup.ctx_idx = ctx;
  lookup.epoch.vs_epoch = bk_vs_epoch[vmid];
  lookup.epoch.ctx_epoch = bk_ctx_epoch[ctx];
  return lookup;
endfunction

// pages far from the lookup region, so that queued probes hide none of them
function automatic dkt_l2_pkg::l2_probe_t bank_probe_of(int index);
  dkt_l2_pkg::l2_probe_t probe;
  probe = '0;
  probe.vpn = ~bk_region ^ VPN_W'(index);
  probe.vmid_mask[50] = 1'b1;
  return probe;
endfunction

task automatic bank_drive();
  bk_fill_valid  = 1'b0;
  bk_probe_valid = 1'b0;
  bk_ring_valid  = '0;
  if (!rst_n) begin
    bk_lookup_valid = '0;
    bk_scrub_valid  = 1'b0;
    return;
  end

  for (int core = 0; core < NUM_CORES; core++) begin
    if (!bk_lookup_valid[core] && core == 0 && bk_look_q.size() != 0) begin
      bk_lookup_valid[core] = 1'b1;
      bk_lookup[core] = bk_look_q.pop_front();
    end else if (!bk_lookup_valid[core] && bk_run_lookups) begin
      bk_lookup_valid[core] = 1'b1;
      bk_lookup[core] = bank_lookup_of(0, bk_region ^ VPN_W'($urandom_range(0, 4095)), 1, 3);
    end
  end

  // a fill is presented only to an idle engine, for one cycle
  if (bk_fill_idle && bk_fill_q.size() != 0) begin
    bk_fill_valid = 1'b1;
    bk_fill = '{fill: bk_fill_q.pop_front(), doomed: 1'b0};
  end else if (bk_fill_idle && bk_run_fills) begin
    bk_fill_valid = 1'b1;
    bk_fill = '{
        fill: bank_fill_entry(bk_region ^ VPN_W'($urandom_range(0, 4095)), 1, 3),
        doomed: 1'b0
    };
  end

  // a saturating probe stream that clears nothing
  if (bk_run_probes) begin
    bk_ring_valid = '1;
    for (int index = 0; index < dkt_l2_pkg::PROBE_DEPTH; index++) begin
      bk_ring[index] = bank_probe_of(index);
    end
    bk_probe_valid = 1'b1;
    bk_probe_ref   = '{index: dkt_l2_pkg::PROBE_INDEX_W'(bk_probe_next), size: SIZE_4K};
  end

  if (bk_sweep && bk_scrub_q.size() == 0) begin
    for (int set = 0; set < BANK_SETS; set++) bk_scrub_q.push_back(set);
  end
  if (!bk_scrub_valid && bk_scrub_q.size() != 0) begin
    bk_scrub_valid = 1'b1;
    bk_scrub_set   = dkt_l2_pkg::l2_set_t'(bk_scrub_q.pop_front());
  end
endtask

task automatic bank_reset_monitor();
  if (bk_scrub_ready || bk_fill_idle || bk_lookup_grant != '0 || bk_result_valid || bk_probe_pop
        || bk_probe_finish) begin
    fail("an l2 bank ready, grant or valid is high in reset");
  end
  bk_scrub_wait = 0;
  bk_fill_since = -1;
  foreach (bk_lookup_wait[core]) bk_lookup_wait[core] = 0;
endtask

task automatic bank_monitor();
  longint t;
  t = cycle;

  // lookups
  for (int core = 0; core < NUM_CORES; core++) begin
    if (bk_lookup_valid[core] && bk_lookup_grant[core]) begin
      bk_lookups++;
      bk_lookup_wait[core] = 0;
      bk_lookup_valid[core] <= 1'b0;
    end else if (bk_lookup_valid[core]) begin
      bk_lookup_wait[core]++;
      if (bk_lookup_wait[core] == BANK_LOOKUP_WATCHDOG) begin
        fail($sformatf(
             "l2 bank lookup of core %0d not granted in %0d cycles", core, BANK_LOOKUP_WATCHDOG));
      end
    end
  end
  if (bk_result_valid && bk_result.core == '0) begin
    bk_seen[bk_result.slot] = 1'b1;
    bk_hit[bk_result.slot]  = bk_result.hit;
  end

  // fills, from the handshake to the engine being idle again
  if (bk_fill_since >= 0 && bk_fill_idle) begin
    if (t - bk_fill_since > bk_max_fill) bk_max_fill = t - bk_fill_since;
    bk_fill_since = -1;
  end
  if (bk_fill_valid) begin
    bk_fill_since = t;
    bk_fills++;
  end
  if (bk_fill_since >= 0 && t - bk_fill_since == BANK_FILL_BOUND + 1) begin
    fail($sformatf("l2 bank fill not done within %0d cycles", BANK_FILL_BOUND));
  end

  // probes keep at least half the bank
  if (bk_probe_valid) begin
    bk_probe_cycles++;
    if (bk_probe_pop) begin
      bk_probe_pops++;
      bk_probe_next = (bk_probe_next + 1) % dkt_l2_pkg::PROBE_DEPTH;
    end
  end

  // scrub sets
  if (bk_scrub_valid && bk_scrub_ready) begin
    bk_scrubs++;
    if (bk_scrub_urgent && bk_scrub_wait > bk_max_scrub_wait) bk_max_scrub_wait = bk_scrub_wait;
    bk_scrub_wait = 0;
    bk_scrub_valid <= 1'b0;
  end else if (bk_scrub_valid && bk_scrub_urgent) begin
    bk_scrub_wait++;
    if (bk_scrub_wait == SCRUB_BOUND + 1) begin
      fail($sformatf("urgent scrub of l2 set %0d waited past %0d cycles", bk_scrub_set, SCRUB_BOUND
           ));
    end
  end else begin
    bk_scrub_wait = 0;
  end
endtask

task automatic bank_reset_stimulus();
  bk_lookup_valid = '0;
  bk_lookup = '0;
  bk_fill_valid = 1'b0;
  bk_fill = '0;
  bk_probe_valid = 1'b0;
  bk_probe_ref = '0;
  bk_ring_valid = '0;
  bk_ring = '0;
  bk_scrub_valid = 1'b0;
  bk_scrub_set = '0;
  bk_look_q.delete();
  bk_fill_q.delete();
  bk_scrub_q.delete();
  bk_run_lookups = 1'b0;
  bk_run_fills = 1'b0;
  bk_run_probes = 1'b0;
  bk_sweep = 1'b0;
  bk_scrub_urgent = 1'b0;
  bk_probe_next = 0;
  bk_kill = '0;
  bk_probe_ctx = '0;
  bk_vs_epoch = '0;
  bk_ctx_epoch = '0;
  bk_max_fill = 0;
  bk_max_scrub_wait = 0;
endtask

// directed helpers, one operation at a time on core 0
task automatic bank_put(bit [VPN_W-1:0] vpn, bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx);
  bk_fill_q.push_back(bank_fill_entry(vpn, vmid, ctx));
  step();
  while (bk_fill_q.size() != 0 || bk_fill_valid || !bk_fill_idle) step();
endtask

task automatic bank_get(bit [VPN_W-1:0] vpn, bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx,
                        output bit hit);
  int limit;
  bk_seen[1] = 1'b0;
  bk_look_q.push_back(bank_lookup_of(1, vpn, vmid, ctx));
  limit = 0;
  while (!bk_seen[1] && limit < 40) begin
    step();
    limit++;
  end
  if (!bk_seen[1]) fail($sformatf("l2 bank lookup of %0h not answered", vpn));
  hit = bk_hit[1];
endtask

task automatic bank_expect(bit [VPN_W-1:0] vpn, bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx,
                           bit hit, string what);
  bit seen;
  bank_get(vpn, vmid, ctx, seen);
  if (seen != hit) fail($sformatf("%s: page %0h hit %0b, expected %0b", what, vpn, seen, hit));
endtask

// tree-PLRU of eight ways: a node bit set sends the victim search to its right child
function automatic int plru_model_victim(bit [6:0] bits);
  int node;
  int way;
  node = 0;
  way  = 0;
  for (int level = 0; level < 3; level++) begin
    way  = 2 * way + int'(bits[node]);
    node = 2 * node + 1 + int'(bits[node]);
  end
  return way;
endfunction

function automatic bit [6:0] plru_model_touch(bit [6:0] bits, int way);
  int node;
  node = 0;
  for (int level = 0; level < 3; level++) begin
    bit right;
    right = ((way >> (2 - level)) & 1) != 0;
    bits[node] = !right;
    node = 2 * node + 1 + int'(right);
  end
  return bits;
endfunction

// eight fills take the free ways in order, hits and writes move the tree, and a ninth
// fill replaces exactly the tree-PLRU victim of its own set
task automatic test_bank_plru();
  int sets[$];
  for (int set = 1; set < BANK_SETS; set++) sets.push_back(set);
  sets.shuffle();
  sets.push_front(0);

  for (int round = 0; round < 24; round++) begin
    int set;
    bit [VPN_W-1:0] page[BANK_WAYS + 1];
    bit [6:0] tree;
    int order[$];
    int victim;

    set  = sets[round];
    tree = '0;
    for (int way = 0; way <= BANK_WAYS; way++) page[way] = bank_page(set, 16 * round + way + 1);
    for (int way = 0; way < BANK_WAYS; way++) begin
      bank_put(page[way], 1, 3);
      tree = plru_model_touch(tree, way);
    end

    for (int way = 0; way < BANK_WAYS; way++) order.push_back(way);
    order.shuffle();
    repeat ($urandom_range(0, 4)) order.push_back($urandom_range(0, BANK_WAYS - 1));
    foreach (order[i]) begin
      bank_expect(page[order[i]], 1, 3, 1'b1, "plru warm-up");
      tree = plru_model_touch(tree, order[i]);
    end

    victim = plru_model_victim(tree);
    bank_put(page[BANK_WAYS], 1, 3);
    for (int way = 0; way <= BANK_WAYS; way++) begin
      bank_expect(page[way], 1, 3, way != victim, $sformatf("set %0d victim way %0d", set, victim));
    end
  end
endtask

// a sweep clears dead ways and keeps live ones
task automatic test_bank_scrub();
  int sets[$];
  bit [VPN_W-1:0] live_page[$];
  bit [VPN_W-1:0] dead_page[$];

  for (int set = 0; set < BANK_SETS; set++) sets.push_back(set);
  sets.shuffle();
  for (int index = 0; index < 48; index++) begin
    bit [VPN_W-1:0] page;
    page = bank_page(sets[index], $urandom_range(1, 1000));
    if (index % 2 == 0) begin
      bank_put(page, 1, 3);
      live_page.push_back(page);
    end else begin
      bank_put(page, 1, 9);
      dead_page.push_back(page);
    end
  end
  foreach (live_page[i]) bank_expect(live_page[i], 1, 3, 1'b1, "before the sweep");
  foreach (dead_page[i]) bank_expect(dead_page[i], 1, 9, 1'b1, "before the sweep");

  // context 9 moves on, and its entries are dead for the sweep
  bk_ctx_epoch[9] = bk_ctx_epoch[9] + 1'b1;
  for (int set = 0; set < BANK_SETS; set++) bk_scrub_q.push_back(set);
  while (bk_scrub_q.size() != 0 || bk_scrub_valid) step();
  run(SCRUB_LATENCY + 1);
  foreach (live_page[i]) bank_expect(live_page[i], 1, 3, 1'b1, "live after the sweep");

  // the old epoch comes back, and nothing of it may still be valid
  bk_ctx_epoch[9] = bk_ctx_epoch[9] - 1'b1;
  foreach (dead_page[i]) bank_expect(dead_page[i], 1, 9, 1'b0, "dead after the sweep");
endtask

// urgent sweeps while eight slices and back-to-back fills keep the bank busy, then with a
// saturating probe stream on top, then the same without urgent
task automatic test_bank_urgent();
  bk_region = VPN_W'({$urandom, $urandom});
  bk_run_lookups = 1'b1;
  bk_run_fills = 1'b1;
  run(200);

  bk_sweep = 1'b1;
  bk_scrub_urgent = 1'b1;
  bk_max_scrub_wait = 0;
  bk_scrubs = 0;
  run(3000);
  if (bk_scrubs < 2 * BANK_SETS) fail($sformatf("only %0d urgent l2 sets taken", bk_scrubs));
  $display("l2 bank urgent under lookups and fills: %0d sets, longest wait %0d", bk_scrubs,
           bk_max_scrub_wait);

  bk_run_probes = 1'b1;
  bk_max_scrub_wait = 0;
  bk_scrubs = 0;
  bk_probe_cycles = 0;
  bk_probe_pops = 0;
  bk_max_fill = 0;
  run(4000);
  if (bk_scrubs < BANK_SETS) fail($sformatf("only %0d urgent l2 sets taken", bk_scrubs));
  if (bk_max_scrub_wait < BANK_AGE) begin
    fail($sformatf(
         "urgent l2 sets waited at most %0d cycles, the probes did not hold them", bk_max_scrub_wait
         ));
  end
  if (2 * bk_probe_pops + 1 < bk_probe_cycles) begin
    fail($sformatf("probes got %0d of %0d bank cycles", bk_probe_pops, bk_probe_cycles));
  end
  $display("l2 bank urgent under lookups, fills and probes: %0d sets, longest wait %0d", bk_scrubs,
           bk_max_scrub_wait);
  $display("l2 bank probes %0d of %0d cycles, longest fill %0d", bk_probe_pops, bk_probe_cycles,
           bk_max_fill);

  bk_scrub_urgent = 1'b0;
  run(3000);
  bk_sweep = 1'b0;
  bk_run_probes = 1'b0;
  bk_run_lookups = 1'b0;
  bk_run_fills = 1'b0;
  run(100);
  $display("l2 bank: %0d fills, %0d lookups, %0d scrubs, longest fill %0d", bk_fills, bk_lookups,
           bk_scrubs, bk_max_fill);
endtask
