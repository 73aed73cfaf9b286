// Model helpers take whole structs and read only part of them.
/* verilator lint_off UNUSEDSIGNAL */

module tb_wc;
  import dkt_pkg::*;

  localparam longint WATCHDOG_CYCLES = 300000;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int G_WAYS = 4;
  localparam int G_SETS = 128;
  localparam int VS_CAPACITY = 64;
  localparam int GW_CAPACITY = 32;
  localparam longint FILL_SETTLE = 24;
  // 16 walkers, 4 sizes each, and at most 13 cycles per read while probes, fills and urgent
  // scrubs keep the ram busy (the age limit, a closed guard cycle, then an aged fill and an
  // aged scrub, each followed by a closed guard cycle)
  localparam longint LOOKUP_BOUND = 16 * 4 * 13 + 64;
  localparam longint PROBE_BOUND = 120;
  localparam longint FILL_BOUND = 150;
  // wait of an urgent scrub set against every other requester of the g-tlb ram
  localparam longint SCRUB_BOUND = 11;
  localparam longint SCRUB_AGE = 8;

  // model records, written from the unit description
  // The g walk cache keys on vmid alone, and its records carry ctx zero.
  typedef struct packed {
    bit [VMID_IDX_W-1:0] vmid;
    bit [CTX_IDX_W-1:0] ctx;
    bit [1:0] level;
    bit [GPPN_W-1:0] tag;
    bit [PPN_W-1:0] ppn;
    bit global_map;
    bit maybe;
  } wc_rec_t;

  typedef struct {
    bit [VMID_IDX_W-1:0] vmid;
    int size;
    bit [GPPN_W-1:0] tag;
    bit [PPN_W-1:0] ppn;
    g_perm_t perm;
    bit [1:0] pbmt;
    longint t_acc;
    longint t_settle;
    longint t_rem;
    longint maybe_since;
  } g_rec_t;

  typedef struct {
    bit valid;
    bit [VMID_IDX_W-1:0] vmid;
    bit [GPPN_W-1:0] gppn;
    longint h;
  } g_pend_t;

  typedef struct {
    longint arrival;
    longint done;
    bit [VMID_ENTRIES-1:0] mask;
    bit [GPPN_W-1:0] gppn;
  } probe_rec_t;

  // walk cache answer allowed by the model: any listed hit, or a miss when miss_ok
  typedef struct {
    bit miss_ok;
    int count;
    int level[8];
    bit [PPN_W-1:0] ppn[8];
    bit global_map[8];
  } wc_legal_t;

  logic clk;
  logic rst_n;

  // dut ports
  logic vs_req_valid;
  logic vs_req_ready;
  vswc_req_t vs_req;
  logic vs_resp_valid;
  vswc_resp_t vs_resp;
  logic vs_fill_valid;
  logic vs_fill_ready;
  vswc_fill_t vs_fill;
  logic g_req_valid;
  logic g_req_ready;
  gtlb_req_t g_req;
  logic g_resp_valid;
  gtlb_resp_t g_resp;
  logic g_fill_valid;
  logic g_fill_ready;
  gtlb_fill_t g_fill;
  logic gw_fill_valid;
  logic gw_fill_ready;
  gwc_fill_t gw_fill;
  logic note_valid;
  g_fill_note_t note;
  ctx_state_t ctx_state;
  ctx_kill_t kill;
  va_probe_t va_probe;
  gpa_probe_t gpa_probe;
  logic probe_ready;
  logic probe_done;
  logic scrub_valid;
  logic scrub_ready;
  logic [6:0] scrub_set;
  logic scrub_urgent;

  dkt_vswc u_vswc (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (vs_req_valid),
    .req_ready_o (vs_req_ready),
    .req_i       (vs_req),
    .resp_valid_o(vs_resp_valid),
    .resp_o      (vs_resp),
    .fill_valid_i(vs_fill_valid),
    .fill_ready_o(vs_fill_ready),
    .fill_i      (vs_fill),
    .ctx_state_i (ctx_state),
    .kill_i      (kill),
    .va_probe_i  (va_probe)
  );

  dkt_gtlb u_gtlb (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .req_valid_i      (g_req_valid),
    .req_ready_o      (g_req_ready),
    .req_i            (g_req),
    .resp_valid_o     (g_resp_valid),
    .resp_o           (g_resp),
    .fill_valid_i     (g_fill_valid),
    .fill_ready_o     (g_fill_ready),
    .fill_i           (g_fill),
    .gwc_fill_valid_i (gw_fill_valid),
    .gwc_fill_ready_o (gw_fill_ready),
    .gwc_fill_i       (gw_fill),
    .fill_note_valid_o(note_valid),
    .fill_note_o      (note),
    .ctx_state_i      (ctx_state),
    .kill_i           (kill),
    .gpa_probe_i      (gpa_probe),
    .probe_ready_o    (probe_ready),
    .probe_done_o     (probe_done),
    .scrub_valid_i    (scrub_valid),
    .scrub_ready_o    (scrub_ready),
    .scrub_set_i      (scrub_set),
    .scrub_urgent_i   (scrub_urgent)
  );

  // clock and watchdog
  longint cycle;
  int errors;
  string test_name;
  int unsigned seed;
  bit debug;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles in test %s", cycle, test_name);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // independent address rules
  function automatic bit [VPN_W-1:0] level_cover(int level);
    return {VPN_W{1'b1}} << (9 * (level + 1));
  endfunction

  function automatic int size_shift(int size);
    case (size)
      0: return 0;
      1: return 4;
      2: return 9;
      default: return 18;
    endcase
  endfunction

  function automatic bit [GPPN_W-1:0] size_cover(int size);
    return {GPPN_W{1'b1}} << size_shift(size);
  endfunction

  function automatic int set_of(bit [GPPN_W-1:0] gppn, int size);
    return int'((gppn >> size_shift(size)) & 38'h7f) ^ (size << 5);
  endfunction

  function automatic bit [PPN_W-1:0] page_in_leaf(bit [PPN_W-1:0] base, int size,
                                                  bit [GPPN_W-1:0] gppn);
    bit [PPN_W-1:0] low;
    low = ~({PPN_W{1'b1}} << size_shift(size));
    return (base & ~low) | (PPN_W'(gppn) & low);
  endfunction

  // context state seen by both units
  bit [EPOCH_W-1:0] vs_epoch[VMID_ENTRIES];
  bit [EPOCH_W-1:0] g_epoch[VMID_ENTRIES];
  bit [EPOCH_W-1:0] cx_epoch[CTX_ENTRIES];
  bit [3:0] g_sizes[VMID_ENTRIES];
  bit [3:0] extra_sizes[VMID_ENTRIES];
  bit g_used[VMID_ENTRIES];
  bit [EPOCH_W-1:0] g_floor[VMID_ENTRIES];
  bit [EPOCH_W-1:0] g_snapshot[VMID_ENTRIES];

  always_comb begin
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      ctx_state.vs_epoch[v] = vs_epoch[v];
      ctx_state.g_epoch[v] = g_epoch[v];
      ctx_state.g_sizes[v] = g_sizes[v] | extra_sizes[v];
      ctx_state.vmid_sizes[v] = '0;
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      ctx_state.ctx_epoch[c] = cx_epoch[c];
      ctx_state.ctx_sizes[c] = '0;
    end
  end

  // model state
  wc_rec_t vs_m[$];
  wc_rec_t gw_m[$];
  g_rec_t g_m[$];
  g_pend_t g_pend[NUM_WALKERS];
  probe_rec_t probes[$];
  bit vs_exp_valid;
  wc_legal_t vs_exp;
  bit [WALKER_W-1:0] vs_exp_walker;
  wc_rec_t gw_view[$];
  int vs_occupied;
  int gw_occupied;
  bit g_fill_doomed;
  longint g_fill_wait;
  longint scrub_wait;
  longint max_scrub_wait;
  int stat_aged_scrubs;
  bit probe_ready_hist[3];

  // statistics
  int stat_vs_lookups;
  int stat_vs_hits;
  int stat_vs_global_hits;
  int stat_vs_fenced_hits;
  int stat_g_lookups;
  int stat_g_hits;
  int stat_table_hits;
  int stat_g_fills;
  int stat_g_dropped;
  int stat_probes;
  int stat_kills;
  int stat_scrubs;
  int stat_wraps;
  int stat_withdrawn;

  // results seen by directed tests
  bit g_seen[NUM_WALKERS];
  gtlb_resp_t g_seen_resp[NUM_WALKERS];
  longint g_seen_cycle[NUM_WALKERS];
  longint g_req_cycle[NUM_WALKERS];
  bit vs_seen;
  vswc_resp_t vs_seen_resp;
  longint last_scrub_take;
  longint last_probe_done;
  longint max_g_latency;
  int g_advances[VMID_ENTRIES];

  // walk cache legality, shared by the vs and g walk caches
  function automatic string legal_text(wc_legal_t legal);
    string text;
    text = legal.miss_ok ? "miss" : "";
    for (int i = 0; i < legal.count; i++) begin
      text = {text, $sformatf(" L%0d:%0h", legal.level[i], legal.ppn[i])};
      if (legal.global_map[i]) text = {text, "g"};
    end
    return text;
  endfunction

  function automatic void legal_add(ref wc_legal_t legal, input int level, bit [PPN_W-1:0] ppn,
                                    bit global_map, bit maybe, ref int required);
    if (legal.count < 8) begin
      legal.level[legal.count] = level;
      legal.ppn[legal.count] = ppn;
      legal.global_map[legal.count] = global_map;
      legal.count++;
    end
    if (!maybe && level < required) required = level;
  endfunction

  function automatic void legal_trim(ref wc_legal_t legal, input int required);
    wc_legal_t kept;
    kept.miss_ok = required == 4;
    kept.count   = 0;
    for (int i = 0; i < legal.count; i++) begin
      if (legal.level[i] <= required) begin
        kept.level[kept.count] = legal.level[i];
        kept.ppn[kept.count] = legal.ppn[i];
        kept.global_map[kept.count] = legal.global_map[i];
        kept.count++;
      end
    end
    legal = kept;
  endfunction

  function automatic bit legal_check(wc_legal_t legal, bit hit, int level, bit [PPN_W-1:0] ppn,
                                     bit global_map);
    if (!hit) return legal.miss_ok && !global_map;
    for (int i = 0; i < legal.count; i++) begin
      if (legal.level[i] == level && legal.ppn[i] == ppn && legal.global_map[i] == global_map) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit covers(wc_rec_t r, bit [GPPN_W-1:0] page);
    return ((r.tag ^ page) & level_cover(int'(r.level))) == '0;
  endfunction

  function automatic wc_legal_t legal_of(ref wc_rec_t records[$], input bit [VMID_IDX_W-1:0] vmid,
                                         bit [CTX_IDX_W-1:0] ctx, bit [GPPN_W-1:0] page);
    wc_legal_t legal;
    int required;
    legal.count = 0;
    required = 4;
    foreach (records[i]) begin
      if (records[i].vmid == vmid && records[i].ctx == ctx && covers(records[i], page)) begin
        legal_add(legal, int'(records[i].level), records[i].ppn, records[i].global_map,
                  records[i].maybe, required);
      end
    end
    legal_trim(legal, required);
    return legal;
  endfunction

  // A fill into a full array may have displaced any entry, so every entry becomes a maybe.
  function automatic void wc_insert(ref wc_rec_t records[$], input wc_rec_t fill, int occupied,
                                    int capacity);
    int found;
    found = -1;
    foreach (records[i]) begin
      if (records[i].vmid == fill.vmid && records[i].ctx == fill.ctx
          && records[i].level == fill.level && records[i].tag == fill.tag) begin
        found = i;
      end
    end
    if (found < 0 || records[found].maybe) begin
      if (occupied - (found < 0 ? 0 : 1) >= capacity) begin
        foreach (records[i]) records[i].maybe = 1'b1;
      end
    end
    if (found >= 0) begin
      records[found].ppn = fill.ppn;
      records[found].global_map = fill.global_map;
      records[found].maybe = 1'b0;
    end else begin
      records.push_back(fill);
    end
  endfunction

  // vs walk cache model
  function automatic wc_rec_t vs_record(vswc_fill_t f);
    wc_rec_t record;
    record = '{
        f.vmid_idx,
        f.ctx_idx,
        f.level,
        f.vpn & level_cover(int'(f.level)),
        f.table_ppn,
        f.global_map,
        1'b0
    };
    return record;
  endfunction

  function automatic bit vs_cleared(wc_rec_t r, ctx_kill_t k, va_probe_t p);
    return k.valid && (k.vmid_mask[r.vmid] || k.ctx_mask[r.ctx])
        || p.valid && (p.vmid_mask[r.vmid] || p.ctx_mask[r.ctx]) && covers(r, p.vpn);
  endfunction

  function automatic wc_legal_t vs_legal(vswc_req_t req, ctx_kill_t k, va_probe_t p);
    wc_rec_t view[$];
    foreach (vs_m[i]) if (!vs_cleared(vs_m[i], k, p)) view.push_back(vs_m[i]);
    return legal_of(view, req.vmid_idx, req.ctx_idx, req.vpn);
  endfunction

  // g walk cache model
  function automatic wc_rec_t gw_record(gwc_fill_t f);
    return '{f.vmid_idx, '0, f.level, f.gppn & level_cover(int'(f.level)), f.table_ppn, 1'b0, 1'b0};
  endfunction

  function automatic bit gw_cleared(wc_rec_t r, ctx_kill_t k, gpa_probe_t p);
    return k.valid && k.g_stage && k.vmid_mask[r.vmid] ||
        p.valid && p.vmid_mask[r.vmid] && covers(r, p.gppn);
  endfunction

  function automatic wc_legal_t gw_legal(bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn);
    return legal_of(gw_view, vmid, '0, gppn);
  endfunction

  // probes pending at a cycle: arrived and their done pulse not yet seen
  function automatic bit probe_covers(bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn,
                                      bit [GPPN_W-1:0] page_cover);
    foreach (probes[i]) begin
      if (probes[i].done == NEVER && probes[i].mask[vmid]
          && ((probes[i].gppn ^ gppn) & page_cover) == '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // g-tlb model
  function automatic bit g_live(g_rec_t r, longint t);
    return r.t_rem > t;
  endfunction

  function automatic void g_insert(gtlb_fill_t f, longint t);
    int found;
    int others;
    int set;
    bit [GPPN_W-1:0] tag;
    tag = f.gppn & size_cover(int'(f.size));
    set = set_of(tag, int'(f.size));
    found = -1;
    others = 0;
    foreach (g_m[i]) begin
      if (g_m[i].t_rem == NEVER && set_of(g_m[i].tag, g_m[i].size) == set) begin
        if (g_m[i].vmid == f.vmid_idx && g_m[i].size == int'(f.size) && g_m[i].tag == tag) begin
          found = i;
        end else begin
          others++;
        end
      end
    end

    // a way may be taken from another key unless this key is surely held
    if ((found < 0 || g_m[found].maybe_since != NEVER) && others >= G_WAYS) begin
      foreach (g_m[i]) begin
        if (g_m[i].t_rem == NEVER && set_of(
                g_m[i].tag, g_m[i].size
            ) == set && g_m[i].maybe_since == NEVER) begin
          g_m[i].maybe_since = t;
        end
      end
    end

    // the old payload stays legal until the new one must have landed
    if (found >= 0) begin
      g_m[found].t_rem = t + FILL_SETTLE;
      if (g_m[found].maybe_since > t) g_m[found].maybe_since = t;
    end

    g_m.push_back('{vmid: f.vmid_idx, size: int'(f.size), tag: tag, ppn: f.ppn, perm: f.perm,
                  pbmt: f.pbmt, t_acc: t, t_settle: t + FILL_SETTLE, t_rem: NEVER,
                  maybe_since: NEVER});
  endfunction

  task automatic g_check_response(gtlb_resp_t resp, longint t);
    g_pend_t pend;
    int required_size;
    bit legal;
    wc_legal_t table_legal;

    pend = g_pend[resp.walker];
    if (!pend.valid) begin
      fail($sformatf("g-tlb response for idle walker %0d", resp.walker));
      return;
    end
    g_pend[resp.walker].valid = 1'b0;
    g_seen[resp.walker] = 1'b1;
    g_seen_resp[resp.walker] = resp;
    g_seen_cycle[resp.walker] = t;
    stat_g_lookups++;
    if (t - pend.h > max_g_latency) max_g_latency = t - pend.h;

    // held while a probe of its vmid is queued
    foreach (probes[i]) begin
      if (probes[i].mask[pend.vmid] && probes[i].arrival < t && probes[i].done >= t) begin
        fail($sformatf(
             "walker %0d answered at %0d inside the probe window %0d..%0d",
             resp.walker,
             t,
             probes[i].arrival,
             probes[i].done
             ));
      end
    end

    // leaf: the first size with an entry that must be there bounds the answer
    required_size = 4;
    foreach (g_m[i]) begin
      if (g_m[i].vmid == pend.vmid && ((g_m[i].tag ^ pend.gppn) & size_cover(
              g_m[i].size
          )) == '0 && g_m[i].t_settle <= pend.h && g_m[i].t_rem > t && g_m[i].maybe_since > t &&
              g_m[i].size < required_size) begin
        required_size = g_m[i].size;
      end
    end

    if (!resp.leaf_hit) begin
      if (required_size != 4) begin
        fail($sformatf(
             "walker %0d vmid %0d gppn %0h missed, size %0d entry required",
             resp.walker,
             pend.vmid,
             pend.gppn,
             required_size
             ));
      end
    end else begin
      stat_g_hits++;
      legal = 1'b0;
      if (int'(resp.size) <= required_size) begin
        foreach (g_m[i]) begin
          if (g_m[i].vmid == pend.vmid && g_m[i].size == int'(resp.size)
              && ((g_m[i].tag ^ pend.gppn) & size_cover(
                  g_m[i].size
              )) == '0 && g_m[i].t_acc < t && g_m[i].t_rem >= t && page_in_leaf(
                  g_m[i].ppn, g_m[i].size, pend.gppn
              ) == resp.ppn && g_m[i].perm == resp.perm && g_m[i].pbmt == resp.pbmt) begin
            legal = 1'b1;
          end
        end
      end
      if (!legal) begin
        fail($sformatf(
             "walker %0d vmid %0d gppn %0h hit size %0d ppn %0h, no such entry",
             resp.walker,
             pend.vmid,
             pend.gppn,
             resp.size,
             resp.ppn
             ));
      end
    end

    // table: the walk cache as the compare stage saw it
    table_legal = gw_legal(pend.vmid, pend.gppn);
    if (resp.table_hit) stat_table_hits++;
    if (!legal_check(
            table_legal, resp.table_hit, int'(resp.table_level), resp.table_ppn, 1'b0
        )) begin
      fail($sformatf(
           "walker %0d table hit %0b L%0d %0h, allowed %s",
           resp.walker,
           resp.table_hit,
           resp.table_level,
           resp.table_ppn,
           legal_text(
               table_legal
           )
           ));
    end
  endtask

  task automatic model_clear();
    vs_m.delete();
    gw_m.delete();
    g_m.delete();
    gw_view.delete();
    probes.delete();
    vs_exp_valid  = 1'b0;
    g_fill_doomed = 1'b0;
    foreach (g_pend[w]) g_pend[w].valid = 1'b0;
  endtask

  // stimulus queues and drivers
  vswc_req_t vs_req_q[$];
  vswc_fill_t vs_fill_q[$];
  gtlb_req_t g_req_q[$];
  gtlb_fill_t g_fill_q[$];
  gwc_fill_t gw_fill_q[$];
  int scrub_q[$];
  ctx_kill_t next_kill = '0;
  va_probe_t next_va_probe = '0;
  gpa_probe_t next_gpa_probe = '0;
  bit [VMID_ENTRIES-1:0] kill_g_advance;
  bit [VMID_ENTRIES-1:0] next_g_advance = '0;
  bit [EPOCH_W-1:0] g_epoch_override[VMID_ENTRIES];
  bit [VMID_ENTRIES-1:0] g_override;
  bit [VMID_ENTRIES-1:0] next_g_override = '0;

  // random traffic knobs, in percent per cycle
  int rate_vs_req;
  int rate_vs_fill;
  int rate_g_req;
  int rate_g_fill;
  int rate_gw_fill;
  int rate_kill;
  int rate_va_probe;
  int rate_gpa_probe;
  int rate_stale;
  int rate_g_kill;
  int rate_withdraw;
  bit scrub_run;
  bit sweep_active;
  int sweep_next;
  longint sweep_last_take;
  int num_vmids;
  int num_ctxs;
  int num_regions;
  bit [VMID_IDX_W-1:0] vmid_pool[8];
  bit [CTX_IDX_W-1:0] ctx_pool[8];
  bit [VPN_W-1:0] region[8];
  bit [VMID_ENTRIES-1:0] probe_vmids_only;
  bit [VMID_ENTRIES-1:0] g_kill_allowed;

  function automatic bit [VMID_IDX_W-1:0] pick_vmid();
    return vmid_pool[$urandom_range(0, num_vmids-1)];
  endfunction

  function automatic bit [CTX_IDX_W-1:0] pick_ctx();
    return ctx_pool[$urandom_range(0, num_ctxs-1)];
  endfunction

  // pages near a few regions, so that entries share tables and sets
  function automatic bit [VPN_W-1:0] pick_page();
    bit [VPN_W-1:0] page;
    int spread;
    page   = region[$urandom_range(0, num_regions-1)];
    spread = $urandom_range(0, 5);
    case (spread)
      0: page ^= VPN_W'($urandom_range(0, 15));
      1: page ^= VPN_W'($urandom_range(0, 511));
      2: page ^= VPN_W'($urandom) & 38'h3ffff;
      3: page ^= VPN_W'($urandom) & 38'h7ffffff;
      4: page ^= VPN_W'({$urandom, $urandom}) & 38'hf_ffff_ffff;
      default: ;
    endcase
    return page;
  endfunction

  function automatic bit [PPN_W-1:0] random_ppn();
    return PPN_W'({$urandom, $urandom});
  endfunction

  function automatic int free_walker();
    int candidates[$];
    for (int w = 0; w < NUM_WALKERS; w++) begin
      bit queued;
      queued = 1'b0;
      foreach (g_req_q[i]) if (g_req_q[i].walker == WALKER_W'(w)) queued = 1'b1;
      if (!g_pend[w].valid && !queued && !(g_req_valid && g_req.walker == WALKER_W'(w))) begin
        candidates.push_back(w);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic vswc_fill_t random_vs_fill();
    vswc_fill_t f;
    f.vmid_idx = pick_vmid();
    f.ctx_idx = pick_ctx();
    f.epoch.vs_epoch = vs_epoch[f.vmid_idx];
    f.epoch.ctx_epoch = cx_epoch[f.ctx_idx];
    if ($urandom_range(0, 99) < rate_stale) begin
      if ($urandom_range(0, 1) != 0) f.epoch.vs_epoch -= 1;
      else f.epoch.ctx_epoch -= 1;
    end
    f.vpn = pick_page();
    f.level = 2'($urandom_range(0, 3));
    f.table_ppn = random_ppn();
    // taken from the table bits so that the draws of every seed stay as they were
    f.global_map = f.table_ppn[PPN_W-1] ^ f.table_ppn[0];
    return f;
  endfunction

  function automatic gtlb_fill_t random_g_fill();
    gtlb_fill_t f;
    f.vmid_idx = pick_vmid();
    f.g_epoch = g_epoch[f.vmid_idx] - EPOCH_W'($urandom_range(0, 99) < rate_stale);
    f.gppn = pick_page();
    f.size = page_size_e'($urandom_range(0, 3));
    f.ppn = random_ppn();
    f.perm = g_perm_t'($urandom_range(0, 15));
    f.pbmt = 2'($urandom_range(0, 3));
    return f;
  endfunction

  function automatic gwc_fill_t random_gw_fill();
    gwc_fill_t f;
    f.vmid_idx = pick_vmid();
    f.g_epoch = g_epoch[f.vmid_idx] - EPOCH_W'($urandom_range(0, 99) < rate_stale);
    f.gppn = pick_page();
    f.level = 2'($urandom_range(0, 3));
    f.table_ppn = random_ppn();
    return f;
  endfunction

  function automatic ctx_kill_t random_kill();
    ctx_kill_t k;
    k = '0;
    k.valid = 1'b1;
    k.g_stage = $urandom_range(0, 99) < rate_g_kill;
    if ($urandom_range(0, 1) != 0) k.vmid_mask[pick_vmid()] = 1'b1;
    else k.ctx_mask[pick_ctx()] = 1'b1;
    if ($urandom_range(0, 9) == 0) k.vmid_mask[pick_vmid()] = 1'b1;
    if (k.g_stage) begin
      k.vmid_mask &= g_kill_allowed;
      if (k.vmid_mask == '0) k.g_stage = 1'b0;
    end
    return k;
  endfunction

  function automatic va_probe_t random_va_probe();
    va_probe_t p;
    p = '0;
    p.valid = 1'b1;
    p.vpn = pick_page();
    if ($urandom_range(0, 1) != 0) p.vmid_mask[pick_vmid()] = 1'b1;
    else p.ctx_mask[pick_ctx()] = 1'b1;
    p.with_global = $urandom_range(0, 1) != 0;
    return p;
  endfunction

  function automatic gpa_probe_t random_gpa_probe();
    gpa_probe_t p;
    p = '0;
    p.valid = 1'b1;
    p.gppn = pick_page();
    p.vmid_mask[pick_vmid()] = 1'b1;
    if ($urandom_range(0, 7) == 0) p.vmid_mask[pick_vmid()] = 1'b1;
    if (probe_vmids_only != '0) p.vmid_mask = probe_vmids_only;
    return p;
  endfunction

  // a g advance may not land on the floor the scrubber has not yet raised
  always_comb begin
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      g_kill_allowed[v] = g_epoch[v] + EPOCH_W'(2) != g_floor[v]
                       && g_epoch[v] + EPOCH_W'(1) != g_floor[v];
    end
  end

  task automatic drive();
    int walker;

    // pulses last one cycle
    kill = next_kill;
    va_probe = next_va_probe;
    kill_g_advance = next_g_advance;
    g_override = next_g_override;
    next_kill = '0;
    next_va_probe = '0;
    next_g_advance = '0;
    next_g_override = '0;
    if (next_gpa_probe.valid && !probe_ready_hist[1]) begin
      fail("test sent a gpa probe without probe_ready two cycles earlier");
    end
    gpa_probe = next_gpa_probe;
    next_gpa_probe = '0;

    // random traffic, none in reset
    if (rst_n) begin
      if (rate_kill != 0 && !kill.valid && $urandom_range(0, 999) < rate_kill) kill = random_kill();
      if (rate_va_probe != 0 && !va_probe.valid && $urandom_range(0, 999) < rate_va_probe) begin
        va_probe = random_va_probe();
      end
      if (rate_gpa_probe != 0 && !gpa_probe.valid && probe_ready_hist[1] && $urandom_range(
              0, 999
          ) < rate_gpa_probe) begin
        gpa_probe = random_gpa_probe();
      end
      if (vs_req_q.size() == 0 && $urandom_range(0, 99) < rate_vs_req) begin
        vs_req_q.push_back('{walker: WALKER_W'($urandom_range(0, NUM_WALKERS - 1)),
                           vmid_idx: pick_vmid(), ctx_idx: pick_ctx(), vpn: pick_page()});
      end
      if (vs_fill_q.size() == 0 && $urandom_range(0, 99) < rate_vs_fill) begin
        vs_fill_q.push_back(random_vs_fill());
      end
      if (g_req_q.size() == 0 && $urandom_range(0, 99) < rate_g_req) begin
        walker = free_walker();
        if (walker >= 0) begin
          g_req_q.push_back('{walker: WALKER_W'(walker), vmid_idx: pick_vmid(), gppn: pick_page()
                            });
        end
      end
      if (g_fill_q.size() == 0 && !g_fill_valid && $urandom_range(0, 99) < rate_g_fill) begin
        g_fill_q.push_back(random_g_fill());
      end
      if (gw_fill_q.size() == 0 && $urandom_range(0, 99) < rate_gw_fill) begin
        gw_fill_q.push_back(random_gw_fill());
      end
    end
    if (scrub_run && !sweep_active && scrub_q.size() == 0) begin
      sweep_active = 1'b1;
      for (int v = 0; v < VMID_ENTRIES; v++) g_snapshot[v] = g_epoch[v];
      for (int s = 0; s < G_SETS; s++) scrub_q.push_back(s);
    end

    // a handshake that is still waiting keeps its payload
    if (!vs_req_valid && vs_req_q.size() != 0) begin
      vs_req_valid = 1'b1;
      vs_req = vs_req_q.pop_front();
    end
    if (!vs_fill_valid && vs_fill_q.size() != 0) begin
      vs_fill_valid = 1'b1;
      vs_fill = vs_fill_q.pop_front();
    end
    if (!g_req_valid && g_req_q.size() != 0) begin
      g_req_valid = 1'b1;
      g_req = g_req_q.pop_front();
    end
    if (!g_fill_valid && g_fill_q.size() != 0) begin
      g_fill_valid = 1'b1;
      g_fill = g_fill_q.pop_front();
    end else if (g_fill_valid && !g_fill_ready && $urandom_range(0, 99) < rate_withdraw) begin
      // a poisoned walk takes back the fill it was offering
      g_fill_valid = 1'b0;
      stat_withdrawn++;
    end
    if (!gw_fill_valid && gw_fill_q.size() != 0) begin
      gw_fill_valid = 1'b1;
      gw_fill = gw_fill_q.pop_front();
    end
    if (!scrub_valid && scrub_q.size() != 0) begin
      scrub_valid = 1'b1;
      scrub_set   = 7'(scrub_q.pop_front());
    end
  endtask

  // monitor and model, sampling the cycle that ends at this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (vs_req_ready || vs_fill_ready || g_req_ready || g_fill_ready || gw_fill_ready
          || scrub_ready || probe_ready) begin
        fail("a ready is high in reset");
      end
      if (vs_resp_valid || g_resp_valid || probe_done || note_valid) begin
        fail("a valid output is high in reset");
      end
      reset_context();
    end else begin
      monitor();
    end
    cycle <= cycle + 1;
  end

  // the context tables come out of reset with every epoch at zero
  task automatic reset_context();
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      vs_epoch[v] <= '0;
      g_epoch[v]  <= '0;
      g_sizes[v]  <= '0;
      g_used[v] = 1'b0;
      g_floor[v] = '0;
      g_snapshot[v] = '0;
    end
    for (int c = 0; c < CTX_ENTRIES; c++) cx_epoch[c] <= '0;
  endtask

  task automatic monitor();
    longint t;
    bit vs_take;
    bit vs_fill_take;
    bit g_take;
    bit g_fill_take;
    bit gw_take;
    bit scrub_take;
    bit [VMID_ENTRIES-1:0] note_hit;
    bit [VMID_ENTRIES-1:0] advance;

    t = cycle;

    // a g kill advances every epoch that a fill has used, like the context tables
    note_hit = '0;
    if (note_valid && note.g_epoch == g_epoch[note.vmid_idx]) note_hit[note.vmid_idx] = 1'b1;
    advance = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      advance[v] = kill.valid && kill.g_stage && kill.vmid_mask[v]
                && (g_used[v] || note_hit[v] || kill_g_advance[v]);
    end

    vs_take = vs_req_valid && vs_req_ready;
    vs_fill_take = vs_fill_valid && vs_fill_ready;
    g_take = g_req_valid && g_req_ready;
    g_fill_take = g_fill_valid && g_fill_ready;
    gw_take = gw_fill_valid && gw_fill_ready;
    scrub_take = scrub_valid && scrub_ready;

    probe_ready_hist[2] = probe_ready_hist[1];
    probe_ready_hist[1] = probe_ready_hist[0];
    probe_ready_hist[0] = probe_ready;

    // vs walk cache answers one cycle after the handshake
    if (vs_resp_valid != vs_exp_valid) begin
      fail($sformatf("vs response valid %0b, expected %0b", vs_resp_valid, vs_exp_valid));
    end else if (vs_resp_valid) begin
      stat_vs_lookups++;
      if (vs_resp.hit) stat_vs_hits++;
      if (vs_resp.hit && vs_resp.global_map) stat_vs_global_hits++;
      vs_seen = 1'b1;
      vs_seen_resp = vs_resp;
      if (vs_resp.walker != vs_exp_walker) fail("vs response walker");
      if (!legal_check(
              vs_exp, vs_resp.hit, int'(vs_resp.level), vs_resp.table_ppn, vs_resp.global_map
          )) begin
        fail($sformatf(
             "vs response hit %0b L%0d %0h global %0b, allowed %s",
             vs_resp.hit,
             vs_resp.level,
             vs_resp.table_ppn,
             vs_resp.global_map,
             legal_text(
                 vs_exp
             )
             ));
      end
    end
    vs_exp_valid = vs_take;
    if (vs_take) begin
      vs_exp = vs_legal(vs_req, kill, va_probe);
      vs_exp_walker = vs_req.walker;
      if ((kill.valid || va_probe.valid) && vs_exp.count == 0 && vs_legal(
              vs_req, '0, '0
          ).count != 0) begin
        stat_vs_fenced_hits++;
      end
    end

    // g-tlb answers
    if (g_resp_valid) g_check_response(g_resp, t);
    foreach (g_pend[w]) begin
      if (g_pend[w].valid && t - g_pend[w].h > LOOKUP_BOUND) begin
        fail($sformatf("walker %0d not answered within %0d cycles", w, LOOKUP_BOUND));
        g_pend[w].valid = 1'b0;
      end
    end

    // probe completion, in arrival order
    if (probe_done) begin
      int oldest;
      oldest = -1;
      foreach (probes[i]) if (oldest < 0 && probes[i].done == NEVER) oldest = i;
      if (oldest < 0) begin
        fail("probe_done without a probe");
      end else begin
        probes[oldest].done = t;
        last_probe_done = t;
        if (t - probes[oldest].arrival > PROBE_BOUND) fail("probe took too long");
      end
    end
    foreach (probes[i]) begin
      if (probes[i].done == NEVER && t - probes[i].arrival == PROBE_BOUND + 1) begin
        fail("probe not done");
      end
    end

    // fill notes follow g-tlb fill handshakes in the same cycle
    if (note_valid != g_fill_take) begin
      fail("fill note does not match the fill handshake");
    end else if (note_valid && (note.vmid_idx != g_fill.vmid_idx || note.size != g_fill.size
                                || note.g_epoch != g_fill.g_epoch)) begin
      fail("fill note fields");
    end

    // gpa probe arrival
    if (gpa_probe.valid) begin
      stat_probes++;
      probes.push_back('{arrival: t, done: NEVER, mask: gpa_probe.vmid_mask,
                       gppn: gpa_probe.gppn});
    end

    // vs walk cache: clears, then the fill
    if (kill.valid) stat_kills++;

    // the array places a fill among the entries valid before this cycle's clears
    vs_occupied = vs_m.size();
    for (int i = vs_m.size() - 1; i >= 0; i--) begin
      if (vs_cleared(vs_m[i], kill, va_probe)) vs_m.delete(i);
    end
    if (vs_fill_take) begin
      wc_rec_t record;
      bit current;
      record = vs_record(vs_fill);
      current = vs_fill.epoch.vs_epoch == vs_epoch[vs_fill.vmid_idx]
          && vs_fill.epoch.ctx_epoch == cx_epoch[vs_fill.ctx_idx];
      if (current && !vs_cleared(record, kill, va_probe)) begin
        wc_insert(vs_m, record, vs_occupied, VS_CAPACITY);
      end
    end

    // g walk cache: the view of this cycle answers the compare of this cycle
    gw_view.delete();
    gw_occupied = gw_m.size();
    foreach (gw_m[i]) if (!gw_cleared(gw_m[i], kill, gpa_probe)) gw_view.push_back(gw_m[i]);
    for (int i = gw_m.size() - 1; i >= 0; i--) begin
      if (gw_cleared(gw_m[i], kill, gpa_probe)) gw_m.delete(i);
    end
    if (gw_take) begin
      wc_rec_t record;
      bit live;
      record = gw_record(gw_fill);
      live   = gw_fill.g_epoch == g_epoch[gw_fill.vmid_idx] && !gw_cleared(record, kill, gpa_probe);
      if (live && !probe_covers(record.vmid, record.tag, level_cover(int'(record.level)))) begin
        wc_insert(gw_m, record, gw_occupied, GW_CAPACITY);
      end
    end

    // g-tlb leaves: kills and probes end every entry they page_cover, fills in flight included
    foreach (g_m[i]) begin
      if (g_m[i].t_rem > t) begin
        if (kill.valid && kill.g_stage && kill.vmid_mask[g_m[i].vmid]
            && (advance[g_m[i].vmid] || g_m[i].t_settle > t)) begin
          g_m[i].t_rem = t;
        end
        if (gpa_probe.valid && gpa_probe.vmid_mask[g_m[i].vmid]
            && ((g_m[i].tag ^ gpa_probe.gppn) & size_cover(
                g_m[i].size
            )) == '0) begin
          g_m[i].t_rem = t;
        end
      end
    end

    if (g_fill_take) begin
      bit dropped;
      dropped = g_fill_doomed || g_fill.g_epoch != g_epoch[g_fill.vmid_idx]
             || kill.valid && kill.g_stage && kill.vmid_mask[g_fill.vmid_idx]
             || probe_covers(g_fill.vmid_idx, g_fill.gppn, size_cover(int'(g_fill.size)));
      if (dropped) begin
        stat_g_dropped++;
      end else begin
        stat_g_fills++;
        g_insert(g_fill, t);
      end
      g_fill_wait = 0;
    end else if (g_fill_valid) begin
      g_fill_wait++;
      if (g_fill_wait == FILL_BOUND) fail("g-tlb fill not taken");
    end
    // a fill that waits at the port while a covering probe is pending is dropped later
    g_fill_doomed = g_fill_valid && !g_fill_take
                 && (g_fill_doomed || kill.valid && kill.g_stage && kill.vmid_mask[g_fill.vmid_idx]
                     || probe_covers(g_fill.vmid_idx, g_fill.gppn, size_cover(int'(g_fill.size))));

    if (debug) begin
      if (g_take)
        $display("%0d: lookup w%0d vmid %0d gppn %0h", t, g_req.walker, g_req.vmid_idx, g_req.gppn);
      if (g_resp_valid)
        $display(
            "%0d: resp w%0d leaf %0b size %0d ppn %0h table %0b L%0d",
            t,
            g_resp.walker,
            g_resp.leaf_hit,
            g_resp.size,
            g_resp.ppn,
            g_resp.table_hit,
            g_resp.table_level
        );
      if (g_fill_take)
        $display(
            "%0d: fill vmid %0d e%0d gppn %0h size %0d ppn %0h (epoch %0d)",
            t,
            g_fill.vmid_idx,
            g_fill.g_epoch,
            g_fill.gppn,
            g_fill.size,
            g_fill.ppn,
            g_epoch[g_fill.vmid_idx]
        );
      if (kill.valid)
        $display("%0d: kill g %0b vmids %0h advance %0h", t, kill.g_stage, kill.vmid_mask, advance);
      if (gpa_probe.valid)
        $display("%0d: gpa probe vmids %0h gppn %0h", t, gpa_probe.vmid_mask, gpa_probe.gppn);
      if (probe_done) $display("%0d: probe done", t);
    end

    if (g_take) begin
      if (g_pend[g_req.walker].valid) fail("test reused a busy walker");
      g_pend[g_req.walker] = '{valid: 1'b1, vmid: g_req.vmid_idx, gppn: g_req.gppn, h: t};
      g_seen[g_req.walker] = 1'b0;
      g_req_cycle[g_req.walker] = t;
    end

    // scrubber sweep and floors
    if (scrub_take) begin
      stat_scrubs++;
      last_scrub_take = t;
      sweep_last_take = t;
      if (scrub_valid && scrub_urgent) begin
        if (scrub_wait > max_scrub_wait) max_scrub_wait = scrub_wait;
        if (scrub_wait >= SCRUB_AGE) stat_aged_scrubs++;
      end
      scrub_wait = 0;
    end else if (scrub_valid && scrub_urgent) begin
      scrub_wait++;
      if (scrub_wait == SCRUB_BOUND + 1) begin
        fail($sformatf("urgent scrub of set %0d waited past %0d cycles", scrub_set, SCRUB_BOUND));
      end
    end else begin
      scrub_wait = 0;
    end
    if (sweep_active && scrub_q.size() == 0 && !scrub_valid && !scrub_take
        && t >= sweep_last_take + longint'(SCRUB_LATENCY)) begin
      sweep_active = 1'b0;
      for (int v = 0; v < VMID_ENTRIES; v++) g_floor[v] = g_snapshot[v];
    end

    // epochs, used bits and size bits move at this edge
    if (kill.valid) begin
      for (int v = 0; v < VMID_ENTRIES; v++) begin
        if (kill.vmid_mask[v] && $urandom_range(0, 1) != 0) vs_epoch[v] <= vs_epoch[v] + 1'b1;
      end
      for (int c = 0; c < CTX_ENTRIES; c++) begin
        if (kill.ctx_mask[c] && $urandom_range(0, 1) != 0) cx_epoch[c] <= cx_epoch[c] + 1'b1;
      end
    end
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (advance[v]) begin
        g_epoch[v] <= g_override[v] ? g_epoch_override[v] : g_epoch[v] + 1'b1;
        if (g_override[v]) stat_wraps++;
        g_advances[v]++;
        g_used[v] = 1'b0;
        g_sizes[v] <= '0;
      end else if (note_hit[v]) begin
        g_used[v] = 1'b1;
        g_sizes[v] <= g_sizes[v] | (4'b1 << (int'(note.size) & 3));
      end
    end

    // a leaf that saw no advance must not have been noted, or the test broke the contract
    foreach (g_m[i]) begin
      if (g_m[i].t_rem > t && kill.valid && kill.g_stage && kill.vmid_mask[g_m[i].vmid]
          && !advance[g_m[i].vmid] && g_m[i].t_settle <= t) begin
        fail("model leaf survived a g-stage kill without an advance");
      end
    end

    // history that no answer can reach any more
    for (int i = g_m.size() - 1; i >= 0; i--) begin
      if (g_m[i].t_rem + LOOKUP_BOUND < t) g_m.delete(i);
    end
    for (int i = probes.size() - 1; i >= 0; i--) begin
      if (probes[i].done != NEVER && probes[i].done + 2 < t) probes.delete(i);
    end

    // retire handshakes
    if (vs_take) vs_req_valid <= 1'b0;
    if (vs_fill_take) vs_fill_valid <= 1'b0;
    if (g_take) g_req_valid <= 1'b0;
    if (g_fill_take) g_fill_valid <= 1'b0;
    if (gw_take) gw_fill_valid <= 1'b0;
    if (scrub_take) scrub_valid <= 1'b0;
  endtask

  // inputs change at the falling edge, and a step returns after the monitor has seen the
  // rising edge, so cycle names the cycle of the next drive
  always @(negedge clk) drive();

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (waited < limit && (vs_req_q.size() != 0 || vs_fill_q.size() != 0 || g_req_q.size() != 0
           || g_fill_q.size() != 0 || gw_fill_q.size() != 0 || vs_req_valid || vs_fill_valid
           || g_req_valid || g_fill_valid || gw_fill_valid || g_pending() != 0
           || probes_open() != 0)) begin
      step();
      waited++;
    end
    if (waited == limit) fail("traffic did not drain");
  endtask

  function automatic int g_pending();
    int count;
    count = 0;
    foreach (g_pend[w]) count += int'(g_pend[w].valid);
    return count;
  endfunction

  function automatic int probes_open();
    int count;
    count = 0;
    foreach (probes[i]) count += int'(probes[i].done == NEVER);
    return count;
  endfunction

  task automatic quiet();
    rate_vs_req = 0;
    rate_vs_fill = 0;
    rate_g_req = 0;
    rate_g_fill = 0;
    rate_gw_fill = 0;
    rate_kill = 0;
    rate_va_probe = 0;
    rate_gpa_probe = 0;
    rate_stale = 0;
    rate_g_kill = 30;
    rate_withdraw = 0;
  endtask

  task automatic apply_reset(int cycles);
    enter_reset(cycles);
    leave_reset();
  endtask

  // requests queued while reset is held are valid in the first cycle after it
  task automatic enter_reset(int cycles);
    rst_n = 1'b0;
    vs_req_valid = 1'b0;
    vs_fill_valid = 1'b0;
    g_req_valid = 1'b0;
    g_fill_valid = 1'b0;
    gw_fill_valid = 1'b0;
    scrub_valid = 1'b0;
    vs_req_q.delete();
    vs_fill_q.delete();
    g_req_q.delete();
    g_fill_q.delete();
    gw_fill_q.delete();
    scrub_q.delete();
    kill = '0;
    va_probe = '0;
    gpa_probe = '0;
    next_kill = '0;
    next_va_probe = '0;
    next_gpa_probe = '0;
    next_g_advance = '0;
    next_g_override = '0;
    sweep_active = 1'b0;
    scrub_wait = 0;
    probe_ready_hist = '{default: 1'b0};
    model_clear();
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic leave_reset();
    @(negedge clk);
    rst_n = 1'b1;
    step();
  endtask

  // directed helpers
  task automatic wait_vs(output vswc_resp_t resp);
    int limit;
    limit   = 0;
    vs_seen = 1'b0;
    while (!vs_seen && limit < 20) begin
      step();
      limit++;
    end
    if (!vs_seen) fail("vs lookup not answered");
    resp = vs_seen_resp;
  endtask

  task automatic vs_expect(bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx, bit [VPN_W-1:0] vpn,
                           bit hit, int level, bit [PPN_W-1:0] ppn, bit global_map = 1'b0);
    vswc_resp_t resp;
    vs_req_q.push_back('{walker: 4'd3, vmid_idx: vmid, ctx_idx: ctx, vpn: vpn});
    wait_vs(resp);
    if (resp.hit != hit || resp.global_map != (hit && global_map)
        || hit && (int'(resp.level) != level || resp.table_ppn != ppn)) begin
      fail($sformatf(
           "vs lookup %0h: hit %0b L%0d %0h global %0b, expected hit %0b L%0d %0h global %0b",
           vpn,
           resp.hit,
           resp.level,
           resp.table_ppn,
           resp.global_map,
           hit,
           level,
           ppn,
           hit && global_map
           ));
    end
  endtask

  task automatic vs_put(bit [VMID_IDX_W-1:0] vmid, bit [CTX_IDX_W-1:0] ctx, bit [VPN_W-1:0] vpn,
                        int level, bit [PPN_W-1:0] ppn, bit global_map = 1'b0);
    vs_fill_q.push_back('{vmid_idx: vmid, ctx_idx: ctx,
                        epoch: '{vs_epoch: vs_epoch[vmid], ctx_epoch: cx_epoch[ctx]}, vpn: vpn,
                        level: 2'(level), table_ppn: ppn, global_map: global_map});
    run(2);
  endtask

  task automatic g_lookup(int walker, bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn,
                          output gtlb_resp_t resp, output longint latency);
    int limit;
    g_seen[walker] = 1'b0;
    g_req_q.push_back('{walker: WALKER_W'(walker), vmid_idx: vmid, gppn: gppn});
    limit = 0;
    step();
    while (!(g_seen[walker] && !g_pend[walker].valid) && limit < int'(LOOKUP_BOUND)) begin
      step();
      limit++;
    end
    resp = g_seen_resp[walker];
    latency = g_seen_cycle[walker] - g_req_cycle[walker];
  endtask

  task automatic g_expect(bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn, bit hit, int size,
                          bit [PPN_W-1:0] ppn, longint latency);
    gtlb_resp_t resp;
    longint seen;
    g_lookup(5, vmid, gppn, resp, seen);
    if (resp.leaf_hit != hit || hit && (int'(resp.size) != size || resp.ppn != ppn)) begin
      fail($sformatf(
           "g lookup %0h: hit %0b size %0d ppn %0h, expected %0b %0d %0h",
           gppn,
           resp.leaf_hit,
           resp.size,
           resp.ppn,
           hit,
           size,
           ppn
           ));
    end
    if (latency != 0 && seen != latency) begin
      fail($sformatf("g lookup %0h answered after %0d cycles, expected %0d", gppn, seen, latency));
    end
  endtask

  task automatic g_put(bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn, int size,
                       bit [PPN_W-1:0] ppn);
    g_fill_q.push_back('{vmid_idx: vmid, g_epoch: g_epoch[vmid], gppn: gppn,
                       size: page_size_e'(size), ppn: ppn, perm: g_perm_t'(4'b1011),
                       pbmt: 2'(size)});
    while (g_fill_q.size() != 0 || g_fill_valid) step();
    run(int'(FILL_SETTLE));
  endtask

  task automatic gw_put(bit [VMID_IDX_W-1:0] vmid, bit [GPPN_W-1:0] gppn, int level,
                        bit [PPN_W-1:0] ppn);
    gw_fill_q.push_back('{vmid_idx: vmid, g_epoch: g_epoch[vmid], gppn: gppn, level: 2'(level),
                        table_ppn: ppn});
    run(2);
  endtask

  task automatic send_gpa_probe(bit [VMID_ENTRIES-1:0] mask, bit [GPPN_W-1:0] gppn);
    while (!probe_ready_hist[0]) step();
    step();
    next_gpa_probe = '{valid: 1'b1, gppn: gppn, vmid_mask: mask};
  endtask

  task automatic g_kill(bit [VMID_IDX_W-1:0] vmid, bit advance);
    next_kill = '0;
    next_kill.valid = 1'b1;
    next_kill.g_stage = 1'b1;
    next_kill.vmid_mask[vmid] = 1'b1;
    next_g_advance[vmid] = advance;
    step();
  endtask

  `include "tb_wc_tests.svh"
  `include "tb_wc_bank.svh"

  // l2 bank driven alone
  dkt_l2_bank u_bank (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .lookup_valid_i      (bk_lookup_valid),
    .lookup_i            (bk_lookup),
    .lookup_grant_o      (bk_lookup_grant),
    .result_valid_o      (bk_result_valid),
    .result_o            (bk_result),
    .fill_valid_i        (bk_fill_valid),
    .fill_i              (bk_fill),
    .fill_idle_o         (bk_fill_idle),
    .probe_valid_i       (bk_probe_valid),
    .probe_ref_i         (bk_probe_ref),
    .probe_pop_o         (bk_probe_pop),
    .probe_finish_o      (bk_probe_finish),
    .probe_finish_index_o(bk_probe_finish_index),
    .ring_valid_i        (bk_ring_valid),
    .ring_i              (bk_ring),
    .vs_epoch_i          (bk_vs_epoch),
    .ctx_epoch_i         (bk_ctx_epoch),
    .kill_i              (bk_kill),
    .probe_ctx_i         (bk_probe_ctx),
    .scrub_valid_i       (bk_scrub_valid),
    .scrub_ready_o       (bk_scrub_ready),
    .scrub_set_i         (bk_scrub_set),
    .scrub_urgent_i      (bk_scrub_urgent)
  );

  always @(negedge clk) bank_drive();

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reset_monitor();
    end else begin
      bank_monitor();
    end
  end

  initial begin
    bank_reset_stimulus();
    tb_unit_pkg::read_test_args("vswc_levels", test_name, seed);
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    scrub_urgent = 1'b0;
    scrub_run = 1'b0;
    probe_vmids_only = '0;
    foreach (extra_sizes[v]) extra_sizes[v] = '0;
    num_vmids = 4;
    num_ctxs = 4;
    num_regions = 3;
    vmid_pool = '{1, 2, 33, 63, 7, 40, 12, 0};
    ctx_pool = '{3, 64, 127, 9, 0, 70, 5, 100};
    foreach (region[i]) region[i] = VPN_W'({$urandom, $urandom});
    quiet();
    bk_region = region[0];

    // a falling edge on rst_n, so the asynchronous resets fire
    rst_n = 1'b1;
    #1;
    apply_reset(3);

    case (test_name)
      "vswc_levels": test_vswc_levels();
      "vswc_fence": test_vswc_fence();
      "vswc_global": test_vswc_global();
      "gtlb_sizes": test_gtlb_sizes();
      "gtlb_replace": test_gtlb_replace();
      "gtlb_epoch": test_gtlb_epoch();
      "gwc": test_gwc();
      "probe_hold": test_probe_hold();
      "probe_race": test_probe_race();
      "scrub": test_scrub();
      "starve": test_starve();
      "epoch_wrap": test_epoch_wrap();
      "urgent_bound": test_urgent_bound();
      "bank_plru": test_bank_plru();
      "bank_scrub": test_bank_scrub();
      "bank_urgent": test_bank_urgent();
      "random": test_random();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    quiet();
    drain(2000);
    run(10);

    $display("stats: vs %0d lookups %0d hits, g %0d lookups %0d leaf hits %0d table hits",
             stat_vs_lookups, stat_vs_hits, stat_g_lookups, stat_g_hits, stat_table_hits);
    $display("stats: %0d g fills %0d dropped %0d withdrawn, %0d kills, %0d probes, %0d scrubs",
             stat_g_fills, stat_g_dropped, stat_withdrawn, stat_kills, stat_probes, stat_scrubs);
    $display("stats: %0d wraps", stat_wraps);
    tb_unit_pkg::finish_test(errors);
  end

endmodule
