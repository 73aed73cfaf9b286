// Model helpers take int indices and whole keys and read only part of them.
/* verilator lint_off UNUSEDSIGNAL */

module tb_ctx;
  import dkt_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint RESOLVE_BOUND = 4000;
  localparam longint RESOLVE_LATENCY = 3;
  localparam longint VMID_EVICT_LATENCY = 3;
  localparam longint CTX_EVICT_LATENCY = 2;
  localparam longint EVICT_STALL_MAX = 2;
  localparam longint SWEEP_LATENCY = longint'(SCRUB_LATENCY);
  localparam int NUM_REF = NUM_CUR_REFS + NUM_SLOTS + PENDING_DEPTH + NUM_WALKERS;
  localparam int L2_SET_W = $clog2(L2_SETS);
  localparam int GTLB_SET_W = $clog2(GTLB_SETS);

  // model types, written from the interface description
  typedef struct packed {
    logic virt;
    logic vs_bare;
    logic [3:0] g_mode;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0] g_ppn;
  } vm_key_t;

  typedef struct packed {
    logic [3:0] vs_mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0] vs_ppn;
  } as_key_t;

  typedef struct {
    logic [EPOCH_W-1:0] epoch;
    logic used;
    logic [EPOCH_W-1:0] floor;
    logic [EPOCH_W-1:0] snapshot;
  } epoch_reg_t;

  typedef struct {
    int slice;
    ctx_key_t key;
    longint accepted;
    int evicted_vmid;
    int evicted_ctx;
  } resolve_t;

  typedef struct {
    logic valid;
    fence_cmd_t cmd;
    logic [VMID_ENTRIES-1:0] vmid_match;
    logic [CTX_ENTRIES-1:0] ctx_match;
  } pending_fence_t;

  typedef enum int {
    SLICE_IDLE,
    SLICE_REQUEST,
    SLICE_WAIT
  } slice_state_e;

  typedef enum int {
    READY_RANDOM,
    READY_LOW,
    READY_HIGH
  } ready_mode_e;

  logic clk;
  logic rst_n;

  // dut ports
  logic [NUM_CORES-1:0] resolve_valid;
  logic [NUM_CORES-1:0] resolve_ready;
  ctx_key_t [NUM_CORES-1:0] resolve_key;
  logic [NUM_CORES-1:0] resolve_done;
  ctx_bind_t resolve_bind;
  ctx_state_t ctx_state;
  ctx_ref_t [NUM_CUR_REFS-1:0] cur_ref;
  ctx_ref_t [NUM_SLOTS-1:0] slot_ref;
  ctx_ref_t [PENDING_DEPTH-1:0] pending_ref;
  ctx_ref_t [NUM_WALKERS-1:0] walker_ref;
  logic [CTX_IDX_W-1:0] read_ctx_idx;
  ctx_key_t read_key;
  logic l2_note_valid;
  l2_fill_note_t l2_note;
  logic g_note_valid;
  g_fill_note_t g_note;
  logic split_valid;
  split_note_t split;
  logic fence_valid;
  fence_cmd_t fence;
  logic fence_status_valid;
  logic fence_blocked;
  logic evict_pending;
  ctx_kill_t [KILL_COPIES-1:0] kill_copies;
  va_probe_t [KILL_COPIES-1:0] probe_copies;
  ctx_kill_t kill;
  va_probe_t va_probe;
  gpa_probe_t gpa_probe;
  logic ctx_urgent;
  logic sweep_start;
  logic sweep_done;
  logic [L2_BANKS-1:0] l2_scrub_valid;
  logic [L2_BANKS-1:0] l2_scrub_ready;
  logic [L2_BANKS-1:0][L2_SET_W-1:0] l2_scrub_set;
  logic gtlb_scrub_valid;
  logic gtlb_scrub_ready;
  logic [GTLB_SET_W-1:0] gtlb_scrub_set;
  logic scrub_urgent;

  assign kill = kill_copies[0];
  assign va_probe = probe_copies[0];

  dkt_ctx u_ctx (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .resolve_valid_i     (resolve_valid),
    .resolve_ready_o     (resolve_ready),
    .resolve_key_i       (resolve_key),
    .resolve_done_o      (resolve_done),
    .resolve_bind_o      (resolve_bind),
    .ctx_state_o         (ctx_state),
    .cur_ref_i           (cur_ref),
    .slot_ref_i          (slot_ref),
    .pending_ref_i       (pending_ref),
    .walker_ref_i        (walker_ref),
    .read_ctx_idx_i      (read_ctx_idx),
    .read_key_o          (read_key),
    .l2_fill_note_valid_i(l2_note_valid),
    .l2_fill_note_i      (l2_note),
    .g_fill_note_valid_i (g_note_valid),
    .g_fill_note_i       (g_note),
    .split_valid_i       (split_valid),
    .split_i             (split),
    .fence_valid_i       (fence_valid),
    .fence_i             (fence),
    .fence_status_valid_o(fence_status_valid),
    .fence_blocked_o     (fence_blocked),
    .evict_pending_o     (evict_pending),
    .kill_o              (kill_copies),
    .va_probe_o          (probe_copies),
    .gpa_probe_o         (gpa_probe),
    .scrub_urgent_o      (ctx_urgent),
    .sweep_start_i       (sweep_start),
    .sweep_done_i        (sweep_done)
  );

  dkt_scrub u_scrub (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .urgent_i     (ctx_urgent),
    .sweep_start_o(sweep_start),
    .sweep_done_o (sweep_done),
    .l2_valid_o   (l2_scrub_valid),
    .l2_ready_i   (l2_scrub_ready),
    .l2_set_o     (l2_scrub_set),
    .gtlb_valid_o (gtlb_scrub_valid),
    .gtlb_ready_i (gtlb_scrub_ready),
    .gtlb_set_o   (gtlb_scrub_set),
    .urgent_o     (scrub_urgent)
  );

  // clock and watchdog
  longint cycle;
  int errors;
  string test_name;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles in test %s", cycle, test_name);
    end
  end

  logic debug;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // model tables
  logic [VMID_ENTRIES-1:0] m_vmid_valid;
  vm_key_t m_vmid_key[VMID_ENTRIES];
  logic [CTX_ENTRIES-1:0] m_ctx_valid;
  logic m_ctx_virt[CTX_ENTRIES];
  logic [VMID_W-1:0] m_ctx_vmid[CTX_ENTRIES];
  as_key_t m_ctx_as[CTX_ENTRIES];
  int m_ctx_vidx[CTX_ENTRIES];

  // model epochs, sizes and split bits
  epoch_reg_t m_vs[VMID_ENTRIES];
  epoch_reg_t m_g[VMID_ENTRIES];
  epoch_reg_t m_cx[CTX_ENTRIES];
  logic [2:0] m_vmid_sizes[VMID_ENTRIES];
  logic [3:0] m_g_sizes[VMID_ENTRIES];
  logic [2:0] m_ctx_sizes[CTX_ENTRIES];
  logic m_vs_split[VMID_ENTRIES];
  logic m_g_split[VMID_ENTRIES];
  logic m_ctx_split[CTX_ENTRIES];
  logic m_blocked_seen;
  logic m_urgent_expect;
  logic m_urgent_known;
  logic m_prev_ctx_urgent;

  // model pipelines
  resolve_t resolves[$];
  pending_fence_t pending_fence;
  int last_fence_blocked;
  int fence_results;
  longint bind_cycle[$];
  ctx_bind_t bind_recent[$];

  // agents
  slice_state_e slice_state[NUM_CORES];
  ctx_key_t slice_key[NUM_CORES];
  longint slice_done_cycle[NUM_CORES];
  int slice_evictions[NUM_CORES];
  longint slice_evict_time[NUM_CORES];
  ctx_bind_t slice_bind[NUM_CORES];
  ctx_ref_t refs[NUM_REF];
  ctx_ref_t refs_prev[NUM_REF];
  logic cur_pending[NUM_CORES];
  ctx_bind_t cur_pending_bind[NUM_CORES];
  logic cur_pending_virt[NUM_CORES];
  ready_mode_e ready_mode;
  int ref_churn;
  int next_l2_note;
  int next_g_note;
  int next_split;
  fence_cmd_t next_fence;
  logic next_fence_valid;
  logic pending_before;
  l2_fill_note_t next_l2_note_value;
  g_fill_note_t next_g_note_value;
  split_note_t next_split_value;

  // statistics
  int stat_resolves;
  int stat_vmid_evictions;
  int stat_ctx_evictions;
  int stat_fences;
  int stat_blocked;
  int stat_advances;
  int stat_sweeps;
  int exact_latency_checks;
  int evict_blocked_count;
  int stat_withheld;

  // scrub monitor
  logic scrub_active;
  logic [L2_SETS-1:0] scrub_l2_seen[L2_BANKS];
  logic [GTLB_SETS-1:0] scrub_gtlb_seen;
  longint scrub_last_accept;
  longint scrub_last_done;
  logic [L2_BANKS-1:0] prev_l2_valid;
  logic [L2_BANKS-1:0] prev_l2_ready;
  logic [L2_BANKS-1:0][L2_SET_W-1:0] prev_l2_set;

  // key helpers
  function automatic vm_key_t vm_of(ctx_key_t key);
    vm_key_t result;
    result.virt = key.virt;
    result.vs_bare = key.virt && key.vs_atp.mode == MODE_BARE;
    result.g_mode = key.g_atp.mode;
    result.vmid = key.g_atp.id[VMID_W-1:0];
    result.g_ppn = key.g_atp.ppn;
    return result;
  endfunction

  function automatic as_key_t as_of(ctx_key_t key);
    as_key_t result;
    result.vs_mode = key.vs_atp.mode;
    result.asid = key.vs_atp.id;
    result.vs_ppn = key.vs_atp.ppn;
    return result;
  endfunction

  function automatic int find_vmid(vm_key_t key);
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (m_vmid_valid[v] && m_vmid_key[v] == key) return v;
    end
    return -1;
  endfunction

  function automatic int find_ctx(ctx_key_t key, int vmid_idx);
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (m_ctx_valid[c] && m_ctx_vidx[c] == vmid_idx && m_ctx_virt[c] == key.virt
          && m_ctx_vmid[c] == key.g_atp.id[VMID_W-1:0] && m_ctx_as[c] == as_of(
              key
          )) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic ctx_key_t make_key(logic virt, logic [3:0] g_mode, int vmid,
                                        logic [PPN_W-1:0] g_ppn, logic [3:0] vs_mode, int asid,
                                        logic [PPN_W-1:0] vs_ppn);
    ctx_key_t key;
    key = '0;
    key.virt = virt;
    if (virt) begin
      key.g_atp.mode = g_mode;
      key.g_atp.id   = ASID_W'(vmid);
      key.g_atp.ppn  = g_ppn;
    end
    key.vs_atp.mode = vs_mode;
    if (vs_mode != MODE_BARE) begin
      key.vs_atp.id  = ASID_W'(asid);
      key.vs_atp.ppn = vs_ppn;
    end
    return key;
  endfunction

  // random keys from a pool sized by the test
  int pool_vms;
  int pool_spaces;

  function automatic ctx_key_t pool_key(int vm, int space);
    logic [3:0] g_mode;
    logic [3:0] vs_mode;
    if (vm == 0) begin
      vs_mode = space % 3 == 0 ? MODE_BARE : space % 3 == 1 ? MODE_SV39 : MODE_SV48;
      return make_key(1'b0, MODE_BARE, 0, '0, vs_mode, space % 5, PPN_W'(space * 7 + 3));
    end
    g_mode  = vm % 2 == 0 ? MODE_SV39 : MODE_SV48;
    vs_mode = space % 4 == 0 ? MODE_BARE : space % 4 == 1 ? MODE_SV39 : MODE_SV48;
    // vmids repeat with other root pages so the root is part of the key
    return make_key(
        1'b1, g_mode, vm % 11, PPN_W'(vm * 131 + 17), vs_mode, space % 6, PPN_W'(space * 977 + vm)
    );
  endfunction

  function automatic ctx_key_t random_pool_key();
    return pool_key($urandom_range(0, pool_vms - 1), $urandom_range(0, pool_spaces - 1));
  endfunction

  // model reset
  task automatic model_reset();
    m_vmid_valid = '0;
    m_ctx_valid  = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      m_vs[v] = '{default: '0};
      m_g[v] = '{default: '0};
      m_vmid_sizes[v] = '0;
      m_g_sizes[v] = '0;
      m_vs_split[v] = 1'b0;
      m_g_split[v] = 1'b0;
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      m_cx[c] = '{default: '0};
      m_ctx_sizes[c] = '0;
      m_ctx_split[c] = 1'b0;
      m_ctx_vidx[c] = 0;
    end
    m_blocked_seen  = 1'b0;
    m_urgent_known  = 1'b0;
    m_urgent_expect = 1'b0;
    resolves.delete();
    bind_cycle.delete();
    bind_recent.delete();
    pending_fence = '{default: '0};
    last_fence_blocked = -1;
    for (int s = 0; s < NUM_CORES; s++) begin
      slice_state[s] = SLICE_IDLE;
      cur_pending[s] = 1'b0;
    end
    for (int r = 0; r < NUM_REF; r++) begin
      refs[r] = '0;
      refs_prev[r] = '0;
    end
    scrub_active = 1'b0;
    scrub_last_done = -1;
    scrub_last_accept = -1;
    prev_l2_valid = '0;
    next_l2_note = 0;
    next_g_note = 0;
    next_split = 0;
    next_fence_valid = 1'b0;
    pending_before = 1'b0;
  endtask

  // reference agent
  function automatic logic pinned_index(int index, logic by_ctx);
    ctx_bind_t held[$];
    for (int r = 0; r < NUM_REF; r++) begin
      if (refs[r].valid) held.push_back('{refs[r].vmid_idx, refs[r].ctx_idx});
      if (refs_prev[r].valid) held.push_back('{refs_prev[r].vmid_idx, refs_prev[r].ctx_idx});
    end
    for (int s = 0; s < NUM_CORES; s++) begin
      if (cur_pending[s]) held.push_back(cur_pending_bind[s]);
    end
    foreach (bind_recent[i]) held.push_back(bind_recent[i]);
    foreach (held[i]) begin
      if ((by_ctx ? int'(held[i].ctx_idx) : int'(held[i].vmid_idx)) == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic pinned_vmid(int v);
    return pinned_index(v, 1'b0);
  endfunction

  function automatic logic pinned_ctx(int c);
    return pinned_index(c, 1'b1);
  endfunction

  // A new reference copies one that stays valid in the same cycle, and the
  // current-context registers take a bind in the cycle after its answer.
  task automatic update_refs();
    logic [NUM_REF-1:0] dropped;
    refs_prev = refs;
    dropped   = '0;
    for (int s = 0; s < NUM_CORES; s++) begin
      if (cur_pending[s]) begin
        int slot;
        slot = 2 * s + int'(cur_pending_virt[s]);
        refs[slot].valid = 1'b1;
        refs[slot].vmid_idx = cur_pending_bind[s].vmid_idx;
        refs[slot].ctx_idx = cur_pending_bind[s].ctx_idx;
        cur_pending[s] = 1'b0;
      end
    end
    if (ref_churn == 0) return;
    for (int r = NUM_CUR_REFS; r < NUM_REF; r++) begin
      if (refs[r].valid && $urandom_range(0, 99) < ref_churn) begin
        refs[r].valid = 1'b0;
        dropped[r] = 1'b1;
      end
    end
    for (int r = 0; r < NUM_CUR_REFS; r++) begin
      if (refs[r].valid && $urandom_range(0, 999) < ref_churn) begin
        refs[r].valid = 1'b0;
        dropped[r] = 1'b1;
      end
    end
    for (int step = 0; step < 2; step++) begin
      int source;
      int target;
      source = $urandom_range(0, NUM_REF - 1);
      target = $urandom_range(NUM_CUR_REFS, NUM_REF - 1);
      if (refs_prev[source].valid && refs[source].valid && !dropped[source]
          && !refs_prev[target].valid && !refs[target].valid
          && $urandom_range(
              0, 99
          ) < 3 * ref_churn) begin
        refs[target] = refs[source];
      end
    end
  endtask

  // stimulus requests for the next cycle
  task automatic request_resolve(int slice, ctx_key_t key);
    slice_state[slice] = SLICE_REQUEST;
    slice_key[slice]   = key;
  endtask

  task automatic random_l2_note();
    int c;
    if (m_ctx_valid == '0) return;
    do c = $urandom_range(0, CTX_ENTRIES - 1); while (!m_ctx_valid[c]);
    next_l2_note_value = '0;
    next_l2_note_value.ctx_idx = CTX_IDX_W'(c);
    next_l2_note_value.vmid_idx = VMID_IDX_W'(m_ctx_vidx[c]);
    next_l2_note_value.global_map = $urandom_range(0, 4) == 0;
    next_l2_note_value.size = page_size_e'($urandom_range(0, 4));
    next_l2_note_value.epoch.vs_epoch = m_vs[m_ctx_vidx[c]].epoch;
    next_l2_note_value.epoch.ctx_epoch = m_cx[c].epoch;
    if ($urandom_range(0, 9) == 0) next_l2_note_value.epoch.vs_epoch -= 1;
    if ($urandom_range(0, 9) == 0) next_l2_note_value.epoch.ctx_epoch -= 1;
    next_l2_note = 1;
  endtask

  task automatic random_g_note();
    int v;
    if (m_vmid_valid == '0) return;
    do v = $urandom_range(0, VMID_ENTRIES - 1); while (!m_vmid_valid[v]);
    next_g_note_value = '0;
    next_g_note_value.vmid_idx = VMID_IDX_W'(v);
    next_g_note_value.size = page_size_e'($urandom_range(0, 4));
    next_g_note_value.g_epoch = m_g[v].epoch - EPOCH_W'($urandom_range(0, 9) == 0);
    next_g_note = 1;
  endtask

  task automatic random_split();
    int c;
    if (m_ctx_valid == '0) return;
    do c = $urandom_range(0, CTX_ENTRIES - 1); while (!m_ctx_valid[c]);
    next_split_value = '0;
    next_split_value.ctx_idx = CTX_IDX_W'(c);
    next_split_value.vmid_idx = VMID_IDX_W'(m_ctx_vidx[c]);
    next_split_value.global_map = $urandom_range(0, 2) == 0;
    next_split_value.vs_split = $urandom_range(0, 2) != 0;
    next_split_value.g_split = $urandom_range(0, 2) == 0;
    next_split = 1;
  endtask

  function automatic fence_cmd_t random_fence();
    fence_cmd_t cmd;
    ctx_key_t   key;
    key = random_pool_key();
    cmd = '0;
    cmd.kind = fence_kind_e'($urandom_range(0, 4));
    cmd.virt = key.virt;
    cmd.vmid = key.g_atp.id[VMID_W-1:0];
    cmd.asid = key.vs_atp.id;
    cmd.all_vmid = $urandom_range(0, 9) == 0;
    cmd.all_asid = $urandom_range(0, 2) == 0;
    cmd.page = VPN_W'({$urandom, $urandom});
    if (cmd.kind == FENCE_CTX_EPOCH) cmd.all_vmid = 1'b0;
    return cmd;
  endfunction

  // drive one cycle of inputs
  task automatic drive();
    for (int s = 0; s < NUM_CORES; s++) begin
      resolve_valid[s] = slice_state[s] == SLICE_REQUEST;
      resolve_key[s] = slice_state[s] == SLICE_REQUEST ? slice_key[s] :
          ctx_key_t'($bits(ctx_key_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    end
    for (int r = 0; r < NUM_CUR_REFS; r++) cur_ref[r] = refs[r];
    for (int r = 0; r < NUM_SLOTS; r++) slot_ref[r] = refs[NUM_CUR_REFS+r];
    for (int r = 0; r < PENDING_DEPTH; r++) pending_ref[r] = refs[NUM_CUR_REFS+NUM_SLOTS+r];
    for (int r = 0; r < NUM_WALKERS; r++) begin
      walker_ref[r] = refs[NUM_CUR_REFS+NUM_SLOTS+PENDING_DEPTH+r];
    end
    read_ctx_idx = CTX_IDX_W'($urandom_range(0, CTX_ENTRIES - 1));
    l2_note_valid = next_l2_note != 0;
    l2_note = next_l2_note != 0 ? next_l2_note_value :
        l2_fill_note_t'($bits(l2_fill_note_t)'({$urandom, $urandom}));
    g_note_valid = next_g_note != 0;
    g_note = next_g_note != 0 ? next_g_note_value : g_fill_note_t'($bits(g_fill_note_t)'($urandom));
    split_valid = next_split != 0;
    split = next_split != 0 ? next_split_value : split_note_t'($bits(split_note_t)'($urandom));
    // the fence unit grants nothing in a cycle with an eviction request, so
    // the fence it would have taken comes a cycle later
    fence_valid = next_fence_valid && !pending_before;
    if (next_fence_valid && pending_before) stat_withheld++;
    pending_before = evict_pending;
    fence = fence_valid ? next_fence :
        fence_cmd_t'($bits(fence_cmd_t)'({$urandom, $urandom, $urandom}));
    if (!fence_valid) fence.kind = fence_kind_e'($urandom_range(0, 4));
    for (int b = 0; b < L2_BANKS; b++) begin
      l2_scrub_ready[b] = ready_mode == READY_HIGH ||
          (ready_mode == READY_RANDOM && $urandom_range(0, 3) != 0);
    end
    gtlb_scrub_ready = ready_mode == READY_HIGH ||
        (ready_mode == READY_RANDOM && $urandom_range(0, 3) != 0);
    next_l2_note = 0;
    next_g_note = 0;
    next_split = 0;
    next_fence_valid = next_fence_valid && !fence_valid;
  endtask

  // expected context state
  function automatic ctx_state_t expected_state();
    ctx_state_t state;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      state.vs_epoch[v] = m_vs[v].epoch;
      state.g_epoch[v] = m_g[v].epoch;
      state.vmid_sizes[v] = m_vmid_sizes[v];
      state.g_sizes[v] = m_g_sizes[v];
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      state.ctx_epoch[c] = m_cx[c].epoch;
      state.ctx_sizes[c] = m_ctx_sizes[c];
    end
    return state;
  endfunction

  task automatic compare_state();
    ctx_state_t expected;
    expected = expected_state();
    if (ctx_state == expected) return;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (ctx_state.vs_epoch[v] != expected.vs_epoch[v]) begin
        fail(
            $sformatf(
            "vs epoch of vmid %0d is %0d, model %0d", v, ctx_state.vs_epoch[v], expected.vs_epoch[v]
            ));
      end
      if (ctx_state.g_epoch[v] != expected.g_epoch[v]) begin
        fail($sformatf(
             "g epoch of vmid %0d is %0d, model %0d", v, ctx_state.g_epoch[v], expected.g_epoch[v]
             ));
      end
      if (ctx_state.vmid_sizes[v] != expected.vmid_sizes[v]) begin
        fail(
            $sformatf(
            "vmid sizes of %0d are %b, model %b", v, ctx_state.vmid_sizes[v], expected.vmid_sizes[v]
            ));
      end
      if (ctx_state.g_sizes[v] != expected.g_sizes[v]) begin
        fail($sformatf(
             "g sizes of %0d are %b, model %b", v, ctx_state.g_sizes[v], expected.g_sizes[v]));
      end
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (ctx_state.ctx_epoch[c] != expected.ctx_epoch[c]) begin
        fail($sformatf(
             "ctx epoch of %0d is %0d, model %0d", c, ctx_state.ctx_epoch[c], expected.ctx_epoch[c]
             ));
      end
      if (ctx_state.ctx_sizes[c] != expected.ctx_sizes[c]) begin
        fail($sformatf(
             "ctx sizes of %0d are %b, model %b", c, ctx_state.ctx_sizes[c], expected.ctx_sizes[c]
             ));
      end
    end
  endtask

  // resolve answers
  task automatic bind_vmid(int v, vm_key_t key);
    m_vmid_valid[v] = 1'b1;
    m_vmid_key[v] = key;
    m_vmid_sizes[v] = '0;
    m_g_sizes[v] = '0;
    m_vs_split[v] = 1'b0;
    m_g_split[v] = 1'b0;
  endtask

  task automatic check_done();
    resolve_t head;
    int slice;
    int v_expected;
    int c_expected;
    int v;
    int c;
    if (resolve_done == '0) return;
    if (!$onehot(resolve_done)) begin
      fail($sformatf("resolve_done %b is not one-hot", resolve_done));
      return;
    end
    slice = $clog2(resolve_done);
    if (resolves.size() == 0) begin
      fail($sformatf("resolve_done for slice %0d without an accepted resolve", slice));
      return;
    end
    head = resolves.pop_front();
    if (head.slice != slice) begin
      fail($sformatf("resolve answered for slice %0d, oldest is slice %0d", slice, head.slice));
    end
    v = int'(resolve_bind.vmid_idx);
    c = int'(resolve_bind.ctx_idx);
    if (debug) begin
      $display("%0d: done slice %0d key %h bind %0d/%0d model vmid %0d", cycle, slice, head.key, v,
               c, find_vmid(vm_of(head.key)));
    end
    v_expected = find_vmid(vm_of(head.key));
    if (head.evicted_vmid >= 0) begin
      if (v != head.evicted_vmid) begin
        fail($sformatf("bind vmid %0d, the evicted entry was %0d", v, head.evicted_vmid));
      end
    end else if (v_expected >= 0) begin
      if (v != v_expected)
        fail($sformatf("bind vmid %0d, model holds the key at %0d", v, v_expected));
    end else begin
      if (m_vmid_valid[v]) fail($sformatf("new vmid key placed on valid entry %0d", v));
      bind_vmid(v, vm_of(head.key));
    end
    c_expected = find_ctx(head.key, v);
    if (c_expected >= 0) begin
      if (c != c_expected)
        fail($sformatf("bind ctx %0d, model holds the key at %0d", c, c_expected));
      if (head.evicted_ctx >= 0) fail("context evicted for a key that was present");
    end else begin
      if (m_ctx_valid[c] && head.evicted_ctx != c) begin
        fail($sformatf("new context placed on valid entry %0d", c));
      end
      if (head.evicted_ctx >= 0 && head.evicted_ctx != c) begin
        fail($sformatf("bind ctx %0d, the evicted entry was %0d", c, head.evicted_ctx));
      end
      m_ctx_valid[c] = 1'b1;
      m_ctx_virt[c] = head.key.virt;
      m_ctx_vmid[c] = head.key.g_atp.id[VMID_W-1:0];
      m_ctx_as[c] = as_of(head.key);
      m_ctx_vidx[c] = v;
      m_ctx_sizes[c] = '0;
      m_ctx_split[c] = 1'b0;
    end
    if (cycle - head.accepted > RESOLVE_BOUND) begin
      fail($sformatf("resolve took %0d cycles", cycle - head.accepted));
    end
    slice_state[slice] = SLICE_IDLE;
    slice_done_cycle[slice] = cycle - head.accepted;
    slice_evictions[slice] = int'(head.evicted_vmid >= 0) + int'(head.evicted_ctx >= 0);
    slice_evict_time[slice] = RESOLVE_LATENCY + (head.evicted_vmid >= 0 ? VMID_EVICT_LATENCY : 0)
        + (head.evicted_ctx >= 0 ? CTX_EVICT_LATENCY : 0);
    slice_bind[slice] = resolve_bind;
    cur_pending[slice] = 1'b1;
    cur_pending_bind[slice] = resolve_bind;
    cur_pending_virt[slice] = head.key.virt;
    bind_recent.push_back(resolve_bind);
    bind_cycle.push_back(cycle);
    stat_resolves++;
  endtask

  task automatic check_handshakes();
    if (!$onehot0(resolve_ready)) fail($sformatf("resolve_ready %b not one-hot", resolve_ready));
    for (int s = 0; s < NUM_CORES; s++) begin
      if (resolve_ready[s] && !resolve_valid[s]) fail($sformatf("ready to idle slice %0d", s));
      if (resolve_ready[s] && resolve_valid[s]) begin
        resolve_t entry;
        entry.slice = s;
        entry.key = slice_key[s];
        entry.accepted = cycle;
        entry.evicted_vmid = -1;
        entry.evicted_ctx = -1;
        resolves.push_back(entry);
        slice_state[s] = SLICE_WAIT;
      end
    end
    while (bind_cycle.size() > 0 && cycle - bind_cycle[0] >= 4) begin
      void'(bind_cycle.pop_front());
      void'(bind_recent.pop_front());
    end
  endtask

  // note effects in this cycle
  function automatic logic vs_note_here(int v);
    return l2_note_valid && int'(l2_note.vmid_idx) == v && l2_note.epoch.vs_epoch == m_vs[v].epoch;
  endfunction

  function automatic logic ctx_note_here(int c);
    return l2_note_valid && !l2_note.global_map && int'(l2_note.ctx_idx) == c
        && l2_note.epoch.ctx_epoch == m_cx[c].epoch;
  endfunction

  function automatic logic g_note_here(int v);
    return g_note_valid && int'(g_note.vmid_idx) == v && g_note.g_epoch == m_g[v].epoch;
  endfunction

  function automatic logic vs_split_now(int v);
    return m_vs_split[v] || (split_valid && split.vs_split && split.global_map
                             && int'(split.vmid_idx) == v);
  endfunction

  function automatic logic g_split_now(int v);
    return m_g_split[v] || (split_valid && split.g_split && int'(split.vmid_idx) == v);
  endfunction

  function automatic logic ctx_split_now(int c);
    return m_ctx_split[c] || (split_valid && split.vs_split && !split.global_map
                              && int'(split.ctx_idx) == c);
  endfunction

  function automatic logic at_floor(epoch_reg_t entry);
    return EPOCH_W'(entry.epoch + 1) == entry.floor;
  endfunction

  // advance sets of the operation in its second cycle
  logic [VMID_ENTRIES-1:0] adv_vs;
  logic [VMID_ENTRIES-1:0] adv_g;
  logic [ CTX_ENTRIES-1:0] adv_ctx;
  logic [VMID_ENTRIES-1:0] clear_vmid;
  logic [ CTX_ENTRIES-1:0] clear_ctx;

  task automatic check_second_stage();
    logic [VMID_ENTRIES-1:0] vs_cand;
    logic [VMID_ENTRIES-1:0] g_cand;
    logic [CTX_ENTRIES-1:0] ctx_cand;
    logic blocked;
    adv_vs = '0;
    adv_g = '0;
    adv_ctx = '0;
    clear_vmid = '0;
    clear_ctx = '0;

    if (!pending_fence.valid) begin
      if (fence_status_valid) fail("fence status without a fence in the cycle before");
      if (va_probe.valid || gpa_probe.valid) fail("probe without a fence in the cycle before");
      if (kill.valid) check_eviction();
      return;
    end

    vs_cand  = '0;
    g_cand   = '0;
    ctx_cand = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (pending_fence.vmid_match[v]) begin
        unique case (pending_fence.cmd.kind)
          FENCE_VS_EPOCH: vs_cand[v] = 1'b1;
          FENCE_VS_G_EPOCH: begin
            vs_cand[v] = 1'b1;
            g_cand[v]  = 1'b1;
          end
          FENCE_VA_PROBE: vs_cand[v] = vs_split_now(v);
          FENCE_GPA_PROBE: begin
            vs_cand[v] = 1'b1;
            g_cand[v]  = g_split_now(v);
          end
          default: ;
        endcase
      end
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (pending_fence.ctx_match[c]) begin
        if (pending_fence.cmd.kind == FENCE_CTX_EPOCH) ctx_cand[c] = 1'b1;
        if (pending_fence.cmd.kind == FENCE_VA_PROBE) ctx_cand[c] = ctx_split_now(c);
      end
    end

    blocked = 1'b0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (vs_cand[v] && m_vs[v].used) begin
        adv_vs[v] = 1'b1;
        blocked |= at_floor(m_vs[v]);
      end
      if (g_cand[v] && m_g[v].used) begin
        adv_g[v] = 1'b1;
        blocked |= at_floor(m_g[v]);
      end
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (ctx_cand[c] && m_cx[c].used) begin
        adv_ctx[c] = 1'b1;
        blocked |= at_floor(m_cx[c]);
      end
    end

    stat_fences++;
    if (!fence_status_valid) fail("no fence status two cycles after the fence");
    if (fence_blocked != blocked) begin
      fail($sformatf(
           "fence blocked %0b, model %0b (kind %s)",
           fence_blocked,
           blocked,
           pending_fence.cmd.kind.name()
           ));
    end
    last_fence_blocked = int'(blocked);
    fence_results++;

    if (blocked) begin
      stat_blocked++;
      adv_vs  = '0;
      adv_g   = '0;
      adv_ctx = '0;
      if (kill.valid || va_probe.valid || gpa_probe.valid) fail("blocked fence applied");
      pending_fence.valid = 1'b0;
      return;
    end

    stat_advances += $countones(adv_vs) + $countones(adv_g) + $countones(adv_ctx);

    if (kill.valid != (vs_cand != '0 || ctx_cand != '0)) begin
      fail($sformatf("kill valid %0b for %s", kill.valid, pending_fence.cmd.kind.name()));
    end else if (kill.valid) begin
      if (kill.vmid_mask != vs_cand) begin
        fail($sformatf("kill vmid mask %h, model %h", kill.vmid_mask, vs_cand));
      end
      if (kill.ctx_mask != ctx_cand) begin
        fail($sformatf("kill ctx mask %h, model %h", kill.ctx_mask, ctx_cand));
      end
      if (kill.g_stage != (g_cand != '0)) fail($sformatf("kill g_stage %0b", kill.g_stage));
    end

    if (va_probe.valid != (pending_fence.cmd.kind == FENCE_VA_PROBE)) begin
      fail($sformatf("va probe valid %0b for %s", va_probe.valid, pending_fence.cmd.kind.name()));
    end else if (va_probe.valid) begin
      if (va_probe.vmid_mask != pending_fence.vmid_match) fail("va probe vmid mask");
      if (va_probe.ctx_mask != pending_fence.ctx_match) fail("va probe ctx mask");
      if (va_probe.vpn != pending_fence.cmd.page) fail("va probe page");
      if (va_probe.with_global != pending_fence.cmd.all_asid) fail("va probe with_global");
    end

    if (gpa_probe.valid != (pending_fence.cmd.kind == FENCE_GPA_PROBE)) begin
      fail($sformatf("gpa probe valid %0b for %s", gpa_probe.valid, pending_fence.cmd.kind.name()));
    end else if (gpa_probe.valid) begin
      if (gpa_probe.vmid_mask != pending_fence.vmid_match) fail("gpa probe vmid mask");
      if (gpa_probe.gppn != pending_fence.cmd.page) fail("gpa probe page");
    end
    pending_fence.valid = 1'b0;
  endtask

  // an eviction shows as a kill without a fence status
  task automatic check_eviction();
    resolve_t head;
    if (resolves.size() == 0) begin
      fail("kill without a fence or a resolve");
      return;
    end
    head = resolves[0];
    if (kill.vmid_mask != '0) begin
      int v;
      if (!$onehot(kill.vmid_mask) || kill.ctx_mask != '0 || !kill.g_stage) begin
        fail($sformatf(
             "vmid eviction kill malformed: %h %h %0b", kill.vmid_mask, kill.ctx_mask, kill.g_stage
             ));
        return;
      end
      v = $clog2(kill.vmid_mask);
      if (m_vmid_valid != '1) fail("vmid evicted while a free entry exists");
      if (find_vmid(vm_of(head.key)) >= 0) fail("vmid evicted for a key that is present");
      if (head.evicted_vmid >= 0) fail("second vmid eviction for one resolve");
      if (pinned_vmid(v)) fail($sformatf("pinned vmid %0d evicted", v));
      if (m_vs[v].used && at_floor(m_vs[v])) fail("vmid eviction onto floor");
      if (m_g[v].used && at_floor(m_g[v])) fail("vmid eviction onto floor");
      adv_vs[v] = m_vs[v].used;
      adv_g[v] = m_g[v].used;
      clear_vmid[v] = 1'b1;
      resolves[0].evicted_vmid = v;
      stat_vmid_evictions++;
    end else begin
      int c;
      if (!$onehot(kill.ctx_mask) || kill.g_stage) begin
        fail($sformatf("ctx eviction kill malformed: %h %0b", kill.ctx_mask, kill.g_stage));
        return;
      end
      c = $clog2(kill.ctx_mask);
      if (m_ctx_valid != '1) fail("context evicted while a free entry exists");
      if (head.evicted_ctx >= 0) fail("second context eviction for one resolve");
      if (pinned_ctx(c)) fail($sformatf("pinned context %0d evicted", c));
      if (m_cx[c].used && at_floor(m_cx[c])) fail("ctx eviction onto floor");
      adv_ctx[c] = m_cx[c].used;
      clear_ctx[c] = 1'b1;
      resolves[0].evicted_ctx = c;
      stat_ctx_evictions++;
    end
  endtask

  // first fence stage, searched on the tables of this cycle
  task automatic capture_fence();
    if (!fence_valid) return;
    if (debug) $display("%0d: fence %p", cycle, fence);
    pending_fence.valid = 1'b1;
    pending_fence.cmd = fence;
    pending_fence.vmid_match = '0;
    pending_fence.ctx_match = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (m_vmid_valid[v] && m_vmid_key[v].virt == fence.virt
          && (fence.all_vmid || m_vmid_key[v].vmid == fence.vmid)
          && fence.kind != FENCE_CTX_EPOCH) begin
        pending_fence.vmid_match[v] = 1'b1;
      end
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (m_ctx_valid[c] && m_ctx_virt[c] == fence.virt
          && (fence.all_vmid || m_ctx_vmid[c] == fence.vmid)
          && (fence.all_asid || m_ctx_as[c].asid == fence.asid)
          && fence.kind inside {FENCE_CTX_EPOCH, FENCE_VA_PROBE}) begin
        pending_fence.ctx_match[c] = 1'b1;
      end
    end
  endtask

  function automatic epoch_reg_t epoch_edge(epoch_reg_t entry, logic advance, logic noted);
    if (sweep_done) entry.floor = entry.snapshot;
    if (sweep_start) entry.snapshot = entry.epoch;
    if (advance) begin
      entry.epoch += 1;
      entry.used = 1'b0;
    end else if (noted) begin
      entry.used = 1'b1;
    end
    return entry;
  endfunction

  // register updates at the closing edge
  task automatic update_registers();
    logic [2:0] l2_bit;
    logic [3:0] g_bit;
    logic half;
    logic vs_current;
    int evicted_vmid;

    l2_bit = l2_note.size inside {SIZE_4K, SIZE_64K, SIZE_2M} ? 3'(1 << int'(l2_note.size)) : '0;
    g_bit = g_note.size inside {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G} ?
        4'(1 << int'(g_note.size)) : 4'b1000;

    // window pressure from the registers before the edge
    half = 1'b0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      half |= EPOCH_W'(m_vs[v].epoch - m_vs[v].floor) >= 128;
      half |= EPOCH_W'(m_g[v].epoch - m_g[v].floor) >= 128;
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      half |= EPOCH_W'(m_cx[c].epoch - m_cx[c].floor) >= 128;
    end
    m_urgent_expect = half || m_blocked_seen;
    m_urgent_known = 1'b1;

    // the note is compared with the epochs before the edge
    vs_current = l2_note_valid && l2_note.epoch.vs_epoch == m_vs[l2_note.vmid_idx].epoch;

    evicted_vmid = -1;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      logic vs_now;
      logic g_now;
      vs_now  = vs_note_here(v);
      g_now   = g_note_here(v);
      m_vs[v] = epoch_edge(m_vs[v], adv_vs[v], vs_now);
      m_g[v]  = epoch_edge(m_g[v], adv_g[v], g_now);
      if (clear_vmid[v] || adv_vs[v]) begin
        m_vmid_sizes[v] = '0;
        m_vs_split[v]   = 1'b0;
      end else begin
        m_vs_split[v] = vs_split_now(v);
        if (vs_now && l2_note.global_map) m_vmid_sizes[v] |= l2_bit;
      end
      if (clear_vmid[v] || adv_g[v]) begin
        m_g_sizes[v] = '0;
        m_g_split[v] = 1'b0;
      end else begin
        m_g_split[v] = g_split_now(v);
        if (g_now) m_g_sizes[v] |= g_bit;
      end
      if (clear_vmid[v]) evicted_vmid = v;
    end

    for (int c = 0; c < CTX_ENTRIES; c++) begin
      logic ctx_now;
      logic sizes_now;
      ctx_now   = ctx_note_here(c);
      sizes_now = ctx_now && vs_current;
      m_cx[c]   = epoch_edge(m_cx[c], adv_ctx[c], ctx_now);
      if (clear_ctx[c] || adv_ctx[c]) begin
        m_ctx_sizes[c] = '0;
        m_ctx_split[c] = 1'b0;
      end else begin
        m_ctx_split[c] = ctx_split_now(c);
        if (sizes_now) m_ctx_sizes[c] |= l2_bit;
      end
    end

    // a vmid eviction rebinds the entry and frees its contexts at this edge
    if (evicted_vmid >= 0) begin
      for (int c = 0; c < CTX_ENTRIES; c++) begin
        if (m_ctx_valid[c] && m_ctx_vidx[c] == evicted_vmid) m_ctx_valid[c] = 1'b0;
      end
      bind_vmid(evicted_vmid, vm_of(resolves[0].key));
    end
    if (clear_ctx != '0) begin
      for (int c = 0; c < CTX_ENTRIES; c++) begin
        if (clear_ctx[c]) m_ctx_valid[c] = 1'b0;
      end
    end

    // A block reported in the cycle of sweep_done was decided on the old floor, and the floor
    // loaded at this edge frees its retry, so the half-window term alone decides urgent.
    if (sweep_done) begin
      m_blocked_seen = 1'b0;
    end else if (fence_status_valid && fence_blocked) begin
      m_blocked_seen = 1'b1;
    end
  endtask

  // scrubber monitor
  task automatic check_scrub();
    logic all_seen;
    if (scrub_urgent !== m_prev_ctx_urgent) begin
      fail($sformatf(
           "scrub urgent_o %0b, urgent_i one cycle before %0b", scrub_urgent, m_prev_ctx_urgent));
    end
    m_prev_ctx_urgent = ctx_urgent;

    if (sweep_start) begin
      if (scrub_active) fail("sweep started before the last one ended");
      if (scrub_last_done >= 0 && cycle != scrub_last_done + 1) begin
        fail($sformatf("sweep started %0d cycles after the last ended", cycle - scrub_last_done));
      end
      scrub_active = 1'b1;
      for (int b = 0; b < L2_BANKS; b++) scrub_l2_seen[b] = '0;
      scrub_gtlb_seen   = '0;
      scrub_last_accept = -1;
      if (l2_scrub_valid != '0 || gtlb_scrub_valid) fail("offer in the sweep start cycle");
    end

    for (int b = 0; b < L2_BANKS; b++) begin
      if (prev_l2_valid[b] && !prev_l2_ready[b]
          && (!l2_scrub_valid[b] || l2_scrub_set[b] != prev_l2_set[b])) begin
        fail($sformatf("bank %0d offer withdrawn", b));
      end
      if (l2_scrub_valid[b]) begin
        if (!scrub_active) fail($sformatf("bank %0d offer outside a sweep", b));
        if (scrub_l2_seen[b][l2_scrub_set[b]]) begin
          fail($sformatf("bank %0d set %0d offered twice", b, l2_scrub_set[b]));
        end
        if (l2_scrub_ready[b]) begin
          scrub_l2_seen[b][l2_scrub_set[b]] = 1'b1;
          scrub_last_accept = cycle;
        end
      end
    end
    prev_l2_valid = l2_scrub_valid;
    prev_l2_ready = l2_scrub_ready;
    prev_l2_set   = l2_scrub_set;
    if (gtlb_scrub_valid) begin
      if (!scrub_active) fail("g-tlb offer outside a sweep");
      if (scrub_gtlb_seen[gtlb_scrub_set])
        fail($sformatf("g-tlb set %0d offered twice", gtlb_scrub_set));
      if (gtlb_scrub_ready) begin
        scrub_gtlb_seen[gtlb_scrub_set] = 1'b1;
        scrub_last_accept = cycle;
      end
    end

    all_seen = scrub_gtlb_seen == '1;
    for (int b = 0; b < L2_BANKS; b++) all_seen &= scrub_l2_seen[b] == '1;
    if (sweep_done) begin
      if (!scrub_active || !all_seen) fail("sweep done before every set was accepted");
      if (cycle != scrub_last_accept + SWEEP_LATENCY) begin
        fail($sformatf("sweep done %0d cycles after the last acceptance", cycle - scrub_last_accept
             ));
      end
      scrub_active = 1'b0;
      scrub_last_done = cycle;
      stat_sweeps++;
    end else if (scrub_active && all_seen && cycle > scrub_last_accept + SWEEP_LATENCY) begin
      fail("sweep done missing");
    end
  endtask

  // one clock cycle of stimulus, checks and model update
  task automatic cycle_body();
    update_refs();
    drive();
    #1;
    cycle++;

    // Blocked evictions are read from the design only to show that a test's
    // note timing reached them. The model checks every result.
    if (u_ctx.evict_blocked) evict_blocked_count++;

    if (m_urgent_known) begin
      if (m_urgent_expect && !ctx_urgent) fail("scrub urgent low while a window is half used");
      if (ctx_urgent && !m_urgent_expect && resolves.size() == 0)
        fail("scrub urgent without cause");
    end
    check_done();
    compare_state();
    if (m_ctx_valid[read_ctx_idx]) begin
      ctx_key_t expected;
      int c;
      c = int'(read_ctx_idx);
      expected = '0;
      expected.virt = m_ctx_virt[c];
      expected.vs_atp.mode = m_ctx_as[c].vs_mode;
      expected.vs_atp.id = m_ctx_as[c].asid;
      expected.vs_atp.ppn = m_ctx_as[c].vs_ppn;
      expected.g_atp.mode = m_vmid_key[m_ctx_vidx[c]].g_mode;
      expected.g_atp.id = ASID_W'(m_ctx_vmid[c]);
      expected.g_atp.ppn = m_vmid_key[m_ctx_vidx[c]].g_ppn;
      if (read_key != expected) fail($sformatf("read key of context %0d differs", c));
    end
    check_handshakes();
    for (int copy = 1; copy < KILL_COPIES; copy++) begin
      if (kill_copies[copy] != kill) fail($sformatf("kill copy %0d differs from copy 0", copy));
      if (probe_copies[copy] != va_probe)
        fail($sformatf("probe copy %0d differs from copy 0", copy));
    end
    check_second_stage();
    check_scrub();
    capture_fence();
    update_registers();
  endtask

  // reset cycle, every input quiet and every output checked low
  task automatic reset_body();
    rst_n = 1'b0;
    model_reset();
    // slices may hold a request across reset, it must not be taken
    for (int s = 0; s < NUM_CORES; s++) resolve_valid[s] = 1'($urandom_range(0, 1));
    fence_valid   = 1'b0;
    l2_note_valid = 1'b0;
    g_note_valid  = 1'b0;
    split_valid   = 1'b0;
    for (int r = 0; r < NUM_CUR_REFS; r++) cur_ref[r] = '0;
    for (int r = 0; r < NUM_SLOTS; r++) slot_ref[r] = '0;
    for (int r = 0; r < PENDING_DEPTH; r++) pending_ref[r] = '0;
    for (int r = 0; r < NUM_WALKERS; r++) walker_ref[r] = '0;
    #1;
    cycle++;
    if (resolve_ready != '0 || resolve_done != '0 || fence_status_valid || kill.valid
        || va_probe.valid || gpa_probe.valid || ctx_urgent || sweep_start || sweep_done
        || l2_scrub_valid != '0 || gtlb_scrub_valid || scrub_urgent) begin
      fail("an output is active during reset");
    end
    m_prev_ctx_urgent = 1'b0;
  endtask

  // The only process that touches the clock. Tests set up the next cycle
  // and wait for this event, so every check is compiled once.
  event stepped;
  int   reset_cycles;

  initial begin : stepper
    rst_n = 1'b0;
    forever begin
      @(negedge clk);
      if (reset_cycles > 0) begin
        reset_body();
        reset_cycles--;
      end else begin
        rst_n = 1'b1;
        cycle_body();
      end
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(stepped);
  endtask

  task automatic apply_reset(int cycles);
    reset_cycles = cycles;
    repeat (cycles) @(stepped);
  endtask

  task automatic wait_resolves(longint limit);
    longint waited;
    waited = 0;
    while (waited < limit) begin
      logic busy;
      busy = 1'b0;
      for (int s = 0; s < NUM_CORES; s++) busy |= slice_state[s] != SLICE_IDLE;
      if (!busy && resolves.size() == 0) return;
      step();
      waited++;
    end
    fail("resolves did not finish");
  endtask

  // a fence alone, returns whether it was blocked
  task automatic fence_alone(fence_cmd_t cmd, output logic blocked);
    next_fence = cmd;
    next_fence_valid = 1'b1;
    last_fence_blocked = -1;
    step();
    step();
    if (last_fence_blocked < 0) fail("fence produced no status");
    blocked = last_fence_blocked == 1;
  endtask

  function automatic fence_cmd_t fence_for(fence_kind_e kind, ctx_key_t key, logic all_asid,
                                           logic [VPN_W-1:0] page);
    fence_cmd_t cmd;
    cmd = '0;
    cmd.kind = kind;
    cmd.virt = key.virt;
    cmd.vmid = key.g_atp.id[VMID_W-1:0];
    cmd.asid = key.vs_atp.id;
    cmd.all_asid = all_asid;
    cmd.page = page;
    return cmd;
  endfunction

  task automatic resolve_one(int slice, ctx_key_t key, output ctx_bind_t bind_out);
    request_resolve(slice, key);
    wait_resolves(RESOLVE_BOUND);
    bind_out = slice_bind[slice];
  endtask

  task automatic note_for(ctx_bind_t bind_in, logic global_map, page_size_e size);
    next_l2_note_value = '0;
    next_l2_note_value.vmid_idx = bind_in.vmid_idx;
    next_l2_note_value.ctx_idx = bind_in.ctx_idx;
    next_l2_note_value.global_map = global_map;
    next_l2_note_value.size = size;
    next_l2_note_value.epoch.vs_epoch = m_vs[bind_in.vmid_idx].epoch;
    next_l2_note_value.epoch.ctx_epoch = m_cx[bind_in.ctx_idx].epoch;
    next_l2_note = 1;
  endtask

  task automatic split_for(ctx_bind_t bind_in, logic vs_split, logic g_split, logic global_map);
    next_split_value = '{
        vs_split: vs_split,
        g_split: g_split,
        global_map: global_map,
        vmid_idx: bind_in.vmid_idx,
        ctx_idx: bind_in.ctx_idx
    };
    next_split = 1;
  endtask

  // random background traffic
  int rate_resolve;
  int rate_fence;
  int rate_note;
  int rate_g_note;
  int rate_split;

  task automatic random_traffic(int cycles);
    repeat (cycles) begin
      for (int s = 0; s < NUM_CORES; s++) begin
        if (slice_state[s] == SLICE_IDLE && $urandom_range(0, 999) < rate_resolve) begin
          request_resolve(s, random_pool_key());
        end
      end
      if ($urandom_range(0, 99) < rate_fence) begin
        next_fence = random_fence();
        next_fence_valid = 1'b1;
      end
      if ($urandom_range(0, 99) < rate_note) random_l2_note();
      if ($urandom_range(0, 99) < rate_g_note) random_g_note();
      if ($urandom_range(0, 99) < rate_split) random_split();
      step();
    end
  endtask

  // tests
  task automatic test_resolve_basic();
    ctx_bind_t first;
    ctx_bind_t again;
    ctx_key_t  key;
    pool_vms = 4;
    pool_spaces = 6;
    key = pool_key(1, 1);
    resolve_one(0, key, first);
    if (slice_done_cycle[0] != RESOLVE_LATENCY) begin
      fail($sformatf("allocating resolve took %0d cycles", slice_done_cycle[0]));
    end
    exact_latency_checks++;
    run(3);
    resolve_one(3, key, again);
    if (again != first) fail("second resolve of one key gave another bind");
    if (slice_done_cycle[3] != RESOLVE_LATENCY) fail("hit resolve latency");
    exact_latency_checks++;

    // same key from every slice at once
    key = pool_key(2, 3);
    for (int s = 0; s < NUM_CORES; s++) request_resolve(s, key);
    wait_resolves(200);
    for (int s = 1; s < NUM_CORES; s++) begin
      if (slice_bind[s] != slice_bind[0]) fail("one key resolved to two binds");
    end

    // back to back distinct keys
    for (int round = 0; round < 40; round++) begin
      for (int s = 0; s < NUM_CORES; s++) begin
        if ($urandom_range(0, 1) == 1) request_resolve(s, random_pool_key());
      end
      wait_resolves(400);
      run($urandom_range(0, 4));
    end

    // vmid keys differing only in the root page are distinct
    resolve_one(1, make_key(1'b1, MODE_SV39, 5, 44'h123, MODE_SV39, 1, 44'h55), first);
    resolve_one(2, make_key(1'b1, MODE_SV39, 5, 44'h124, MODE_SV39, 1, 44'h55), again);
    if (first.vmid_idx == again.vmid_idx) fail("hgatp root page not part of the vmid key");
    resolve_one(1, make_key(1'b1, MODE_SV39, 5, 44'h123, MODE_SV39, 1, 44'h56), again);
    if (first.ctx_idx == again.ctx_idx) fail("vsatp root page not part of the context key");
    if (first.vmid_idx != again.vmid_idx) fail("one vmid key gave two vmid entries");

    // a single resolve is answered in fixed time, fresh or not
    for (int round = 0; round < 50; round++) begin
      int s;
      s = $urandom_range(0, NUM_CORES - 1);
      request_resolve(s, random_pool_key());
      wait_resolves(100);
      if (slice_done_cycle[s] != RESOLVE_LATENCY) begin
        fail($sformatf("resolve latency %0d", slice_done_cycle[s]));
      end
      exact_latency_checks++;
      run($urandom_range(1, 3));
    end
  endtask

  // every vm of the pool has a bare vs space, which keys a vmid entry of its own
  task automatic test_resolve_evict();
    pool_vms = 45;
    pool_spaces = 12;
    ref_churn = 4;
    rate_resolve = 40;
    rate_fence = 5;
    rate_note = 30;
    rate_g_note = 10;
    rate_split = 2;
    random_traffic(30000);
    rate_resolve = 0;
    wait_resolves(RESOLVE_BOUND);
    if (stat_vmid_evictions == 0 || stat_ctx_evictions == 0) begin
      fail($sformatf(
           "evictions not exercised: %0d vmid, %0d ctx", stat_vmid_evictions, stat_ctx_evictions));
    end
  endtask

  // pins held by walkers on every context of one vmid while others churn
  task automatic test_evict_pinned();
    ctx_bind_t bind_value;
    pool_vms = 80;
    pool_spaces = 4;
    ref_churn = 0;
    resolve_one(0, pool_key(3, 1), bind_value);
    for (int r = 0; r < NUM_WALKERS; r++) begin
      refs[NUM_CUR_REFS+NUM_SLOTS+PENDING_DEPTH+r] = '{
          valid: 1'b1,
          vmid_idx: bind_value.vmid_idx,
          ctx_idx: bind_value.ctx_idx
      };
    end
    // the slice moves on, the walker refs keep the entry
    for (int round = 0; round < 600; round++) begin
      ctx_bind_t other;
      ctx_key_t  key;
      other = '0;
      key   = random_pool_key();
      if (vm_of(key) == vm_of(pool_key(3, 1))) continue;
      note_for(bind_value, 1'b0, SIZE_4K);
      resolve_one($urandom_range(0, NUM_CORES - 1), key, other);
      if (other == bind_value) fail("a second key bound to the pinned entry");
    end
    if (!m_vmid_valid[bind_value.vmid_idx] || !m_ctx_valid[bind_value.ctx_idx]) begin
      fail("pinned entry lost");
    end
    if (find_vmid(vm_of(pool_key(3, 1))) != int'(bind_value.vmid_idx)) fail("pinned vmid rebound");
    if (stat_vmid_evictions == 0) fail("no vmid eviction");
  endtask

  // A context answered by a hit must stay bound while the slice takes it,
  // even when the next resolve needs a victim at once.
  task automatic test_bind_hold();
    ctx_bind_t bind_value;
    int fresh;
    int pinned_count;
    pool_vms = 3;
    pool_spaces = 4;
    ref_churn = 0;
    fresh = 0;
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      resolve_one(c % 2, make_key(1'b1, MODE_SV39, 3, 44'h77, MODE_SV39, 2, PPN_W'(c)), bind_value);
    end
    if (m_ctx_valid != '1) fail("context table not full");

    // pin most contexts through slots, pending misses and walkers
    pinned_count = 0;
    for (int c = 0; c < CTX_ENTRIES && pinned_count < NUM_REF - NUM_CUR_REFS; c++) begin
      if (c % 4 != 0) begin
        refs[NUM_CUR_REFS+pinned_count] = '{
            valid: 1'b1,
            vmid_idx: VMID_IDX_W'(m_ctx_vidx[c]),
            ctx_idx: CTX_IDX_W'(c)
        };
        pinned_count++;
      end
    end
    run(3);

    for (int round = 0; round < 400; round++) begin
      int target;
      ctx_key_t key;
      do target = $urandom_range(0, CTX_ENTRIES - 1); while (pinned_ctx(target));
      key = make_key(
          m_ctx_virt[target],
          m_vmid_key[m_ctx_vidx[target]].g_mode,
          int'(m_ctx_vmid[target]),
          m_vmid_key[m_ctx_vidx[target]].g_ppn,
          m_ctx_as[target].vs_mode,
          int'(m_ctx_as[target].asid),
          m_ctx_as[target].vs_ppn
      );
      request_resolve(0, key);
      request_resolve(1, make_key(1'b1, MODE_SV39, 3, 44'h77, MODE_SV39, 2, PPN_W'(1000 + fresh)));
      fresh++;
      wait_resolves(200);
      if (int'(slice_bind[0].ctx_idx) != target) fail("hit resolve moved to another context");
      run($urandom_range(0, 2));
    end
    if (stat_ctx_evictions < 300) fail($sformatf("only %0d evictions", stat_ctx_evictions));
  endtask

  task automatic test_fence_kinds();
    logic blocked;
    pool_vms = 12;
    pool_spaces = 10;
    ref_churn = 2;
    for (int round = 0; round < 120; round++) begin
      request_resolve(round % NUM_CORES, random_pool_key());
      wait_resolves(200);
    end
    for (int round = 0; round < 3000; round++) begin
      if ($urandom_range(0, 2) == 0) random_l2_note();
      if ($urandom_range(0, 3) == 0) random_g_note();
      if ($urandom_range(0, 9) == 0) random_split();
      if ($urandom_range(0, 1) == 0) begin
        fence_alone(random_fence(), blocked);
      end else begin
        next_fence = random_fence();
        next_fence_valid = 1'b1;
        step();
      end
    end
    run(4);
  endtask

  task automatic test_used_skip();
    ctx_bind_t bind_value;
    ctx_key_t key;
    logic blocked;
    logic [EPOCH_W-1:0] epoch_before;
    pool_vms = 4;
    pool_spaces = 4;
    key = pool_key(1, 1);
    resolve_one(0, key, bind_value);
    run(2);
    epoch_before = ctx_state.vs_epoch[bind_value.vmid_idx];
    fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
    run(1);
    if (ctx_state.vs_epoch[bind_value.vmid_idx] != epoch_before) fail("unused epoch advanced");
    note_for(bind_value, 1'b0, SIZE_2M);
    run(1);
    fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
    run(1);
    if (ctx_state.vs_epoch[bind_value.vmid_idx] != EPOCH_W'(epoch_before + 1))
      fail("used epoch stayed");
    fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
    run(1);
    if (ctx_state.vs_epoch[bind_value.vmid_idx] != EPOCH_W'(epoch_before + 1))
      fail("second advance");

    // a note in the second cycle of a fence counts only for later fences
    fence_alone(fence_for(FENCE_CTX_EPOCH, key, 1'b0, '0), blocked);
    run(1);
    epoch_before = ctx_state.ctx_epoch[bind_value.ctx_idx];
    next_fence = fence_for(FENCE_CTX_EPOCH, key, 1'b0, '0);
    next_fence_valid = 1'b1;
    step();
    note_for(bind_value, 1'b0, SIZE_4K);
    step();
    run(1);
    if (ctx_state.ctx_epoch[bind_value.ctx_idx] != epoch_before) begin
      fail("note in the fence cycle advanced its own fence");
    end
    fence_alone(fence_for(FENCE_CTX_EPOCH, key, 1'b0, '0), blocked);
    run(1);
    if (ctx_state.ctx_epoch[bind_value.ctx_idx] != EPOCH_W'(epoch_before + 1)) begin
      fail("note in the fence cycle not kept as a use");
    end

    // a stale note sets nothing
    note_for(bind_value, 1'b0, SIZE_4K);
    next_l2_note_value.epoch.ctx_epoch -= 1;
    run(2);
    epoch_before = ctx_state.ctx_epoch[bind_value.ctx_idx];
    fence_alone(fence_for(FENCE_CTX_EPOCH, key, 1'b0, '0), blocked);
    run(1);
    if (ctx_state.ctx_epoch[bind_value.ctx_idx] != epoch_before) fail("stale note counted as use");
  endtask

  task automatic test_floor_block();
    ctx_bind_t bind_value;
    ctx_key_t key;
    ctx_key_t other_key;
    ctx_bind_t other_bind;
    logic blocked;
    int retries;
    pool_vms = 4;
    pool_spaces = 4;
    ready_mode = READY_LOW;
    key = pool_key(1, 1);
    other_key = pool_key(2, 1);
    resolve_one(0, key, bind_value);
    resolve_one(1, other_key, other_bind);
    for (int round = 0; round < 255; round++) begin
      note_for(bind_value, 1'b0, SIZE_4K);
      step();
      fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
      if (blocked) fail($sformatf("advance %0d blocked early", round));
      if (round == 130 && !ctx_urgent) fail("urgent low with a window over half used");
    end
    run(1);
    if (ctx_state.vs_epoch[bind_value.vmid_idx] != 8'd255) fail("epoch not at 255");
    note_for(bind_value, 1'b0, SIZE_4K);
    step();
    fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
    if (!blocked) fail("advance onto the floor not blocked");
    run(2);
    if (ctx_state.vs_epoch[bind_value.vmid_idx] != 8'd255) fail("blocked fence advanced");

    // other registers go on
    note_for(other_bind, 1'b0, SIZE_4K);
    step();
    fence_alone(fence_for(FENCE_VS_EPOCH, other_key, 1'b1, '0), blocked);
    if (blocked) fail("fence on another vmid blocked");

    // the scrubber runs again and the fence goes through after a sweep
    ready_mode = READY_RANDOM;
    retries = 0;
    do begin
      run(50);
      fence_alone(fence_for(FENCE_VS_EPOCH, key, 1'b1, '0), blocked);
      retries++;
    end while (blocked && retries < 100);
    if (blocked) fail("fence still blocked after sweeps");
    if (stat_sweeps < 2) fail("unblocked with fewer than two sweeps");
    run(1200);
    if (ctx_urgent) fail("urgent stays high after the floors caught up");
  endtask

  task automatic test_burst512();
    ctx_bind_t bind_value;
    ctx_bind_t other_bind;
    ctx_key_t key;
    ctx_key_t other_key;
    logic blocked;
    int fills;
    int applied;
    int other_blocked;
    int advances;
    pool_vms = 6;
    pool_spaces = 4;
    key = pool_key(3, 2);
    other_key = pool_key(4, 2);
    resolve_one(0, key, bind_value);
    resolve_one(1, other_key, other_bind);
    fills = 0;
    applied = 0;
    other_blocked = 0;
    advances = 0;
    for (int round = 0; round < 512; round++) begin
      logic [EPOCH_W-1:0] epoch_before;
      logic filled;
      filled = $urandom_range(0, 2) != 0;
      if (filled) begin
        note_for(bind_value, 1'b0, SIZE_4K);
        fills++;
      end
      step();
      epoch_before = ctx_state.vs_epoch[bind_value.vmid_idx];
      do begin
        fence_alone(fence_for(
                    round % 2 == 0 ? FENCE_VS_EPOCH : FENCE_GPA_PROBE, key, 1'b1, VPN_W'(round)),
                    blocked);
        if (blocked) run(8);
      end while (blocked);
      applied++;
      run(1);
      if (ctx_state.vs_epoch[bind_value.vmid_idx] != EPOCH_W'(epoch_before + EPOCH_W'(filled))) begin
        fail($sformatf(
             "fence %0d advanced by %0d after %0d fills",
             round,
             ctx_state.vs_epoch[bind_value.vmid_idx] - epoch_before,
             filled
             ));
      end
      advances += int'(filled);
      if (round % 16 == 0) begin
        note_for(other_bind, 1'b0, SIZE_2M);
        step();
        fence_alone(fence_for(FENCE_VS_EPOCH, other_key, 1'b1, '0), blocked);
        if (blocked) other_blocked++;
      end
    end
    if (applied != 512) fail("burst incomplete");
    if (other_blocked != 0) fail("fences on another vmid blocked during the burst");
    $display("burst: 512 fences, %0d fills, %0d advances, %0d blocked statuses", fills, advances,
             stat_blocked);
  endtask

  task automatic test_split();
    ctx_bind_t bind_a;
    ctx_bind_t bind_b;
    ctx_key_t key_a;
    ctx_key_t key_b;
    logic blocked;
    logic [EPOCH_W-1:0] epoch_before;
    pool_vms = 4;
    pool_spaces = 8;
    key_a = pool_key(1, 1);
    key_b = pool_key(1, 5);
    resolve_one(0, key_a, bind_a);
    resolve_one(1, key_b, bind_b);
    if (bind_a.vmid_idx != bind_b.vmid_idx) fail("one vm gave two vmid entries");

    // context split escalates the address fence of that asid
    note_for(bind_a, 1'b0, SIZE_4K);
    split_for(bind_a, 1'b1, 1'b0, 1'b0);
    step();
    epoch_before = ctx_state.ctx_epoch[bind_a.ctx_idx];
    fence_alone(fence_for(FENCE_VA_PROBE, key_a, 1'b0, 38'h1234), blocked);
    run(1);
    if (ctx_state.ctx_epoch[bind_a.ctx_idx] != EPOCH_W'(epoch_before + 1))
      fail("split not escalated");
    epoch_before = ctx_state.ctx_epoch[bind_a.ctx_idx];
    note_for(bind_a, 1'b0, SIZE_4K);
    step();
    fence_alone(fence_for(FENCE_VA_PROBE, key_a, 1'b0, 38'h1234), blocked);
    run(1);
    if (ctx_state.ctx_epoch[bind_a.ctx_idx] != epoch_before) fail("split bit not cleared");

    // global split escalates to the vmid
    note_for(bind_b, 1'b1, SIZE_4K);
    split_for(bind_b, 1'b1, 1'b0, 1'b1);
    step();
    epoch_before = ctx_state.vs_epoch[bind_b.vmid_idx];
    fence_alone(fence_for(FENCE_VA_PROBE, key_b, 1'b1, 38'h77), blocked);
    run(1);
    if (ctx_state.vs_epoch[bind_b.vmid_idx] != EPOCH_W'(epoch_before + 1)) fail("global split");

    // g split escalates the gpa fence to the g epoch
    next_g_note_value = '{
        vmid_idx: bind_b.vmid_idx,
        size: SIZE_1G,
        g_epoch: ctx_state.g_epoch[bind_b.vmid_idx]
    };
    next_g_note = 1;
    split_for(bind_b, 1'b0, 1'b1, 1'b0);
    step();
    epoch_before = ctx_state.g_epoch[bind_b.vmid_idx];
    fence_alone(fence_for(FENCE_GPA_PROBE, key_b, 1'b1, 38'h99), blocked);
    run(1);
    if (ctx_state.g_epoch[bind_b.vmid_idx] != EPOCH_W'(epoch_before + 1)) fail("g split");

    // split note in the fence cycle itself counts
    note_for(bind_b, 1'b0, SIZE_64K);
    step();
    epoch_before = ctx_state.ctx_epoch[bind_b.ctx_idx];
    next_fence = fence_for(FENCE_VA_PROBE, key_b, 1'b0, 38'h5);
    next_fence_valid = 1'b1;
    step();
    split_for(bind_b, 1'b1, 1'b0, 1'b0);
    step();
    run(1);
    if (ctx_state.ctx_epoch[bind_b.ctx_idx] != EPOCH_W'(epoch_before + 1))
      fail("late split ignored");

    // random split traffic
    for (int round = 0; round < 2000; round++) begin
      if ($urandom_range(0, 1) == 0) random_l2_note();
      if ($urandom_range(0, 3) == 0) random_g_note();
      if ($urandom_range(0, 2) == 0) random_split();
      next_fence = random_fence();
      next_fence.kind = $urandom_range(0, 1) == 0 ? FENCE_VA_PROBE : FENCE_GPA_PROBE;
      next_fence_valid = $urandom_range(0, 1) == 0;
      step();
    end
  endtask

  task automatic test_random();
    pool_vms = 40 + $urandom_range(0, 60);
    pool_spaces = 4 + $urandom_range(0, 12);
    ref_churn = $urandom_range(1, 8);
    rate_resolve = $urandom_range(5, 60);
    rate_fence = $urandom_range(5, 60);
    rate_note = $urandom_range(10, 80);
    rate_g_note = $urandom_range(5, 40);
    rate_split = $urandom_range(0, 10);
    random_traffic(40000);
    rate_resolve = 0;
    rate_fence   = 0;
    wait_resolves(RESOLVE_BOUND);
  endtask

  // Lookup traffic keeps the scrubber off the arrays for long stretches
  // while one hot context and its vmid are fenced after every fill.
  task automatic test_starved();
    ctx_bind_t hot;
    ctx_key_t  hot_key;
    pool_vms = 35;
    pool_spaces = 3;
    ref_churn = 4;
    rate_resolve = 20;
    rate_fence = 20;
    rate_note = 50;
    rate_g_note = 40;
    rate_split = 5;
    hot_key = pool_key(5, 1);
    for (int round = 0; round < 6; round++) begin
      // the random traffic between rounds rebinds slice 7, so the hot context is bound again
      wait_resolves(RESOLVE_BOUND);
      resolve_one(7, hot_key, hot);
      ready_mode = READY_LOW;
      for (int step_index = 0; step_index < 2500; step_index++) begin
        for (int s = 0; s < NUM_CORES - 1; s++) begin
          if (slice_state[s] == SLICE_IDLE && $urandom_range(0, 999) < rate_resolve) begin
            request_resolve(s, random_pool_key());
          end
        end
        if (step_index % 2 == 0) begin
          hot = slice_bind[7];
          note_for(hot, 1'b0, SIZE_4K);
        end else if ($urandom_range(0, 99) < rate_fence) begin
          next_fence = random_fence();
          next_fence_valid = 1'b1;
        end else begin
          next_fence = fence_for($urandom_range(0, 1) == 0 ? FENCE_CTX_EPOCH : FENCE_VS_EPOCH,
                                 hot_key, 1'b1, '0);
          next_fence_valid = 1'b1;
        end
        if ($urandom_range(0, 99) < rate_g_note) random_g_note();
        step();
      end
      ready_mode = READY_RANDOM;
      random_traffic(1500);
    end
    rate_resolve = 0;
    rate_fence   = 0;
    wait_resolves(RESOLVE_BOUND);
    if (stat_blocked == 0) fail("no fence met a floor");
  endtask

  task automatic test_reset_traffic();
    pool_vms = 70;
    pool_spaces = 8;
    for (int round = 0; round < 4; round++) begin
      ref_churn = 4;
      rate_resolve = 30;
      rate_fence = 20;
      rate_note = 40;
      rate_g_note = 10;
      rate_split = 3;
      random_traffic($urandom_range(500, 4000));
      apply_reset($urandom_range(1, 3));

      // A resolve and a fence in the first cycle after reset. Ready stays low
      // in that cycle, so the resolve is taken in the next.
      request_resolve(2, random_pool_key());
      next_fence = random_fence();
      next_fence_valid = 1'b1;
      step();
      if (resolves.size() != 0) fail("resolve taken in the first cycle after reset");
      step();
      if (resolves.size() != 1) fail("resolve not taken in the second cycle after reset");
      rate_resolve = 0;
      rate_fence   = 0;
      wait_resolves(100);
      if (slice_done_cycle[2] != RESOLVE_LATENCY) fail("resolve latency after reset");
    end
  endtask

  task automatic pin_ref(int index, ctx_bind_t bind_in);
    refs[index] = '{valid: 1'b1, vmid_idx: bind_in.vmid_idx, ctx_idx: bind_in.ctx_idx};
  endtask

  // The only unpinned vmid sits on its floor with its used bit clear, so it
  // is the victim, and a fill note around the eviction makes the advance hit
  // the floor after the victim was chosen.
  task automatic evict_vmid_round(int offset);
    ctx_bind_t victim;
    ctx_bind_t other;
    ctx_key_t victim_key;
    ctx_key_t key;
    logic blocked;
    apply_reset(2);
    ready_mode = READY_LOW;
    victim_key = make_key(1'b1, MODE_SV39, 1, 44'h100, MODE_SV39, 1, 44'h200);
    resolve_one(0, victim_key, victim);

    for (int round = 0; round < 255; round++) begin
      note_for(victim, 1'b0, SIZE_4K);
      step();
      fence_alone(fence_for(FENCE_VS_EPOCH, victim_key, 1'b1, '0), blocked);
      if (blocked) fail($sformatf("vs advance %0d blocked early", round));
    end
    run(1);
    if (ctx_state.vs_epoch[victim.vmid_idx] != 8'd255) fail("victim vs epoch not at 255");

    for (int vm = 0; vm < VMID_ENTRIES - 1; vm++) begin
      key = make_key(1'b1, MODE_SV39, 2 + vm, PPN_W'(44'h300 + vm), MODE_SV39, 1, 44'h400);
      resolve_one(vm % NUM_CORES, key, other);
      pin_ref(NUM_CUR_REFS + vm, other);
    end
    if (m_vmid_valid != '1) fail("vmid table not full");
    if (pinned_vmid(int'(victim.vmid_idx))) fail("victim vmid still pinned");

    request_resolve(2, make_key(1'b1, MODE_SV39, 100, 44'h500, MODE_SV39, 1, 44'h600));
    run(offset);
    note_for(victim, 1'b0, SIZE_4K);
    run(40);
    ready_mode = READY_RANDOM;
    wait_resolves(RESOLVE_BOUND);
  endtask

  // The same for a context: the victim is the one context of its vmid whose
  // used bit is clear, and every other context is pinned or used on its floor.
  task automatic evict_ctx_round(int offset);
    ctx_bind_t spare[$];
    ctx_bind_t pinned[$];
    ctx_bind_t other;
    ctx_key_t spare_key;
    ctx_key_t key;
    logic blocked;
    apply_reset(2);
    ready_mode = READY_LOW;
    spare.delete();
    for (int space = 0; space < CTX_ENTRIES - NUM_REF; space++) begin
      key = make_key(1'b1, MODE_SV39, 7, 44'h700, MODE_SV39, space, 44'h800);
      resolve_one(space % NUM_CORES, key, other);
      spare.push_back(other);
    end
    pinned.delete();
    for (int space = 0; space < NUM_REF; space++) begin
      key = make_key(1'b1, MODE_SV48, 9, 44'h900, MODE_SV48, space, 44'ha00);
      resolve_one(space % NUM_CORES, key, other);
      pinned.push_back(other);
    end
    if (m_ctx_valid != '1) fail("context table not full");

    // the current-context registers take their last bind first
    run(2);
    foreach (pinned[i]) pin_ref(i, pinned[i]);

    spare_key = make_key(1'b1, MODE_SV39, 7, 44'h700, MODE_SV39, 0, 44'h800);
    for (int round = 0; round < 255; round++) begin
      foreach (spare[i]) begin
        note_for(spare[i], 1'b0, SIZE_4K);
        step();
      end
      fence_alone(fence_for(FENCE_CTX_EPOCH, spare_key, 1'b1, '0), blocked);
      if (blocked) fail($sformatf("context advance %0d blocked early", round));
    end
    run(1);
    foreach (spare[i]) begin
      if (ctx_state.ctx_epoch[spare[i].ctx_idx] != 8'd255) fail("spare context not at 255");
      if (i > 0) begin
        note_for(spare[i], 1'b0, SIZE_4K);
        step();
      end
    end
    if (pinned_ctx(int'(spare[0].ctx_idx))) fail("victim context still pinned");

    request_resolve(5, make_key(1'b1, MODE_SV48, 9, 44'h900, MODE_SV48, 999, 44'ha00));
    run(offset);
    note_for(spare[0], 1'b0, SIZE_4K);
    run(40);
    ready_mode = READY_RANDOM;
    wait_resolves(RESOLVE_BOUND);
  endtask

  task automatic test_evict_blocked();
    int vmid_blocked;
    int earlier;
    ref_churn = 0;
    for (int offset = 2; offset < 6; offset++) begin
      earlier = evict_blocked_count;
      evict_vmid_round(offset);
      $display("vmid eviction, note after %0d cycles: %0d blocked", offset,
               evict_blocked_count - earlier);
    end
    vmid_blocked = evict_blocked_count;
    for (int offset = 2; offset < 6; offset++) begin
      earlier = evict_blocked_count;
      evict_ctx_round(offset);
      $display("context eviction, note after %0d cycles: %0d blocked", offset,
               evict_blocked_count - earlier);
    end
    $display("blocked evictions: %0d vmid, %0d context", vmid_blocked,
             evict_blocked_count - vmid_blocked);
    if (vmid_blocked == 0) fail("no vmid eviction met its floor");
    if (evict_blocked_count == vmid_blocked) fail("no context eviction met its floor");
    if (stat_vmid_evictions < 4 || stat_ctx_evictions < 4) fail("an eviction did not complete");
  endtask

  // The fence unit takes a fence in every cycle it may, each matching no
  // entry, while most resolves need a victim. An eviction may wait for the
  // first stage at most two cycles.
  task automatic test_evict_fence_stream();
    fence_cmd_t idle_fence;
    int evictions;
    int delayed;
    longint stalls;
    pool_vms = 45;
    pool_spaces = 12;
    ref_churn = 0;
    idle_fence = '0;
    idle_fence.kind = FENCE_CTX_EPOCH;
    idle_fence.virt = 1'b1;
    idle_fence.vmid = VMID_W'(1000);
    idle_fence.asid = ASID_W'(7);
    evictions = 0;
    delayed = 0;
    for (int round = 0; round < 1500; round++) begin
      int s;
      longint waited;
      s = $urandom_range(0, NUM_CORES - 1);
      request_resolve(s, random_pool_key());
      waited = 0;
      while (slice_state[s] != SLICE_IDLE && waited < RESOLVE_BOUND) begin
        next_fence = idle_fence;
        next_fence_valid = 1'b1;
        step();
        waited++;
      end
      if (slice_state[s] != SLICE_IDLE) begin
        fail("resolve behind a fence stream did not finish");
        return;
      end
      stalls = slice_done_cycle[s] - slice_evict_time[s];
      if (stalls < 0 || stalls > EVICT_STALL_MAX * slice_evictions[s]) begin
        fail($sformatf(
             "resolve with %0d evictions took %0d cycles, at most %0d allowed",
             slice_evictions[s],
             slice_done_cycle[s],
             slice_evict_time[s] + EVICT_STALL_MAX * slice_evictions[s]
             ));
      end
      evictions += slice_evictions[s];
      if (stalls > 0) delayed++;
    end
    $display("fence stream: %0d evictions, %0d resolves delayed, %0d fences withheld", evictions,
             delayed, stat_withheld);
    if (stat_vmid_evictions == 0 || stat_ctx_evictions == 0) fail("evictions not exercised");
    if (delayed == 0 || stat_withheld == 0) fail("no eviction waited for a fence");
  endtask

  task automatic test_scrub();
    pool_vms = 4;
    pool_spaces = 4;
    ready_mode = READY_HIGH;
    run(700);
    ready_mode = READY_RANDOM;
    run(3000);
    ready_mode = READY_LOW;
    run(300);
    ready_mode = READY_RANDOM;
    run(2000);
    if (stat_sweeps < 6) fail($sformatf("only %0d sweeps", stat_sweeps));
  endtask

  initial begin
    tb_unit_pkg::read_test_args("resolve_basic", test_name, seed);
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    reset_cycles = 0;
    ready_mode = READY_RANDOM;
    ref_churn = 0;
    rate_resolve = 0;
    rate_fence = 0;
    rate_note = 0;
    rate_g_note = 0;
    rate_split = 0;
    pool_vms = 4;
    pool_spaces = 4;
    apply_reset(3);

    case (test_name)
      "resolve_basic": test_resolve_basic();
      "resolve_evict": test_resolve_evict();
      "evict_pinned": test_evict_pinned();
      "bind_hold": test_bind_hold();
      "fence_kinds": test_fence_kinds();
      "used_skip": test_used_skip();
      "floor_block": test_floor_block();
      "burst512": test_burst512();
      "split": test_split();
      "random": test_random();
      "starved": test_starved();
      "reset_traffic": test_reset_traffic();
      "scrub": test_scrub();
      "evict_blocked": test_evict_blocked();
      "evict_fence_stream": test_evict_fence_stream();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run(10);

    $display(
        "stats: %0d resolves, %0d vmid and %0d ctx evictions, %0d fences, %0d blocked, %0d advances, %0d sweeps, %0d exact latency checks",
        stat_resolves, stat_vmid_evictions, stat_ctx_evictions, stat_fences, stat_blocked,
        stat_advances, stat_sweeps, exact_latency_checks);
    tb_unit_pkg::finish_test(errors);
  end

endmodule
