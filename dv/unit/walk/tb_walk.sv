// the models are behavioural processes that update their own state in place at a clock edge
/* verilator lint_off BLKSEQ */

// model helpers take int indices and whole ptes and read only part of them
/* verilator lint_off UNUSEDSIGNAL */

module tb_walk;
  import dkt_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int NW = NUM_WALKERS;

  // page sizes use the page_size_e encoding
  localparam int SZ_4K = 0;
  localparam int SZ_64K = 1;
  localparam int SZ_2M = 2;
  localparam int SZ_1G = 3;
  localparam int SZ_512G = 4;

  // malformed pte kinds
  typedef enum int {
    BAD_NONE,
    BAD_INVALID,
    BAD_W_NO_R,
    BAD_RESERVED,
    BAD_PBMT,
    BAD_POINTER_BITS,
    BAD_NAPOT,
    BAD_MISALIGNED,
    BAD_NO_A,
    BAD_G_NO_U,
    BAD_POINTER_AT_0,
    BAD_G_NO_R,
    BAD_GPA_RANGE,
    BAD_COUNT
  } bad_e;

  typedef enum int {
    OBS_VSWC,
    OBS_GTLB,
    OBS_READ,
    OBS_DONE
  } obs_e;

  typedef enum int {
    FILL_VSWC,
    FILL_GTLB,
    FILL_GWC,
    FILL_L2
  } fill_e;

  typedef enum int {
    FENCE_KILL,
    FENCE_PROBE
  } fence_e;

  // what the walker showed on its request ports, in order
  typedef struct {
    obs_e kind;
    logic [55:0] value;
    longint cycle;
    longint first_valid;
    walk_result_t result;
    tlb_epoch_t epoch_now;
  } obs_t;

  // what the walker was told
  typedef struct {
    obs_e kind;
    bit hit;
    bit table_hit;
    int level;
    logic [PPN_W-1:0] ppn;
    int size;
    g_perm_t perm;
    logic [1:0] pbmt;
    bit global_map;
    logic [63:0] data;
    bit error;
    longint cycle;
  } answer_t;

  typedef struct {
    fence_e kind;
    longint cycle;
    logic [VMID_ENTRIES-1:0] vmid_mask;
    logic [CTX_ENTRIES-1:0] ctx_mask;
    logic [VPN_W-1:0] vpn;
  } fence_t;

  typedef struct {
    fill_e  kind;
    longint cycle;
    string  text;
  } fill_t;

  // second-stage result of the reference
  typedef struct {
    bit fault;
    bit out_of_range;
    int size;
    logic [PPN_W-1:0] host;
    g_perm_t perm;
    logic [1:0] pbmt;
    logic [PPN_W-1:0] tables[4];
    bit table_seen[4];
  } gref_t;

  // expected walk result
  typedef struct {
    fault_point_e point;
    fault_class_e fault_class;
    bit implicit;
    logic [PA_W-1:0] gpa;
    logic [PPN_W-1:0] host;
    int size;
    int vs_size;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    logic [1:0] pbmt;
    bit global_map;
    logic [PPN_W-1:0] final_gppn;
    logic [PPN_W-1:0] vs_tables[4];
    bit vs_table_seen[4];
    bit vs_table_global[4];
  } ref_t;

  typedef struct {
    int ctx;
    logic [VPN_W-1:0] vpn;
    longint start_cycle;
    int id;
  } walk_t;

  typedef struct {
    int vmid;
    int ctx;
    logic [EPOCH_W-1:0] vs_epoch;
    logic [EPOCH_W-1:0] ctx_epoch;
    logic [VPN_W-1:0] vpn;
    int level;
    logic [PPN_W-1:0] ppn;
    bit global_map;
  } vswc_entry_t;

  typedef struct {
    int vmid;
    logic [EPOCH_W-1:0] g_epoch;
    logic [GPPN_W-1:0] gppn;
    int size;
    int level;
    bit leaf;
    logic [PPN_W-1:0] ppn;
    g_perm_t perm;
    logic [1:0] pbmt;
  } g_entry_t;

  typedef struct {
    int walker;
    longint due;
    bit hit;
    bit table_hit;
    int level;
    logic [PPN_W-1:0] ppn;
    int size;
    g_perm_t perm;
    logic [1:0] pbmt;
    bit global_map;
  } cache_answer_t;

  typedef struct {
    int walker;
    longint due;
    logic [63:0] data;
    logic [1:0] resp;
  } read_t;

  typedef struct {
    int ctx;
    logic [VPN_W-1:0] vpn;
  } mapping_t;

  // one request that a walk serves, as the vs permission check sees it
  typedef struct {
    access_e access;
    bit priv_s;
    bit sum;
    bit mxr;
    bit hlvx;
  } need_request_t;

  typedef need_request_t request_list_t[$];

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int reset_generation;
  string test_name;
  int unsigned seed;

  // dut ports
  logic start_valid;
  logic start_ready;
  walk_start_t start;
  logic [NW-1:0] walker_free;
  logic [NW-1:0] walker_attach_ok;
  vs_need_t [NW-1:0] walker_need;
  logic done_valid;
  logic done_ready;
  walk_done_t done;
  ctx_ref_t [NW-1:0] walker_ref;
  logic [CTX_IDX_W-1:0] ctx_read_idx;
  ctx_key_t ctx_read_key;
  ctx_state_t ctx_state;
  ctx_kill_t kill;
  va_probe_t va_probe;
  logic ar_valid;
  logic ar_ready;
  axi_ar_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r_beat;
  logic vswc_req_valid;
  logic vswc_req_ready;
  vswc_req_t vswc_req;
  logic vswc_resp_valid;
  vswc_resp_t vswc_resp;
  logic vswc_fill_valid;
  logic vswc_fill_ready;
  vswc_fill_t vswc_fill;
  logic gtlb_req_valid;
  logic gtlb_req_ready;
  gtlb_req_t gtlb_req;
  logic gtlb_resp_valid;
  gtlb_resp_t gtlb_resp;
  logic gtlb_fill_valid;
  logic gtlb_fill_ready;
  gtlb_fill_t gtlb_fill;
  logic gwc_fill_valid;
  logic gwc_fill_ready;
  gwc_fill_t gwc_fill;
  logic l2_fill_valid;
  logic l2_fill_ready;
  l2_fill_t l2_fill;
  logic split_valid;
  split_note_t split;
  logic restart_hold;

  dkt_walk u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .start_valid_i     (start_valid),
    .start_ready_o     (start_ready),
    .start_i           (start),
    .walker_free_o     (walker_free),
    .walker_attach_ok_o(walker_attach_ok),
    .walker_need_i     (walker_need),
    .done_valid_o      (done_valid),
    .done_ready_i      (done_ready),
    .done_o            (done),
    .walker_ref_o      (walker_ref),
    .ctx_read_idx_o    (ctx_read_idx),
    .ctx_read_key_i    (ctx_read_key),
    .ctx_state_i       (ctx_state),
    .kill_i            (kill),
    .va_probe_i        (va_probe),
    .restart_hold_o    (restart_hold),
    .ar_valid_o        (ar_valid),
    .ar_ready_i        (ar_ready),
    .ar_o              (ar),
    .r_valid_i         (r_valid),
    .r_ready_o         (r_ready),
    .r_i               (r_beat),
    .vswc_req_valid_o  (vswc_req_valid),
    .vswc_req_ready_i  (vswc_req_ready),
    .vswc_req_o        (vswc_req),
    .vswc_resp_valid_i (vswc_resp_valid),
    .vswc_resp_i       (vswc_resp),
    .vswc_fill_valid_o (vswc_fill_valid),
    .vswc_fill_ready_i (vswc_fill_ready),
    .vswc_fill_o       (vswc_fill),
    .gtlb_req_valid_o  (gtlb_req_valid),
    .gtlb_req_ready_i  (gtlb_req_ready),
    .gtlb_req_o        (gtlb_req),
    .gtlb_resp_valid_i (gtlb_resp_valid),
    .gtlb_resp_i       (gtlb_resp),
    .gtlb_fill_valid_o (gtlb_fill_valid),
    .gtlb_fill_ready_i (gtlb_fill_ready),
    .gtlb_fill_o       (gtlb_fill),
    .gwc_fill_valid_o  (gwc_fill_valid),
    .gwc_fill_ready_i  (gwc_fill_ready),
    .gwc_fill_o        (gwc_fill),
    .l2_fill_valid_o   (l2_fill_valid),
    .l2_fill_ready_i   (l2_fill_ready),
    .l2_fill_o         (l2_fill),
    .split_valid_o     (split_valid),
    .split_o           (split)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // knobs set by each test
  int ar_ready_pct = 80;
  int read_latency_min = 1;
  int read_latency_max = 6;
  int read_error_pct = 0;
  bit error_word_set = 0;
  logic [PA_W-4:0] error_word;
  int cache_latency_min = 1;
  int cache_latency_max = 3;
  int cache_ready_pct = 80;
  int fill_ready_pct = 80;
  int done_ready_pct = 80;
  int vswc_mode = 0;
  int gtlb_mode = 0;
  int cache_hit_pct = 50;
  int window_size = -1;
  bit vswc_global_random = 0;

  localparam int CACHE_RANDOM = 0;
  localparam int CACHE_MISS = 1;
  localparam int CACHE_DEEPEST = 2;

  mapping_t mappings[$];
  bit walk_active[NW];
  int last_walker;
  logic [NW-1:0] free_previous;
  longint done_first_valid;
  bit done_pending;

  // counters the tests read
  int reads_of[NW];
  int requests_of[NW];
  int answers_of[NW];
  obs_e request_kinds[NW][$];
  int restarts_of[NW];
  int wide_gpa_faults;
  longint answer_cycle_of[NW];
  longint free_cycle_of[NW];
  int fills_of[NW];
  longint result_cycle_of[NW];
  walk_result_t result_of[NW];
  int walks_done;
  int restarts;
  int no_fill_answers;
  int commits_cut;
  int no_fill_after_fills;
  int faults_seen[3];
  int final_g_access_faults;
  int gtlb_implicit_faults;
  int fills_seen[4];
  int shadows_running;
  int dones_of[NW];
  int global_answers[4][2];
  int global_fills[4][2];
  int l2_global_fills[2];
  int global_by_answer;
  int global_by_entries;

  //--------------------------------------------------------------------------
  // memory and page tables
  //--------------------------------------------------------------------------

  localparam int WORD_BITS = PA_W - 3;
  logic [63:0] mem[logic [WORD_BITS-1:0]];

  logic [PPN_W-1:0] host_next;

  int vm_g_levels[VMID_ENTRIES];
  logic [PPN_W-1:0] vm_g_root[VMID_ENTRIES];
  logic [PPN_W-1:0] vm_window[VMID_ENTRIES];
  int vm_window_left[VMID_ENTRIES];

  ctx_key_t ctx_keys[CTX_ENTRIES];
  int ctx_vmid[CTX_ENTRIES];
  int ctx_vs_levels[CTX_ENTRIES];
  int contexts[$];

  logic [EPOCH_W-1:0] vs_epoch[VMID_ENTRIES];
  logic [EPOCH_W-1:0] g_epoch[VMID_ENTRIES];
  logic [EPOCH_W-1:0] ctx_epoch[CTX_ENTRIES];

  assign ctx_read_key = ctx_keys[ctx_read_idx];

  always_comb begin
    ctx_state = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      ctx_state.vs_epoch[v] = vs_epoch[v];
      ctx_state.g_epoch[v]  = g_epoch[v];
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      ctx_state.ctx_epoch[c] = ctx_epoch[c];
    end
  end

  function automatic logic [63:0] mem_read(logic [WORD_BITS-1:0] word);
    return mem.exists(word) ? mem[word] : 64'h0;
  endfunction

  // helpers that read only their arguments are kept out of line, because inlining them at every
  // call site made Verilator's gate pass many times slower on this testbench
  function automatic bit coin();
    /*verilator no_inline_task*/
    return $urandom_range(0, 1) == 1;
  endfunction

  // a napot group is rewritten as a whole, as software must
  int table_version;

  function automatic void write_pte(logic [WORD_BITS-1:0] word, logic [63:0] old, logic [63:0] pte);
    table_version++;
    if (old[63] && (old[1] || old[3])) begin
      for (int i = 0; i < 16; i++) mem[(word&~WORD_BITS'(15))+WORD_BITS'(i)] = pte;
    end else begin
      mem[word] = pte;
    end
  endfunction

  function automatic int size_bits(int size);
    /*verilator no_inline_task*/
    case (size)
      SZ_4K:   return 0;
      SZ_64K:  return 4;
      SZ_2M:   return 9;
      SZ_1G:   return 18;
      default: return 27;
    endcase
  endfunction

  function automatic logic [PPN_W-1:0] low_mask(int size);
    /*verilator no_inline_task*/
    return (PPN_W'(1) << size_bits(size)) - 1;
  endfunction

  function automatic int size_of_level(int level);
    /*verilator no_inline_task*/
    case (level)
      0: return SZ_4K;
      1: return SZ_2M;
      2: return SZ_1G;
      default: return SZ_512G;
    endcase
  endfunction

  function automatic int level_of_size(int size);
    /*verilator no_inline_task*/
    case (size)
      SZ_4K, SZ_64K: return 0;
      SZ_2M: return 1;
      SZ_1G: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic logic [PPN_W-1:0] host_alloc(int size);
    logic [PPN_W-1:0] base;
    base = (host_next + low_mask(size)) & ~low_mask(size);
    host_next = base + (PPN_W'(1) << size_bits(size));
    return base;
  endfunction

  // pte fields as the privileged specification lays them out
  function automatic logic [63:0] make_pte(logic [PPN_W-1:0] ppn, bit r, bit w, bit x, bit u, bit g,
                                           bit a, bit d, bit n, logic [1:0] pbmt);
    /*verilator no_inline_task*/
    logic [63:0] pte;
    pte = '0;
    pte[0] = 1'b1;
    pte[1] = r;
    pte[2] = w;
    pte[3] = x;
    pte[4] = u;
    pte[5] = g;
    pte[6] = a;
    pte[7] = d;
    pte[53:10] = ppn;
    pte[62:61] = pbmt;
    pte[63] = n;
    return pte;
  endfunction

  function automatic logic [PPN_W-1:0] pte_ppn(logic [63:0] pte);
    /*verilator no_inline_task*/
    return pte[53:10];
  endfunction

  function automatic bit pte_is_leaf(logic [63:0] pte);
    /*verilator no_inline_task*/
    return pte[1] || pte[3];
  endfunction

  // 1 when the pte may not be used whatever the access
  function automatic bit pte_bad(logic [63:0] pte, int level, bit g_stage);
    /*verilator no_inline_task*/
    bit v, r, w, x, u, a, d, n;
    logic [1:0] pbmt;
    logic [PPN_W-1:0] ppn;
    v = pte[0];
    r = pte[1];
    w = pte[2];
    x = pte[3];
    u = pte[4];
    a = pte[6];
    d = pte[7];
    n = pte[63];
    pbmt = pte[62:61];
    ppn = pte[53:10];
    if (!v || (w && !r) || pte[60:54] != 0 || pbmt == 2'd3) return 1;
    if (!r && !x) return level == 0 || pbmt != 0 || n || d || a || u;
    if (!a) return 1;
    if (g_stage && !u) return 1;
    if (n && (level != 0 || ppn[3:0] != 4'b1000)) return 1;
    if (level > 0 && (ppn & low_mask(size_of_level(level))) != 0) return 1;
    return 0;
  endfunction

  function automatic int pte_size(logic [63:0] pte, int level);
    /*verilator no_inline_task*/
    return pte[63] ? SZ_64K : size_of_level(level);
  endfunction

  function automatic logic [PPN_W-1:0] merge_page(logic [PPN_W-1:0] leaf, logic [PPN_W-1:0] page,
                                                  int size);
    /*verilator no_inline_task*/
    return (leaf & ~low_mask(size)) | (page & low_mask(size));
  endfunction

  function automatic logic [10:0] table_index(logic [PPN_W-1:0] page, int level, bit wide_root);
    /*verilator no_inline_task*/
    logic [PPN_W-1:0] shifted;
    shifted = page >> (9 * level);
    return wide_root ? shifted[10:0] : {2'b00, shifted[8:0]};
  endfunction

  function automatic logic [8:0] vs_slot(logic [PPN_W-1:0] vpn, int level);
    /*verilator no_inline_task*/
    logic [PPN_W-1:0] shifted;
    shifted = vpn >> (9 * level);
    return shifted[8:0];
  endfunction

  function automatic logic [WORD_BITS-1:0] word_of(logic [PPN_W-1:0] table_ppn, logic [10:0] index);
    /*verilator no_inline_task*/
    return {table_ppn, 9'h0} + WORD_BITS'(index);
  endfunction

  function automatic bit gpa_beyond(logic [PPN_W-1:0] gppn, int g_levels);
    /*verilator no_inline_task*/
    return g_levels == 3 ? (gppn >> 29) != 0 : (gppn >> 38) != 0;
  endfunction

  // the table a vs or g walk reads at a level
  function automatic logic [VPN_W-1:0] span_mask(int level);
    /*verilator no_inline_task*/
    return ~((VPN_W'(1) << (9 * (level + 1))) - 1);
  endfunction

  function automatic int capped(int size);
    /*verilator no_inline_task*/
    return size == SZ_512G ? SZ_1G : size;
  endfunction

  // vs permission model
  bit every_class[NW];
  request_list_t need_requests[NW];
  request_list_t all_requests;

  function automatic request_list_t every_request();
    request_list_t list;
    for (int kind = 0; kind < 3; kind++) begin
      for (int flags = 0; flags < 16; flags++) begin
        need_request_t request;
        request.access = access_e'(kind);
        request.priv_s = flags[0];
        request.sum = flags[1];
        request.mxr = flags[2];
        request.hlvx = flags[3];
        if (request.hlvx && request.access != ACC_LOAD) continue;
        list.push_back(request);
      end
    end
    return list;
  endfunction

  function automatic bit vs_request_allows(need_request_t request, vs_perm_t perm);
    /*verilator no_inline_task*/
    if (!request.priv_s && !perm.u) return 0;
    if (request.priv_s && perm.u && (request.access == ACC_EXEC || !request.sum)) return 0;
    case (request.access)
      ACC_STORE: return perm.w && perm.d;
      ACC_EXEC:  return perm.x;
      default:   return request.hlvx ? perm.x : perm.r || (request.mxr && perm.x);
    endcase
  endfunction

  function automatic bit requests_allow(request_list_t requests, vs_perm_t perm);
    foreach (requests[i]) begin
      if (vs_request_allows(requests[i], perm)) return 1;
    end
    return 0;
  endfunction

  function automatic bit vs_leaf_allows(int w, vs_perm_t perm);
    return requests_allow(every_class[w] ? all_requests : need_requests[w], perm);
  endfunction

  // Class bit of a request on walker_need_i. A fetch with sum set counts as plain supervisor,
  // because sum never opens a u page to a fetch.
  function automatic vs_need_t need_class(need_request_t request);
    /*verilator no_inline_task*/
    int user;
    int right;
    if (!request.priv_s) user = dkt_pte_pkg::VS_USER_U;
    else if (request.sum && request.access != ACC_EXEC) user = dkt_pte_pkg::VS_USER_S_SUM;
    else user = dkt_pte_pkg::VS_USER_S;
    case (request.access)
      ACC_STORE: right = dkt_pte_pkg::VS_RIGHT_WRITE;
      ACC_EXEC:  right = dkt_pte_pkg::VS_RIGHT_EXEC;
      default: begin
        if (request.hlvx) right = dkt_pte_pkg::VS_RIGHT_EXEC;
        else if (request.mxr) right = dkt_pte_pkg::VS_RIGHT_READ_EXEC;
        else right = dkt_pte_pkg::VS_RIGHT_READ;
      end
    endcase
    return vs_need_t'(1) << (user * VS_RIGHT_CLASSES + right);
  endfunction

  function automatic vs_need_t need_mask(request_list_t requests);
    vs_need_t mask;
    mask = '0;
    foreach (requests[i]) mask |= need_class(requests[i]);
    return mask;
  endfunction

  // second stage of the reference, from the root
  function automatic gref_t g_reference(int vmid, logic [PPN_W-1:0] gppn);
    gref_t result;
    int root;
    logic [PPN_W-1:0] table_ppn;
    result = '{default: 0};
    root   = vm_g_levels[vmid] - 1;
    if (gpa_beyond(gppn, vm_g_levels[vmid])) begin
      result.fault = 1;
      result.out_of_range = 1;
      return result;
    end
    table_ppn = vm_g_root[vmid];
    for (int level = root; level >= 0; level--) begin
      logic [63:0] pte;
      pte = mem_read(word_of(table_ppn, table_index(gppn, level, level == root)));
      result.tables[level] = table_ppn;
      result.table_seen[level] = 1;
      if (pte_bad(pte, level, 1)) begin
        result.fault = 1;
        return result;
      end
      if (pte_is_leaf(pte)) begin
        result.size = pte_size(pte, level);
        result.host = merge_page(pte_ppn(pte), gppn, result.size);
        result.perm = '{r: pte[1], w: pte[2], x: pte[3], d: pte[7]};
        result.pbmt = pte[62:61];
        return result;
      end
      table_ppn = pte_ppn(pte);
    end
    result.fault = 1;
    return result;
  endfunction

  function automatic logic [PPN_W-1:0] guest_to_host_try(int vmid, logic [PPN_W-1:0] gppn,
                                                         output bit ok);
    gref_t g;
    ok = 1;
    if (vm_g_levels[vmid] == 0) return gppn;
    g  = g_reference(vmid, gppn);
    ok = !g.fault;
    return g.host;
  endfunction

  function automatic logic [PPN_W-1:0] guest_to_host(int vmid, logic [PPN_W-1:0] gppn);
    gref_t g;
    if (vm_g_levels[vmid] == 0) return gppn;
    g = g_reference(vmid, gppn);
    if (g.fault) $fatal(1, "table page %h of vmid %0d is not mapped", gppn, vmid);
    return g.host;
  endfunction

  function automatic void combine(ref ref_t t, input bit vs_active, input int g_size);
    /*verilator no_inline_task*/
    int vs_span;
    vs_span = vs_active ? t.vs_size : SZ_512G;
    t.size  = capped(vs_span < g_size ? vs_span : g_size);
    if (!vs_active) t.vs_size = t.size;
  endfunction

  // guest-page fault on the implicit read of a vs table
  function automatic void implicit_fault(ref ref_t t, input logic [PPN_W-1:0] table_gppn,
                                         logic [PPN_W-1:0] vpn, int level);
    /*verilator no_inline_task*/
    t.point = FAULT_AT_VS;
    t.fault_class = FAULT_GUEST_PAGE;
    t.implicit = 1;
    t.gpa = {table_gppn, vs_slot(vpn, level), 3'b000};
  endfunction

  function automatic void final_g_fault(ref ref_t t, input logic [PPN_W-1:0] final_gppn);
    /*verilator no_inline_task*/
    t.point = FAULT_AT_FINAL_G;
    t.fault_class = FAULT_GUEST_PAGE;
    t.gpa = {final_gppn, 12'h0};
  endfunction

  // Full reference translation from the roots, walk caches not involved. With a walker, a vs leaf
  // of a two-stage walk is also checked against the requests that walker serves.
  function automatic ref_t translate(int ctx, logic [VPN_W-1:0] vpn, int walker = -1);
    ref_t t;
    int vmid;
    int vs_levels;
    int g_levels;
    bit vs_active;
    bit g_active;
    int level;
    int g_size;
    logic [1:0] vs_pbmt;
    logic [1:0] g_pbmt;
    logic [PPN_W-1:0] table_gppn;
    logic [PPN_W-1:0] final_gppn;
    gref_t g;

    t = '{point: FAULT_AT_NONE, fault_class: FAULT_PAGE, default: 0};
    t.vs_perm = '1;
    t.g_perm = '1;
    vmid = ctx_vmid[ctx];
    vs_levels = ctx_vs_levels[ctx];
    g_levels = vm_g_levels[vmid];
    vs_active = vs_levels != 0;
    g_active = g_levels != 0;
    g_size = SZ_512G;
    vs_pbmt = 0;
    g_pbmt = 0;

    if (vs_active) begin
      level = vs_levels - 1;
      table_gppn = ctx_keys[ctx].vs_atp.ppn;
      forever begin
        logic [PPN_W-1:0] host;
        logic [63:0] pte;
        if (g_active) begin
          if (gpa_beyond(table_gppn, g_levels)) begin
            implicit_fault(t, table_gppn, PPN_W'(vpn), level);
            return t;
          end
          g = g_reference(vmid, table_gppn);
          if (g.fault || !g.perm.r) begin
            implicit_fault(t, table_gppn, PPN_W'(vpn), level);
            return t;
          end
          host = g.host;
        end else begin
          host = table_gppn;
        end
        t.vs_tables[level] = host;
        t.vs_table_seen[level] = 1;
        t.vs_table_global[level] = t.global_map;
        pte = mem_read(word_of(host, table_index(PPN_W'(vpn), level, 0)));
        if (pte_bad(pte, level, 0)) begin
          t.point = FAULT_AT_VS;
          t.fault_class = FAULT_PAGE;
          return t;
        end
        t.global_map |= pte[5];
        if (!pte_is_leaf(pte)) begin
          level--;
          table_gppn = pte_ppn(pte);
          continue;
        end
        t.vs_size = pte_size(pte, level);
        t.vs_perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
        vs_pbmt = pte[62:61];
        final_gppn = merge_page(pte_ppn(pte), PPN_W'(vpn), t.vs_size);
        break;
      end
    end else begin
      final_gppn = PPN_W'(vpn);
    end

    t.final_gppn = final_gppn;
    if (g_active && vs_active && walker >= 0 && !vs_leaf_allows(walker, t.vs_perm)) begin
      t.point = FAULT_AT_VS_PERM;
      t.fault_class = FAULT_PAGE;
      return t;
    end
    if (g_active) begin
      if (gpa_beyond(final_gppn, g_levels)) begin
        final_g_fault(t, final_gppn);
        return t;
      end
      g = g_reference(vmid, final_gppn);
      if (g.fault) begin
        final_g_fault(t, final_gppn);
        return t;
      end
      t.host   = g.host;
      g_size   = g.size;
      t.g_perm = g.perm;
      g_pbmt   = g.pbmt;
    end else begin
      t.host = final_gppn;
    end
    t.pbmt = vs_pbmt != 0 ? vs_pbmt : g_pbmt;
    combine(t, vs_active, g_size);
    return t;
  endfunction

  //--------------------------------------------------------------------------
  // table building
  //--------------------------------------------------------------------------

  function automatic logic [WORD_BITS-1:0] g_leaf_word(int vmid, logic [PPN_W-1:0] gppn, int target,
                                                       output bit ok);
    int root;
    logic [PPN_W-1:0] table_ppn;
    ok = 0;
    root = vm_g_levels[vmid] - 1;
    table_ppn = vm_g_root[vmid];
    for (int level = root; level > target; level--) begin
      logic [WORD_BITS-1:0] word;
      logic [63:0] pte;
      word = word_of(table_ppn, table_index(gppn, level, level == root));
      pte  = mem_read(word);
      if (!pte[0]) begin
        logic [PPN_W-1:0] fresh;
        fresh = host_alloc(SZ_4K);
        mem[word] = make_pte(fresh, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        table_ppn = fresh;
      end else if (pte_is_leaf(pte) || pte_bad(pte, level, 1)) begin
        return '0;
      end else begin
        table_ppn = pte_ppn(pte);
      end
    end
    ok = 1;
    return word_of(table_ppn, table_index(gppn, target, target == root));
  endfunction

  function automatic bit g_map(int vmid, logic [PPN_W-1:0] gppn, int size, logic [PPN_W-1:0] host,
                               bit w, bit x, bit d, logic [1:0] pbmt);
    bit ok;
    int count;
    logic [WORD_BITS-1:0] word;
    logic [PPN_W-1:0] leaf;
    if (level_of_size(size) > vm_g_levels[vmid] - 1) return 0;
    count = size == SZ_64K ? 16 : 1;
    word  = g_leaf_word(vmid, gppn & ~low_mask(size), level_of_size(size), ok);
    if (!ok) return 0;
    for (int i = 0; i < count; i++) begin
      if (mem_read(word + WORD_BITS'(i)) != 0) return 0;
    end
    leaf = size == SZ_64K ? ((host & ~low_mask(SZ_64K)) | 8) : host;
    for (int i = 0; i < count; i++) begin
      mem[word+WORD_BITS'(i)] = make_pte(leaf, 1, w, x, 1, 0, 1, d, size == SZ_64K, pbmt);
    end
    return 1;
  endfunction

  // guest pages for vs tables come from g-mapped windows of random size
  function automatic logic [PPN_W-1:0] guest_table_page(int vmid);
    logic [PPN_W-1:0] page;
    if (vm_g_levels[vmid] == 0) return host_alloc(SZ_4K);
    while (vm_window_left[vmid] == 0) begin
      int size;
      logic [PPN_W-1:0] base;
      logic [PPN_W-1:0] host;
      size = window_size >= 0 ? window_size : $urandom_range(0, vm_g_levels[vmid] == 4 ? 4 : 3);
      base = (PPN_W'({$urandom, $urandom}) & ((PPN_W'(1) << (vm_g_levels[vmid] == 4 ? 38 : 29)) - 1))
           & ~low_mask(size);
      host = host_alloc(size);
      if (g_map(vmid, base, size, host, coin(), coin(), 1, 2'($urandom_range(0, 2)))) begin
        vm_window[vmid] = base;
        vm_window_left[vmid] = size == SZ_4K ? 1 : 16;
      end
    end
    page = vm_window[vmid];
    vm_window[vmid]++;
    vm_window_left[vmid]--;
    return page;
  endfunction

  function automatic bit vs_map(int ctx, logic [VPN_W-1:0] vpn, int size, logic [PPN_W-1:0] gppn,
                                bit r, bit w, bit x, bit u, bit g, bit d, logic [1:0] pbmt);
    int vmid;
    int root;
    int target;
    int count;
    logic [PPN_W-1:0] table_gppn;
    logic [PPN_W-1:0] host;
    logic [PPN_W-1:0] leaf;
    logic [WORD_BITS-1:0] word;
    vmid   = ctx_vmid[ctx];
    root   = ctx_vs_levels[ctx] - 1;
    target = level_of_size(size);
    if (target > root) return 0;
    table_gppn = ctx_keys[ctx].vs_atp.ppn;
    for (int level = root; level > target; level--) begin
      logic [63:0] pte;
      host = guest_to_host(vmid, table_gppn);
      word = word_of(host, table_index(PPN_W'(vpn), level, 0));
      pte  = mem_read(word);
      if (!pte[0]) begin
        logic [PPN_W-1:0] fresh;
        fresh = guest_table_page(vmid);
        mem[word] = make_pte(fresh, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        table_gppn = fresh;
      end else if (pte_is_leaf(pte) || pte_bad(pte, level, 0)) begin
        return 0;
      end else begin
        table_gppn = pte_ppn(pte);
      end
    end
    host  = guest_to_host(vmid, table_gppn);
    count = size == SZ_64K ? 16 : 1;
    word  = word_of(host, table_index(PPN_W'(vpn & ~low_mask(size)), target, 0));
    for (int i = 0; i < count; i++) begin
      if (mem_read(word + WORD_BITS'(i)) != 0) return 0;
    end
    leaf = size == SZ_64K ? ((gppn & ~low_mask(SZ_64K)) | 8) : gppn;
    for (int i = 0; i < count; i++) begin
      mem[word+WORD_BITS'(i)] = make_pte(leaf, r, w, x, u, g, 1, d, size == SZ_64K, pbmt);
    end
    return 1;
  endfunction

  function automatic int vmid_setup(int vmid, int g_levels);
    vm_g_levels[vmid] = g_levels;
    vm_window_left[vmid] = 0;
    if (g_levels != 0) vm_g_root[vmid] = host_alloc(SZ_64K);
    return vmid;
  endfunction

  function automatic void ctx_setup(int ctx, int vmid, bit virt, int vs_levels);
    ctx_key_t key;
    key = '0;
    key.virt = virt;
    key.vs_atp.mode = vs_levels == 3 ? MODE_SV39 : vs_levels == 4 ? MODE_SV48 : MODE_BARE;
    key.vs_atp.id = ASID_W'(ctx);
    if (virt) begin
      key.g_atp.mode = vm_g_levels[vmid] == 3 ? MODE_SV39 : vm_g_levels[vmid] == 4 ? MODE_SV48 :
                       MODE_BARE;
      key.g_atp.id = ASID_W'(vmid);
      key.g_atp.ppn = vm_g_levels[vmid] != 0 ? vm_g_root[vmid] : '0;
    end
    ctx_keys[ctx] = key;
    ctx_vmid[ctx] = vmid;
    ctx_vs_levels[ctx] = vs_levels;
    if (vs_levels != 0) begin
      ctx_keys[ctx].vs_atp.ppn = guest_table_page(vmid);
    end
    contexts.push_back(ctx);
  endfunction

  function automatic int va_bits(int ctx);
    if (ctx_vs_levels[ctx] == 3) return 26;
    if (ctx_vs_levels[ctx] == 4) return 35;
    return vm_g_levels[ctx_vmid[ctx]] == 3 ? 29 : 38;
  endfunction

  function automatic logic [PPN_W-1:0] random_page(int bits, int size);
    /*verilator no_inline_task*/
    logic [PPN_W-1:0] page;
    page = PPN_W'({$urandom, $urandom}) & ((PPN_W'(1) << bits) - 1);
    return page & ~low_mask(size);
  endfunction

  function automatic int random_size(int max_size);
    /*verilator no_inline_task*/
    int size;
    size = $urandom_range(0, max_size);
    return size;
  endfunction

  // builds one translation, returns the page to walk
  function automatic bit map_page(int ctx, int vs_size, int g_size, output logic [VPN_W-1:0] vpn);
    int vmid;
    bit vs_active;
    bit g_active;
    logic [PPN_W-1:0] va_base;
    logic [PPN_W-1:0] gpa_base;
    logic [PPN_W-1:0] gpa;
    logic [PPN_W-1:0] host;
    vmid = ctx_vmid[ctx];
    vs_active = ctx_vs_levels[ctx] != 0;
    g_active = vm_g_levels[vmid] != 0;
    for (int attempt = 0; attempt < 50; attempt++) begin
      int span;
      span = vs_active ? vs_size : g_size;
      va_base = random_page(va_bits(ctx), span);
      vpn = VPN_W'(va_base | (PPN_W'($urandom) & low_mask(span)));
      if (vs_active) begin
        gpa_base = random_page(g_active ? (vm_g_levels[vmid] == 3 ? 29 : 38) : 40, vs_size);
        gpa = merge_page(gpa_base, PPN_W'(vpn), vs_size);
      end else begin
        gpa = PPN_W'(vpn);
      end
      if (g_active) begin
        host = host_alloc(g_size);
        if (!g_map(
                vmid,
                gpa & ~low_mask(
                    g_size
                ),
                g_size,
                host,
                coin(),
                coin(),
                coin(),
                2'($urandom_range(
                    0, 2))
            )) begin
          continue;
        end
      end
      if (!vs_active) return 1;
      if (vs_map(
              ctx,
              VPN_W'(va_base),
              vs_size,
              gpa_base,
              1,
              coin(),
              coin(),
              coin(),
              $urandom_range(
                  0, 3
              ) == 0,
              coin(),
              2'($urandom_range(
                  0, 2))
          )) begin
        return 1;
      end
    end
    return 0;
  endfunction

  //--------------------------------------------------------------------------
  // fault injection into a built translation
  //--------------------------------------------------------------------------

  // every pte word the reference reads for a page, vs stage flagged
  typedef struct {
    logic [WORD_BITS-1:0] word;
    bit g_stage;
    bit final_g;
    int level;
  } path_entry_t;

  function automatic void g_path(int vmid, logic [PPN_W-1:0] gppn, bit final_g,
                                 ref path_entry_t path[$]);
    int root;
    logic [PPN_W-1:0] table_ppn;
    root = vm_g_levels[vmid] - 1;
    table_ppn = vm_g_root[vmid];
    for (int level = root; level >= 0; level--) begin
      logic [63:0] pte;
      path_entry_t entry;
      entry.word = word_of(table_ppn, table_index(gppn, level, level == root));
      entry.g_stage = 1;
      entry.final_g = final_g;
      entry.level = level;
      path.push_back(entry);
      pte = mem_read(entry.word);
      if (pte_is_leaf(pte) || !pte[0]) return;
      table_ppn = pte_ppn(pte);
    end
  endfunction

  function automatic void walk_path(int ctx, logic [VPN_W-1:0] vpn, ref path_entry_t path[$]);
    int vmid;
    int level;
    logic [PPN_W-1:0] table_gppn;
    logic [PPN_W-1:0] final_gppn;
    bit g_active;
    vmid = ctx_vmid[ctx];
    g_active = vm_g_levels[vmid] != 0;
    path.delete();
    final_gppn = PPN_W'(vpn);
    if (ctx_vs_levels[ctx] != 0) begin
      level = ctx_vs_levels[ctx] - 1;
      table_gppn = ctx_keys[ctx].vs_atp.ppn;
      forever begin
        path_entry_t entry;
        logic [63:0] pte;
        logic [PPN_W-1:0] host;
        bit ok;
        if (g_active) g_path(vmid, table_gppn, 0, path);
        host = guest_to_host_try(vmid, table_gppn, ok);
        if (!ok) return;
        entry.word = word_of(host, table_index(PPN_W'(vpn), level, 0));
        entry.g_stage = 0;
        entry.final_g = 0;
        entry.level = level;
        path.push_back(entry);
        pte = mem_read(entry.word);
        if (!pte[0] || (!pte_is_leaf(pte) && level == 0)) return;
        if (pte_is_leaf(pte)) begin
          final_gppn = merge_page(pte_ppn(pte), PPN_W'(vpn), pte_size(pte, level));
          break;
        end
        level--;
        table_gppn = pte_ppn(pte);
      end
    end
    if (g_active) g_path(vmid, final_gppn, 1, path);
  endfunction

  // corrupts one pte on the page's path, returns 0 when the kind does not apply there
  logic [WORD_BITS-1:0] corrupted_word;
  logic [63:0] corrupted_pte;

  function automatic bit corrupt(int ctx, logic [VPN_W-1:0] vpn, bad_e kind, int pick);
    path_entry_t path[$];
    path_entry_t entry;
    logic [63:0] pte;
    bit leaf;
    walk_path(ctx, vpn, path);
    if (path.size() == 0) return 0;
    entry = path[pick%path.size()];
    pte = mem_read(entry.word);
    corrupted_word = entry.word;
    corrupted_pte = pte;
    leaf = pte_is_leaf(pte);
    case (kind)
      BAD_INVALID: pte[0] = 0;
      BAD_W_NO_R: begin
        pte[1] = 0;
        pte[2] = 1;
        pte[3] = coin();
      end
      BAD_RESERVED: pte[54+$urandom_range(0, 6)] = 1;
      BAD_PBMT: pte[62:61] = 2'd3;
      BAD_POINTER_BITS: begin
        if (leaf) return 0;
        case ($urandom_range(
            0, 4
        ))
          0: pte[62:61] = 2'($urandom_range(1, 2));
          1: pte[63] = 1;
          2: pte[7] = 1;
          3: pte[6] = 1;
          default: pte[4] = 1;
        endcase
      end
      BAD_NAPOT: begin
        if (!leaf) return 0;
        pte[63] = 1;
        if (entry.level == 0) pte[13:10] = 4'($urandom_range(0, 7));
      end
      BAD_MISALIGNED: begin
        if (!leaf || entry.level == 0) return 0;
        pte[10+$urandom_range(0, 9*entry.level-1)] ^= 1;
      end
      BAD_NO_A: begin
        if (!leaf) return 0;
        pte[6] = 0;
      end
      BAD_G_NO_U: begin
        if (!leaf || !entry.g_stage) return 0;
        pte[4] = 0;
      end
      BAD_POINTER_AT_0: begin
        if (entry.level != 0) return 0;
        pte[1]   = 0;
        pte[2]   = 0;
        pte[3]   = 0;
        pte[63]  = 0;
        pte[7:4] = 0;
      end
      BAD_G_NO_R: begin
        if (!leaf || !entry.g_stage || entry.final_g) return 0;
        pte[1] = 0;
        pte[2] = 0;
        pte[3] = 1;
      end
      BAD_GPA_RANGE: begin
        if (entry.g_stage || vm_g_levels[ctx_vmid[ctx]] == 0) return 0;
        pte[53:10] = pte[53:10] |
            (PPN_W'(1) << $urandom_range(vm_g_levels[ctx_vmid[ctx]] == 3 ? 29 : 38, PPN_W - 1));
        if (leaf) pte[53:10] = pte[53:10] & ~low_mask(pte_size(pte, entry.level));
      end
      default: return 0;
    endcase
    write_pte(entry.word, corrupted_pte, pte);
    return 1;
  endfunction

  //--------------------------------------------------------------------------
  // axi slave
  //--------------------------------------------------------------------------

  read_t reads_in_flight[$];
  longint ar_first_valid;
  bit ar_pending;
  bit r_taken;
  obs_t obs_q[NW][$];
  answer_t answer_q[NW][$];
  fill_t fill_q[NW][$];
  longint free_q[NW][$];

  function automatic void note_request(int walker, obs_e kind, logic [55:0] value,
                                       longint first_valid);
    obs_t o;
    o = '{kind: kind, default: 0};
    o.value = value;
    o.cycle = cycle;
    o.first_valid = first_valid;
    obs_q[walker].push_back(o);
    requests_of[walker]++;
    request_kinds[walker].push_back(kind);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_in_flight.delete();
      ar_pending <= 0;
      r_taken <= 0;
    end else begin
      if (ar_valid && !ar_pending) ar_first_valid = cycle;
      ar_pending <= ar_valid && !ar_ready;
      if (ar_valid && ar_ready) begin
        read_t read;
        int walker;
        walker = int'(ar.id);
        read.walker = walker;
        read.due = cycle + longint'($urandom_range(read_latency_min, read_latency_max));
        read.data = mem_read(ar.addr[PA_W-1:3]);
        read.resp = AXI_RESP_OKAY;
        if ($urandom_range(0, 999) < read_error_pct) begin
          read.resp = coin() ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        end
        if (error_word_set && ar.addr[PA_W-1:3] == error_word) begin
          read.resp = AXI_RESP_SLVERR;
        end
        reads_in_flight.push_back(read);
        note_request(walker, OBS_READ, 56'(ar.addr[PA_W-1:3]), ar_first_valid);
        reads_of[walker]++;
        if (ar.len != 0 || ar.size != 3'd3 || ar.burst != 2'b01 || ar.prot != 3'b001
            || ar.cache != 4'b0011 || ar.addr[2:0] != 0) begin
          fail($sformatf(
               "ar attributes len %0d size %0d burst %0d prot %0d cache %0d addr %h",
               ar.len,
               ar.size,
               ar.burst,
               ar.prot,
               ar.cache,
               ar.addr
               ));
        end
      end
      r_taken <= r_valid && r_ready;
      if (r_valid && r_ready) begin
        answer_t a;
        a = '{kind: OBS_READ, default: 0};
        a.data = r_beat.data;
        a.error = r_beat.resp[1];
        a.cycle = cycle;
        answer_q[int'(r_beat.id)].push_back(a);
        answers_of[int'(r_beat.id)]++;
        answer_cycle_of[int'(r_beat.id)] = cycle;
      end
    end
  end

  always @(negedge clk) begin
    ar_ready = rst_n && $urandom_range(0, 99) < ar_ready_pct;
    if (!rst_n) begin
      r_valid = 0;
    end else if (!r_valid || r_taken) begin
      int candidates[$];
      candidates.delete();
      r_valid = 0;
      foreach (reads_in_flight[i]) begin
        if (reads_in_flight[i].due <= cycle) candidates.push_back(i);
      end
      if (candidates.size() != 0) begin
        int pick;
        pick = candidates[$urandom_range(0, candidates.size()-1)];
        r_valid = 1;
        r_beat.id = AXI_ID_W'(reads_in_flight[pick].walker);
        r_beat.data = reads_in_flight[pick].data;
        r_beat.resp = reads_in_flight[pick].resp;
        r_beat.last = 1;
        reads_in_flight.delete(pick);
      end
    end
  end

  //--------------------------------------------------------------------------
  // walk cache models
  //--------------------------------------------------------------------------

  vswc_entry_t vswc_entries[$];
  g_entry_t g_entries[$];
  cache_answer_t vswc_answers[$];
  cache_answer_t gtlb_answers[$];

  function automatic bit probe_hits(fence_t f, int vmid, int ctx);
    /*verilator no_inline_task*/
    return f.vmid_mask[vmid] || f.ctx_mask[ctx];
  endfunction

  function automatic cache_answer_t vswc_lookup(vswc_req_t req);
    cache_answer_t a;
    int candidates[$];
    int pick;
    a = '{default: 0};
    a.walker = int'(req.walker);
    a.due = cycle + longint'($urandom_range(cache_latency_min, cache_latency_max));
    foreach (vswc_entries[i]) begin
      vswc_entry_t e;
      e = vswc_entries[i];
      if (e.vmid == int'(req.vmid_idx) && e.ctx == int'(req.ctx_idx)
          && e.vs_epoch == vs_epoch[e.vmid] && e.ctx_epoch == ctx_epoch[e.ctx]
          && ((req.vpn ^ e.vpn) & span_mask(
              e.level
          )) == 0) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0 || vswc_mode == CACHE_MISS) return a;
    if (vswc_mode == CACHE_RANDOM && $urandom_range(0, 99) >= cache_hit_pct) return a;
    pick = candidates[$urandom_range(0, candidates.size()-1)];
    if (vswc_mode == CACHE_DEEPEST) begin
      foreach (candidates[i]) begin
        if (vswc_entries[candidates[i]].level < vswc_entries[pick].level) pick = candidates[i];
      end
    end
    a.hit = 1;
    a.level = vswc_entries[pick].level;
    a.ppn = vswc_entries[pick].ppn;
    a.global_map = vswc_global_random ? coin() : vswc_entries[pick].global_map;
    return a;
  endfunction

  function automatic cache_answer_t gtlb_lookup(gtlb_req_t req);
    cache_answer_t a;
    int leaves[$];
    int tables[$];
    int pick;
    a = '{default: 0};
    a.walker = int'(req.walker);
    a.due = cycle + longint'($urandom_range(cache_latency_min, cache_latency_max));
    foreach (g_entries[i]) begin
      g_entry_t e;
      e = g_entries[i];
      if (e.vmid != int'(req.vmid_idx) || e.g_epoch != g_epoch[e.vmid]) continue;
      if (e.leaf && ((PPN_W'(req.gppn) ^ PPN_W'(e.gppn)) & ~low_mask(e.size)) == 0)
        leaves.push_back(i);
      if (!e.leaf && ((req.gppn ^ e.gppn) & span_mask(e.level)) == 0) tables.push_back(i);
    end
    if (gtlb_mode == CACHE_MISS) return a;
    if (leaves.size() != 0 && (gtlb_mode == CACHE_DEEPEST || $urandom_range(
            0, 99
        ) < cache_hit_pct)) begin
      pick   = leaves[$urandom_range(0, leaves.size()-1)];
      a.hit  = 1;
      a.size = g_entries[pick].size;
      a.ppn  = g_entries[pick].ppn | (PPN_W'(req.gppn) & low_mask(a.size));
      a.perm = g_entries[pick].perm;
      a.pbmt = g_entries[pick].pbmt;
    end
    if (tables.size() != 0 && (gtlb_mode == CACHE_DEEPEST || $urandom_range(
            0, 99
        ) < cache_hit_pct)) begin
      pick = tables[$urandom_range(0, tables.size()-1)];
      if (gtlb_mode == CACHE_DEEPEST) begin
        foreach (tables[i]) begin
          if (g_entries[tables[i]].level < g_entries[pick].level) pick = tables[i];
        end
      end
      a.table_hit = 1;
      a.level = g_entries[pick].level;
      if (!a.hit) a.ppn = g_entries[pick].ppn;
    end
    return a;
  endfunction

  function automatic void apply_fence_to_caches(ctx_kill_t k, va_probe_t p);
    for (int i = vswc_entries.size() - 1; i >= 0; i--) begin
      vswc_entry_t e;
      e = vswc_entries[i];
      if (k.valid && (k.vmid_mask[e.vmid] || k.ctx_mask[e.ctx])) vswc_entries.delete(i);
      else if (p.valid && (p.vmid_mask[e.vmid] || p.ctx_mask[e.ctx])
               && ((p.vpn ^ e.vpn) & span_mask(
              e.level
          )) == 0)
        vswc_entries.delete(i);
    end
    for (int i = g_entries.size() - 1; i >= 0; i--) begin
      if (k.valid && k.g_stage && k.vmid_mask[g_entries[i].vmid]) g_entries.delete(i);
    end
  endfunction

  // fill checks against the reference, at the cycle of the handshake
  function automatic int committing_walker();
    return int'(u_dut.u_commit.walker_q);
  endfunction

  function automatic void record_fill(fill_e kind, string text);
    fill_t f;
    f.kind  = kind;
    f.cycle = cycle;
    f.text  = text;
    fill_q[committing_walker()].push_back(f);
    fills_seen[kind]++;
  endfunction

  function automatic int ctx_of_indices(int vmid, int ctx);
    if (ctx_vmid[ctx] != vmid) return -1;
    return ctx;
  endfunction

  function automatic string vswc_text(int level, logic [VPN_W-1:0] vpn, logic [PPN_W-1:0] ppn,
                                      bit global_map);
    /*verilator no_inline_task*/
    return $sformatf("vswc level %0d vpn %h table %h global %0d", level, vpn, ppn, global_map);
  endfunction

  function automatic string gtlb_text(logic [GPPN_W-1:0] gppn, int size, logic [PPN_W-1:0] ppn,
                                      g_perm_t perm, logic [1:0] pbmt);
    /*verilator no_inline_task*/
    return $sformatf("gtlb gppn %h size %0d ppn %h perm %b pbmt %0d", gppn, size, ppn, perm, pbmt);
  endfunction

  function automatic string gwc_text(logic [GPPN_W-1:0] gppn, int level, logic [PPN_W-1:0] ppn);
    /*verilator no_inline_task*/
    return $sformatf("gwc gppn %h level %0d table %h", gppn, level, ppn);
  endfunction

  function automatic string l2_text(l2_fill_t fill);
    /*verilator no_inline_task*/
    return $sformatf(
        "l2 vpn %h vmid %0d ctx %0d epoch %h data %h",
        fill.vpn,
        fill.vmid_idx,
        fill.ctx_idx,
        fill.epoch,
        fill.data
    );
  endfunction

  int split_g_pending[VMID_ENTRIES];
  int split_vs_pending[CTX_ENTRIES];
  int split_vs_global_pending[VMID_ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      vswc_entries.delete();
      g_entries.delete();
      vswc_answers.delete();
      gtlb_answers.delete();
    end else begin
      // a split note may come in the cycle of its fill
      if (split_valid) begin
        if (split.g_split) split_g_pending[int'(split.vmid_idx)]++;
        if (split.vs_split && split.global_map) split_vs_global_pending[int'(split.vmid_idx)]++;
        else if (split.vs_split) split_vs_pending[int'(split.ctx_idx)]++;
        if (!split.g_split && !split.vs_split) fail("split note with neither bit");
      end

      // pulses from the models to the walker are answers
      if (vswc_resp_valid) begin
        answer_t a;
        a = '{kind: OBS_VSWC, default: 0};
        a.hit = vswc_resp.hit;
        a.level = int'(vswc_resp.level);
        a.ppn = vswc_resp.table_ppn;
        a.global_map = vswc_resp.global_map;
        a.cycle = cycle;
        if (vswc_resp.hit) global_answers[a.level][a.global_map]++;
        answer_q[int'(vswc_resp.walker)].push_back(a);
        answers_of[int'(vswc_resp.walker)]++;
      end
      if (gtlb_resp_valid) begin
        answer_t a;
        a = '{kind: OBS_GTLB, default: 0};
        a.hit = gtlb_resp.leaf_hit;
        a.table_hit = gtlb_resp.table_hit;
        a.level = int'(gtlb_resp.table_level);
        a.ppn = gtlb_resp.leaf_hit ? gtlb_resp.ppn : gtlb_resp.table_ppn;
        a.size = int'(gtlb_resp.size);
        a.perm = gtlb_resp.perm;
        a.pbmt = gtlb_resp.pbmt;
        a.cycle = cycle;
        answer_q[int'(gtlb_resp.walker)].push_back(a);
        answers_of[int'(gtlb_resp.walker)]++;
      end

      // requests
      if (vswc_req_valid && vswc_req_ready) begin
        note_request(int'(vswc_req.walker), OBS_VSWC, 56'(vswc_req.vpn), cycle);
        vswc_answers.push_back(vswc_lookup(vswc_req));
      end
      if (gtlb_req_valid && gtlb_req_ready) begin
        note_request(int'(gtlb_req.walker), OBS_GTLB, 56'(gtlb_req.gppn), cycle);
        gtlb_answers.push_back(gtlb_lookup(gtlb_req));
      end

      // fills
      if (vswc_fill_valid && vswc_fill_ready) begin
        int ctx;
        ref_t t;
        vswc_entry_t e;
        ctx = ctx_of_indices(int'(vswc_fill.vmid_idx), int'(vswc_fill.ctx_idx));
        if (ctx < 0) fail("vs walk cache fill names an unknown context");
        else begin
          t = translate(ctx, vswc_fill.vpn);
          if (!t.vs_table_seen[vswc_fill.level] || t.vs_tables[vswc_fill.level] != vswc_fill.table_ppn
              || (vswc_fill.vpn & ~span_mask(
                  int'(vswc_fill.level)
              )) != 0) begin
            fail($sformatf(
                 "vs walk cache fill level %0d vpn %h table %h, reference %h",
                 vswc_fill.level,
                 vswc_fill.vpn,
                 vswc_fill.table_ppn,
                 t.vs_tables[vswc_fill.level]
                 ));
          end
          if (vswc_fill.epoch.vs_epoch != vs_epoch[ctx_vmid[ctx]]
              || vswc_fill.epoch.ctx_epoch != ctx_epoch[ctx]) begin
            fail("vs walk cache fill with a stale epoch");
          end
        end
        e.vmid = int'(vswc_fill.vmid_idx);
        e.ctx = int'(vswc_fill.ctx_idx);
        e.vs_epoch = vswc_fill.epoch.vs_epoch;
        e.ctx_epoch = vswc_fill.epoch.ctx_epoch;
        e.vpn = vswc_fill.vpn;
        e.level = int'(vswc_fill.level);
        e.ppn = vswc_fill.table_ppn;
        e.global_map = vswc_fill.global_map;
        vswc_entries.push_back(e);
        global_fills[e.level][e.global_map]++;
        record_fill(FILL_VSWC, vswc_text(e.level, e.vpn, e.ppn, e.global_map));
      end
      if (gtlb_fill_valid && gtlb_fill_ready) begin
        gref_t g;
        g_entry_t e;
        int vmid;
        vmid = int'(gtlb_fill.vmid_idx);
        g = g_reference(vmid, PPN_W'(gtlb_fill.gppn));
        if (g.fault || capped(
                g.size
            ) != int'(gtlb_fill.size) || (g.host & ~low_mask(
                capped(g.size)
            )) != gtlb_fill.ppn || g.perm != gtlb_fill.perm || g.pbmt != gtlb_fill.pbmt ||
                (PPN_W'(gtlb_fill.gppn) & low_mask(
                capped(g.size)
            )) != 0) begin
          fail($sformatf(
               "g-tlb fill %s, reference size %0d host %h",
               gtlb_text(
                   gtlb_fill.gppn,
                   int'(gtlb_fill.size),
                   gtlb_fill.ppn,
                   gtlb_fill.perm,
                   gtlb_fill.pbmt
               ),
               g.size,
               g.host
               ));
        end
        if (gtlb_fill.g_epoch != g_epoch[vmid]) fail("g-tlb fill with a stale epoch");
        if (g.size == SZ_512G) begin
          if (split_g_pending[vmid] == 0) fail("512G g leaf filled without a g split note");
          else split_g_pending[vmid]--;
        end
        e = '{default: 0};
        e.vmid = vmid;
        e.g_epoch = gtlb_fill.g_epoch;
        e.gppn = gtlb_fill.gppn;
        e.size = int'(gtlb_fill.size);
        e.leaf = 1;
        e.ppn = gtlb_fill.ppn;
        e.perm = gtlb_fill.perm;
        e.pbmt = gtlb_fill.pbmt;
        g_entries.push_back(e);
        record_fill(
            FILL_GTLB, gtlb_text(
            gtlb_fill.gppn, int'(gtlb_fill.size), gtlb_fill.ppn, gtlb_fill.perm, gtlb_fill.pbmt));
      end
      if (gwc_fill_valid && gwc_fill_ready) begin
        gref_t g;
        g_entry_t e;
        int vmid;
        vmid = int'(gwc_fill.vmid_idx);
        g = g_reference(vmid, PPN_W'(gwc_fill.gppn));
        if (!g.table_seen[gwc_fill.level] || g.tables[gwc_fill.level] != gwc_fill.table_ppn
            || gwc_fill.level >= 2'(vm_g_levels[vmid] - 1)
            || (gwc_fill.gppn & ~span_mask(
                int'(gwc_fill.level)
            )) != 0) begin
          fail($sformatf(
               "g walk cache fill %s, reference %h",
               gwc_text(
                   gwc_fill.gppn, int'(gwc_fill.level), gwc_fill.table_ppn
               ),
               g.tables[gwc_fill.level]
               ));
        end
        if (gwc_fill.g_epoch != g_epoch[vmid]) fail("g walk cache fill with a stale epoch");
        e = '{default: 0};
        e.vmid = vmid;
        e.g_epoch = gwc_fill.g_epoch;
        e.gppn = gwc_fill.gppn;
        e.level = int'(gwc_fill.level);
        e.ppn = gwc_fill.table_ppn;
        g_entries.push_back(e);
        record_fill(FILL_GWC, gwc_text(gwc_fill.gppn, int'(gwc_fill.level), gwc_fill.table_ppn));
      end
      if (l2_fill_valid && l2_fill_ready) begin
        int   ctx;
        ref_t t;
        ctx = ctx_of_indices(int'(l2_fill.vmid_idx), int'(l2_fill.ctx_idx));
        if (ctx < 0) fail("l2 fill names an unknown context");
        else begin
          t = translate(ctx, l2_fill.vpn);
          if (t.point != FAULT_AT_NONE || int'(l2_fill.data.size) != t.size
              || int'(l2_fill.data.vs_size) != t.vs_size
              || l2_fill.data.ppn != (t.host & ~low_mask(
                  t.size
              )) || l2_fill.data.vs_perm != t.vs_perm || l2_fill.data.g_perm != t.g_perm ||
                  l2_fill.data.pbmt != t.pbmt || (PPN_W'(l2_fill.vpn) & low_mask(
                  t.size
              )) != 0) begin
            fail($sformatf(
                 "l2 fill %s, reference fault %0d size %0d host %h",
                 l2_text(
                     l2_fill
                 ),
                 t.point,
                 t.size,
                 t.host
                 ));
          end
          if (l2_fill.epoch.vs_epoch != vs_epoch[ctx_vmid[ctx]]
              || l2_fill.epoch.ctx_epoch != ctx_epoch[ctx]) begin
            fail("l2 fill with a stale epoch");
          end
          if (l2_fill.data.size != l2_fill.data.vs_size) begin
            int pending;
            pending = l2_fill.data.global_map ? split_vs_global_pending[ctx_vmid[ctx]] :
                      split_vs_pending[ctx];
            if (pending == 0) fail("split l2 fill without a split note");
            else if (l2_fill.data.global_map) split_vs_global_pending[ctx_vmid[ctx]]--;
            else split_vs_pending[ctx]--;
          end
        end
        l2_global_fills[l2_fill.data.global_map]++;
        record_fill(FILL_L2, l2_text(l2_fill));
      end

      // done and free
      if (done_valid && !done_pending) done_first_valid = cycle;
      if (done_valid && done_ready) begin
        obs_t o;
        o = '{kind: OBS_DONE, default: 0};
        o.cycle = cycle;
        o.first_valid = done_first_valid;
        o.result = done.result;
        o.epoch_now.vs_epoch = vs_epoch[ctx_vmid[walks[int'(done.walker)].ctx]];
        o.epoch_now.ctx_epoch = ctx_epoch[walks[int'(done.walker)].ctx];
        obs_q[int'(done.walker)].push_back(o);
        dones_of[int'(done.walker)]++;
      end
      for (int w = 0; w < NW; w++) begin
        if (walker_free[w] && !free_previous[w] && walk_active[w]) free_q[w].push_back(cycle);
        if (walker_free[w] && !free_previous[w]) free_cycle_of[w] = cycle;
      end

      // a clear wins over a fill on the same edge
      if (kill.valid || va_probe.valid) apply_fence_to_caches(kill, va_probe);
    end
  end

  bit trace;

  // handshake trace for debugging a failing seed
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (start_valid && start_ready)
        $display("%0d start w%0d vpn %h", cycle, start.walker, start.vpn);
      if (ar_valid && ar_ready) $display("%0d ar w%0d addr %h", cycle, ar.id, ar.addr);
      if (r_valid && r_ready)
        $display("%0d r w%0d data %h resp %0d", cycle, r_beat.id, r_beat.data, r_beat.resp);
      if (vswc_req_valid && vswc_req_ready) $display("%0d vswc req w%0d", cycle, vswc_req.walker);
      if (vswc_resp_valid)
        $display(
            "%0d vswc resp w%0d hit %0d global %0d",
            cycle,
            vswc_resp.walker,
            vswc_resp.hit,
            vswc_resp.global_map
        );
      if (gtlb_req_valid && gtlb_req_ready)
        $display("%0d gtlb req w%0d gppn %h", cycle, gtlb_req.walker, gtlb_req.gppn);
      if (gtlb_resp_valid)
        $display(
            "%0d gtlb resp w%0d leaf %0d table %0d",
            cycle,
            gtlb_resp.walker,
            gtlb_resp.leaf_hit,
            gtlb_resp.table_hit
        );
      if (done_valid && done_ready)
        $display("%0d done w%0d %s", cycle, done.walker, result_text(done.result));
      if (kill.valid) $display("%0d kill", cycle);
      if ($test$plusargs("trace_state")) begin
        $display("%0d r_valid %0d r_taken %0d r_ready %0d id %0d dut fire %0d id %0d", cycle,
                 r_valid, r_taken, r_ready, r_beat.id, u_dut.r_fire, u_dut.r_i.id);
        $display("%0d state event %h want %h/%h/%h wait %h/%h/%h taken %h poison %h busy %h",
                 cycle, u_dut.event_q, u_dut.want_vswc_q, u_dut.want_gtlb_q, u_dut.want_read_q,
                 u_dut.wait_vswc_q, u_dut.wait_gtlb_q, u_dut.wait_read_q, u_dut.read_taken,
                 u_dut.poisoned_q, u_dut.busy_q);
      end
      if (va_probe.valid) $display("%0d probe vpn %h", cycle, va_probe.vpn);
    end
  end

  // walker status outputs
  logic [NW-1:0] killed_previous;
  int max_busy;

  always @(posedge clk) begin
    if (rst_n) begin
      int busy;
      busy = 0;
      for (int w = 0; w < NW; w++) begin
        if (!walker_free[w]) busy++;
        if (walker_ref[w].valid != !walker_free[w])
          fail($sformatf("walker %0d reference valid", w));
        if (walker_attach_ok[w] && walker_free[w]) fail($sformatf("free walker %0d attachable", w));
        if (walk_active[w] && !walker_free[w] && (int'(walker_ref[w].ctx_idx) != walks[w].ctx
            || int'(walker_ref[w].vmid_idx) != ctx_vmid[walks[w].ctx])) begin
          fail($sformatf("walker %0d reference indices", w));
        end
        if (killed_previous[w] && !walker_free[w] && walker_attach_ok[w]) begin
          fail($sformatf("walker %0d attachable after a kill", w));
        end
      end
      if (busy > max_busy) max_busy = busy;
    end
    for (int w = 0; w < NW; w++) begin
      killed_previous[w] <= rst_n && kill.valid && walk_active[w] && !walker_free[w]
                         && (kill.vmid_mask[ctx_vmid[walks[w].ctx]] || kill.ctx_mask[walks[w].ctx]);
    end
  end

  always @(posedge clk) begin
    free_previous <= walker_free;
    done_pending  <= rst_n && done_valid && !done_ready;
  end

  // model outputs
  always @(negedge clk) begin
    vswc_req_ready = rst_n && $urandom_range(0, 99) < cache_ready_pct;
    gtlb_req_ready = rst_n && $urandom_range(0, 99) < cache_ready_pct;
    vswc_fill_ready = rst_n && $urandom_range(0, 99) < fill_ready_pct;
    gtlb_fill_ready = rst_n && $urandom_range(0, 99) < fill_ready_pct;
    gwc_fill_ready = rst_n && $urandom_range(0, 99) < fill_ready_pct;
    l2_fill_ready = rst_n && $urandom_range(0, 99) < fill_ready_pct;
    done_ready = rst_n && $urandom_range(0, 99) < done_ready_pct;
    vswc_resp_valid = 0;
    vswc_resp = '0;
    gtlb_resp_valid = 0;
    gtlb_resp = '0;
    if (rst_n) begin
      foreach (vswc_answers[i]) begin
        if (vswc_answers[i].due <= cycle) begin
          vswc_resp_valid = 1;
          vswc_resp.walker = WALKER_W'(vswc_answers[i].walker);
          vswc_resp.hit = vswc_answers[i].hit;
          vswc_resp.level = 2'(vswc_answers[i].level);
          vswc_resp.table_ppn = vswc_answers[i].ppn;
          vswc_resp.global_map = vswc_answers[i].global_map;
          vswc_answers.delete(i);
          break;
        end
      end
      foreach (gtlb_answers[i]) begin
        if (gtlb_answers[i].due <= cycle) begin
          gtlb_resp_valid = 1;
          gtlb_resp.walker = WALKER_W'(gtlb_answers[i].walker);
          gtlb_resp.leaf_hit = gtlb_answers[i].hit;
          gtlb_resp.table_hit = gtlb_answers[i].table_hit;
          gtlb_resp.table_level = 2'(gtlb_answers[i].level);
          gtlb_resp.size = page_size_e'(gtlb_answers[i].size);
          gtlb_resp.perm = gtlb_answers[i].perm;
          gtlb_resp.pbmt = gtlb_answers[i].pbmt;
          if (gtlb_answers[i].hit) gtlb_resp.ppn = gtlb_answers[i].ppn;
          else gtlb_resp.table_ppn = gtlb_answers[i].ppn;
          gtlb_answers.delete(i);
          break;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // fences
  //--------------------------------------------------------------------------

  fence_t fences[$];

  task automatic drive_kill(logic [VMID_ENTRIES-1:0] vmid_mask, logic [CTX_ENTRIES-1:0] ctx_mask,
                            bit g_stage);
    @(negedge clk);
    kill_now(vmid_mask, ctx_mask, g_stage);
  endtask

  // valid in the cycle of the negedge the caller stands on
  task automatic kill_now(logic [VMID_ENTRIES-1:0] vmid_mask, logic [CTX_ENTRIES-1:0] ctx_mask,
                          bit g_stage);
    fence_t f;
    kill.valid = 1;
    kill.g_stage = g_stage;
    kill.vmid_mask = vmid_mask;
    kill.ctx_mask = ctx_mask;
    f.kind = FENCE_KILL;
    f.cycle = cycle;
    f.vmid_mask = vmid_mask;
    f.ctx_mask = ctx_mask;
    f.vpn = '0;
    fences.push_back(f);
    @(negedge clk);
    kill = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      if (vmid_mask[v]) begin
        vs_epoch[v]++;
        if (g_stage) g_epoch[v]++;
      end
    end
    for (int c = 0; c < CTX_ENTRIES; c++) begin
      if (ctx_mask[c]) ctx_epoch[c]++;
    end
  endtask

  task automatic drive_probe(logic [VMID_ENTRIES-1:0] vmid_mask, logic [CTX_ENTRIES-1:0] ctx_mask,
                             logic [VPN_W-1:0] vpn);
    @(negedge clk);
    probe_now(vmid_mask, ctx_mask, vpn);
  endtask

  task automatic probe_now(logic [VMID_ENTRIES-1:0] vmid_mask, logic [CTX_ENTRIES-1:0] ctx_mask,
                           logic [VPN_W-1:0] vpn);
    fence_t f;
    va_probe.valid = 1;
    va_probe.vpn = vpn;
    va_probe.vmid_mask = vmid_mask;
    va_probe.ctx_mask = ctx_mask;
    va_probe.with_global = vmid_mask != 0;
    f.kind = FENCE_PROBE;
    f.cycle = cycle;
    f.vmid_mask = vmid_mask;
    f.ctx_mask = ctx_mask;
    f.vpn = vpn;
    fences.push_back(f);
    @(negedge clk);
    va_probe = '0;
  endtask

  function automatic logic [CTX_ENTRIES-1:0] ctx_bit(int ctx);
    /*verilator no_inline_task*/
    return CTX_ENTRIES'(1) << ctx;
  endfunction

  function automatic logic [VMID_ENTRIES-1:0] vmid_bit(int vmid);
    /*verilator no_inline_task*/
    return VMID_ENTRIES'(1) << vmid;
  endfunction

  //--------------------------------------------------------------------------
  // shadow walker: the reference walk, step by step with the answers the dut got
  //--------------------------------------------------------------------------

  walk_t walks[NW];
  int fence_cursor[NW];
  int start_version[NW];
  int first_fence[NW];
  longint sure_poison[NW];
  longint maybe_poison[NW];
  bit start_window[NW];
  longint last_seen[NW];
  int region_now[NW];
  int region_before[NW];
  longint hit_cycles[NW][$];
  bit error_seen[NW];
  bit vswc_start[NW];
  int vswc_start_level[NW];
  bit vswc_start_global[NW];
  bit pointers_global[NW];
  bit leaf_global[NW];
  string expected_fills[NW][$];
  int expected_reads[NW];

  function automatic bit region_hit(int w, int size, logic [VPN_W-1:0] vpn);
    return ((PPN_W'(walks[w].vpn) ^ PPN_W'(vpn)) >> size_bits(size)) == 0;
  endfunction

  function automatic void note_hit(int w, longint at, bit sure);
    hit_cycles[w].push_back(at);
    if (sure) begin
      if (sure_poison[w] < 0 || at < sure_poison[w]) sure_poison[w] = at;
    end else if (maybe_poison[w] < 0 || at < maybe_poison[w]) begin
      maybe_poison[w] = at;
    end
  endfunction

  // fences strictly before a cycle, judged with the walk state of that time
  function automatic void take_fences(int w, longint limit);
    int ctx;
    int vmid;
    ctx  = walks[w].ctx;
    vmid = ctx_vmid[ctx];
    while (fence_cursor[w] < fences.size() && fences[fence_cursor[w]].cycle < limit) begin
      fence_t f;
      bit hit_now;
      bit hit_before;
      f = fences[fence_cursor[w]];
      fence_cursor[w]++;
      if (f.cycle <= walks[w].start_cycle || !probe_hits(f, vmid, ctx)) continue;
      if (f.kind == FENCE_KILL) begin
        hit_now = 1;
        hit_before = 1;
      end else begin
        hit_now = region_hit(w, region_now[w], f.vpn);
        hit_before = region_hit(w, region_before[w], f.vpn);
      end
      if (hit_now || hit_before) note_hit(w, f.cycle, hit_now && hit_before && !start_window[w]);
    end
  endfunction

  function automatic bit killed_during(int w, longint end_cycle);
    for (int i = first_fence[w]; i < fences.size() && fences[i].cycle < end_cycle; i++) begin
      if (fences[i].kind == FENCE_KILL && probe_hits(
              fences[i], ctx_vmid[walks[w].ctx], walks[w].ctx
          ))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit poisoned(int w);
    return sure_poison[w] >= 0 || maybe_poison[w] >= 0;
  endfunction

  function automatic int walk_region(int w, bit leaf_seen, int vs_size, int level);
    if (ctx_vs_levels[walks[w].ctx] == 0) return SZ_512G;
    if (leaf_seen) return vs_size;
    return level == 0 ? SZ_64K : size_of_level(level);
  endfunction

  function automatic bit is_restart(int w, obs_t o);
    int ctx;
    ctx = walks[w].ctx;
    if (ctx_vs_levels[ctx] != 0) return o.kind == OBS_VSWC;
    return o.kind == OBS_GTLB && o.value == 56'(walks[w].vpn);
  endfunction

  task automatic next_obs(int w, int generation, output obs_t o, output bit gone);
    gone = 0;
    while (obs_q[w].size() == 0) begin
      @(posedge clk);
      if (generation != reset_generation) begin
        gone = 1;
        return;
      end
    end
    o = obs_q[w][0];
  endtask

  // the next request the walk must make, or a restart if the walker was poisoned
  task automatic expect_request(int w, int generation, obs_e kind, logic [55:0] value,
                                output bit restart, output bit gone);
    obs_t o;
    restart = 0;
    next_obs(w, generation, o, gone);
    if (gone) return;
    take_fences(w, o.cycle);
    if (!start_window[w] && is_restart(w, o) && poisoned(w)) begin
      restart = 1;
      return;
    end
    void'(obs_q[w].pop_front());
    start_window[w] = 0;
    last_seen[w] = o.cycle;
    region_before[w] = region_now[w];
    if (o.kind != kind || o.value != value) begin
      fail($sformatf(
           "walker %0d: request kind %0d value %h, expected kind %0d value %h",
           w,
           o.kind,
           o.value,
           kind,
           value
           ));
      error_seen[w] = 1;
    end
    if (kind == OBS_READ) begin
      expected_reads[w]++;
      if (sure_poison[w] >= 0 && o.first_valid > sure_poison[w] + 1) begin
        fail($sformatf(
             "walker %0d issued a read in cycle %0d after its poison in cycle %0d",
             w,
             o.first_valid,
             sure_poison[w]
             ));
      end
    end
  endtask

  task automatic next_answer(int w, int generation, obs_e kind, output answer_t a, output bit gone);
    gone = 0;
    while (answer_q[w].size() == 0) begin
      @(posedge clk);
      if (generation != reset_generation) begin
        gone = 1;
        return;
      end
    end
    a = answer_q[w].pop_front();
    take_fences(w, a.cycle);
    last_seen[w] = a.cycle;
    if (a.kind != kind) begin
      fail($sformatf("walker %0d: answer kind %0d, expected %0d", w, a.kind, kind));
      error_seen[w] = 1;
    end
  endtask

  // a beat that arrives after the poison is thrown away and the walk starts over
  task automatic beat_restart(int w, int generation, output bit restart, output bit gone);
    obs_t o;
    restart = 0;
    gone = 0;
    if (sure_poison[w] >= 0) begin
      restart = 1;
      return;
    end
    if (maybe_poison[w] >= 0) begin
      next_obs(w, generation, o, gone);
      if (gone) return;
      restart = is_restart(w, o);
    end
  endtask

  // request, answer and poison check of one pte read
  task automatic read_pte(int w, int generation, logic [WORD_BITS-1:0] word, output answer_t a,
                          output bit restart, output bit gone);
    expect_request(w, generation, OBS_READ, 56'(word), restart, gone);
    if (restart || gone) return;
    next_answer(w, generation, OBS_READ, a, gone);
    if (gone) return;
    beat_restart(w, generation, restart, gone);
  endtask

  task automatic g_step(int w, int generation, logic [PPN_W-1:0] gppn, bit final_g, int vs_level,
                        ref ref_t t, output logic [PPN_W-1:0] host, output int size,
                        output g_perm_t perm, output logic [1:0] pbmt, output bit stop,
                        output bit restart, output bit gone);
    answer_t a;
    int vmid;
    int root;
    int level;
    logic [PPN_W-1:0] table_ppn;
    bit descended;
    vmid = ctx_vmid[walks[w].ctx];
    root = vm_g_levels[vmid] - 1;
    stop = 0;
    expect_request(w, generation, OBS_GTLB, 56'(gppn[GPPN_W-1:0]), restart, gone);
    if (restart || gone) return;
    next_answer(w, generation, OBS_GTLB, a, gone);
    if (gone) return;
    if (a.hit) begin
      host = a.ppn;
      size = a.size;
      perm = a.perm;
      pbmt = a.pbmt;
      if (!final_g && !perm.r) begin
        gtlb_implicit_faults++;
        implicit_fault(t, gppn, PPN_W'(walks[w].vpn), vs_level);
        stop = 1;
      end
      return;
    end
    level = a.table_hit ? a.level : root;
    table_ppn = a.table_hit ? a.ppn : vm_g_root[vmid];
    descended = 0;
    forever begin
      logic [63:0] pte;
      read_pte(w, generation, word_of(table_ppn, table_index(gppn, level, level == root)), a,
               restart, gone);
      if (restart || gone) return;
      pte = a.data;
      if (a.error || pte_bad(pte, level, 1)) begin
        error_seen[w] |= a.error;
        t.point = final_g ? FAULT_AT_FINAL_G : FAULT_AT_VS;
        t.fault_class = a.error ? FAULT_ACCESS : FAULT_GUEST_PAGE;
        t.implicit = !final_g && !a.error;
        t.gpa = final_g ? {gppn, 12'h0} : {gppn, vs_slot(PPN_W'(walks[w].vpn), vs_level), 3'b000};
        stop = 1;
        return;
      end
      if (!pte_is_leaf(pte)) begin
        level--;
        table_ppn = pte_ppn(pte);
        descended = 1;
        continue;
      end
      size = pte_size(pte, level);
      host = merge_page(pte_ppn(pte), gppn, size);
      perm = '{r: pte[1], w: pte[2], x: pte[3], d: pte[7]};
      pbmt = pte[62:61];
      expected_fills[w].push_back(gtlb_text(
                                  GPPN_W'(gppn & ~low_mask(
                                      capped(size)
                                  )),
                                  capped(
                                      size
                                  ),
                                  host & ~low_mask(
                                      capped(size)
                                  ),
                                  perm,
                                  pbmt
                                  ));
      if (descended) begin
        expected_fills[w].push_back(gwc_text(GPPN_W'(gppn) & span_mask(level), level, table_ppn));
      end
      if (!final_g && !perm.r) begin
        implicit_fault(t, gppn, PPN_W'(walks[w].vpn), vs_level);
        stop = 1;
      end
      return;
    end
  endtask

  // host page of a vs table, through the g stage when there is one
  task automatic vs_table_host(int w, int generation, logic [PPN_W-1:0] table_gppn, int level,
                               ref ref_t t, output logic [PPN_W-1:0] host, output bit stop,
                               output bit restart, output bit gone);
    int g_levels;
    g_perm_t unused_perm;
    logic [1:0] unused_pbmt;
    int unused_size;
    g_levels = vm_g_levels[ctx_vmid[walks[w].ctx]];
    stop = 0;
    restart = 0;
    gone = 0;
    if (g_levels == 0) begin
      host = table_gppn;
    end else if (gpa_beyond(table_gppn, g_levels)) begin
      implicit_fault(t, table_gppn, PPN_W'(walks[w].vpn), level);
      stop = 1;
    end else begin
      g_step(w, generation, table_gppn, 0, level, t, host, unused_size, unused_perm, unused_pbmt,
             stop, restart, gone);
    end
  endtask

  // one attempt of a walk, from its first request to its answer
  task automatic attempt(int w, int generation, output ref_t t, output bit restart,
                         output bit gone);
    int ctx;
    int vmid;
    int vs_levels;
    int g_levels;
    bit vs_active;
    bit g_active;
    int level;
    int g_size;
    bit stop;
    logic [PPN_W-1:0] vpn;
    logic [PPN_W-1:0] table_host;
    logic [PPN_W-1:0] final_gppn;
    logic [PPN_W-1:0] host;
    logic [1:0] vs_pbmt;
    logic [1:0] g_pbmt;
    answer_t a;

    ctx = walks[w].ctx;
    vmid = ctx_vmid[ctx];
    vs_levels = ctx_vs_levels[ctx];
    g_levels = vm_g_levels[vmid];
    vs_active = vs_levels != 0;
    g_active = g_levels != 0;
    vpn = PPN_W'(walks[w].vpn);
    restart = 0;
    gone = 0;
    stop = 0;
    t = '{point: FAULT_AT_NONE, fault_class: FAULT_PAGE, default: 0};
    t.vs_perm = '1;
    t.g_perm = '1;
    g_size = SZ_512G;
    vs_pbmt = 0;
    g_pbmt = 0;
    expected_fills[w].delete();
    vswc_start[w] = 0;
    pointers_global[w] = 0;
    leaf_global[w] = 0;
    level = vs_levels - 1;
    region_now[w] = walk_region(w, 0, 0, level);
    region_before[w] = region_now[w];

    if (vs_active) begin
      expect_request(w, generation, OBS_VSWC, 56'(walks[w].vpn), restart, gone);
      if (restart || gone) return;
      next_answer(w, generation, OBS_VSWC, a, gone);
      if (gone) return;
      if (a.hit) begin
        vswc_start[w] = 1;
        vswc_start_level[w] = a.level;
        vswc_start_global[w] = a.global_map;
        t.global_map = a.global_map;
        level = a.level;
        table_host = a.ppn;
      end else begin
        vs_table_host(w, generation, ctx_keys[ctx].vs_atp.ppn, level, t, table_host, stop, restart,
                      gone);
        if (restart || gone || stop) return;
        if (g_active) begin
          expected_fills[w].push_back(
              vswc_text(level, VPN_W'(vpn) & span_mask(level), table_host, t.global_map));
        end
      end
      region_now[w] = walk_region(w, 0, 0, level);

      forever begin
        logic [63:0] pte;
        read_pte(w, generation, word_of(table_host, table_index(vpn, level, 0)), a, restart, gone);
        if (restart || gone) return;
        pte = a.data;
        if (a.error || pte_bad(pte, level, 0)) begin
          error_seen[w] |= a.error;
          t.point = FAULT_AT_VS;
          t.fault_class = a.error ? FAULT_ACCESS : FAULT_PAGE;
          return;
        end
        t.global_map |= pte[5];
        if (!pte_is_leaf(pte)) begin
          pointers_global[w] |= pte[5];
          level--;
          region_now[w] = walk_region(w, 0, 0, level);
          vs_table_host(w, generation, pte_ppn(pte), level, t, table_host, stop, restart, gone);
          if (restart || gone || stop) return;
          expected_fills[w].push_back(
              vswc_text(level, VPN_W'(vpn) & span_mask(level), table_host, t.global_map));
          continue;
        end
        leaf_global[w] = pte[5];
        t.vs_size = pte_size(pte, level);
        t.vs_perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
        vs_pbmt = pte[62:61];
        region_now[w] = walk_region(w, 1, t.vs_size, level);
        final_gppn = merge_page(pte_ppn(pte), vpn, t.vs_size);
        break;
      end
    end else begin
      final_gppn = vpn;
    end

    // the vs check of the leaf, made only when a g stage follows
    t.final_gppn = final_gppn;
    if (g_active && vs_active && !vs_leaf_allows(w, t.vs_perm)) begin
      t.point = FAULT_AT_VS_PERM;
      t.fault_class = FAULT_PAGE;
      return;
    end
    if (g_active) begin
      if (gpa_beyond(final_gppn, g_levels)) begin
        final_g_fault(t, final_gppn);
        return;
      end
      g_step(w, generation, final_gppn, 1, 0, t, host, g_size, t.g_perm, g_pbmt, stop, restart,
             gone);
      if (restart || gone || stop) return;
      t.host = host;
    end else begin
      t.host = final_gppn;
    end
    t.pbmt = vs_pbmt != 0 ? vs_pbmt : g_pbmt;
    combine(t, vs_active, g_size);
  endtask

  function automatic string result_text(walk_result_t result);
    /*verilator no_inline_task*/
    return $sformatf(
        "point %0d class %0d implicit %0d gpa %h ppn %h size %0d vs_size %0d vs_perm %b g_perm %b pbmt %0d global %0d gppn %h no_fill %0d",
        result.fault_point,
        result.fault_class,
        result.fault_implicit,
        result.fault_gpa,
        result.data.ppn,
        result.data.size,
        result.data.vs_size,
        result.data.vs_perm,
        result.data.g_perm,
        result.data.pbmt,
        result.data.global_map,
        result.gppn,
        result.no_fill
    );
  endfunction

  function automatic void check_result(int w, ref_t t, walk_result_t result, bit no_fill_expected,
                                       bit no_fill_allowed);
    bit bad;
    bad = result.fault_point != t.point;
    if (t.point != FAULT_AT_NONE) begin
      bad |= result.fault_class != t.fault_class || result.fault_implicit != t.implicit;
      if (t.fault_class == FAULT_GUEST_PAGE) bad |= result.fault_gpa != t.gpa;
      if (t.point == FAULT_AT_FINAL_G) begin
        bad |= result.data.vs_perm != t.vs_perm || result.gppn != t.final_gppn;
      end
      if (t.point == FAULT_AT_VS_PERM) bad |= result.data.vs_perm != t.vs_perm;
    end else begin
      bad |= result.data.ppn != (t.host & ~low_mask(t.size)) || int'(result.data.size) != t.size;
      bad |= int'(result.data.vs_size) != t.vs_size || result.data.vs_perm != t.vs_perm;
      bad |= result.data.g_perm != t.g_perm || result.data.pbmt != t.pbmt;
      bad |= result.data.global_map != t.global_map || result.gppn != t.final_gppn;
    end
    if (no_fill_expected) bad |= !result.no_fill;
    else if (!no_fill_allowed) bad |= result.no_fill;
    if (!bad && t.point != FAULT_AT_NONE && t.fault_class == FAULT_GUEST_PAGE
        && t.gpa[PA_W-1:GPA_W] != '0) begin
      wide_gpa_faults++;
    end
    if (bad) begin
      fail($sformatf(
           "walker %0d vpn %h ctx %0d: result %s, expected point %0d class %0d implicit %0d gpa %h ppn %h size %0d vs_size %0d vs_perm %b g_perm %b pbmt %0d global %0d gppn %h no_fill %0d/%0d",
           w,
           walks[w].vpn,
           walks[w].ctx,
           result_text(
               result
           ),
           t.point,
           t.fault_class,
           t.implicit,
           t.gpa,
           t.host & ~low_mask(
               t.size
           ),
           t.size,
           t.vs_size,
           t.vs_perm,
           t.g_perm,
           t.pbmt,
           t.global_map,
           t.final_gppn,
           no_fill_expected,
           no_fill_allowed
           ));
    end
  endfunction

  task automatic shadow_walk(int w, int generation);
    ref_t t;
    ref_t full;
    obs_t o;
    bit restart;
    bit gone;
    bit no_fill_expected;
    bit no_fill_allowed;
    longint free_cycle;
    longint settled;
    longint last_fill;
    longint late_fence;
    longint cut;
    int vmid;
    string seen[$];
    string wanted[$];

    shadows_running++;
    vmid = ctx_vmid[walks[w].ctx];
    sure_poison[w] = -1;
    maybe_poison[w] = -1;
    hit_cycles[w].delete();
    start_window[w] = 1;
    last_seen[w] = walks[w].start_cycle;
    error_seen[w] = 0;
    expected_reads[w] = 0;
    restarts_of[w] = 0;
    fills_of[w] = 0;
    fence_cursor[w] = 0;
    while (fence_cursor[w] < fences.size() && fences[fence_cursor[w]].cycle < walks[w].start_cycle)
      fence_cursor[w]++;
    first_fence[w] = fence_cursor[w];

    forever begin
      attempt(w, generation, t, restart, gone);
      if (gone) begin
        shadows_running--;
        return;
      end
      if (!restart) break;

      // the poisons before the restart point were cleared when the walk began again
      restarts++;
      restarts_of[w]++;
      sure_poison[w]  = -1;
      maybe_poison[w] = -1;
      begin
        longint earlier[$];
        earlier = hit_cycles[w];
        hit_cycles[w].delete();
        foreach (earlier[i]) begin
          if (earlier[i] >= last_seen[w]) note_hit(w, earlier[i], 0);
        end
      end

      // The walker is matched at its root level from the restart, which the ports do not show,
      // so a probe since the last request of the old attempt may poison the new one.
      for (int i = first_fence[w]; i < fence_cursor[w]; i++) begin
        fence_t f;
        f = fences[i];
        if (f.cycle < last_seen[w] || f.kind != FENCE_PROBE) continue;
        if (!probe_hits(f, vmid, walks[w].ctx)) continue;
        if (region_hit(w, walk_region(w, 0, 0, ctx_vs_levels[walks[w].ctx] - 1), f.vpn))
          note_hit(w, f.cycle, 0);
      end
      start_window[w] = 1;
      error_seen[w]   = 0;
    end

    // the answer
    next_obs(w, generation, o, gone);
    if (gone) begin
      shadows_running--;
      return;
    end
    // a fence up to the cycle before the result is presented must set no_fill
    take_fences(w, o.first_valid);
    void'(obs_q[w].pop_front());
    if (o.kind != OBS_DONE) begin
      fail($sformatf("walker %0d: request kind %0d value %h where the walk ends", w, o.kind, o.value
           ));
    end
    no_fill_expected = sure_poison[w] >= 0;
    no_fill_allowed  = poisoned(w);
    for (int i = first_fence[w]; i < fences.size() && fences[i].cycle < o.first_valid; i++) begin
      if (fences[i].cycle == o.first_valid - 1 && probe_hits(fences[i], vmid, walks[w].ctx))
        no_fill_allowed = 1;
    end
    check_result(w, t, o.result, no_fill_expected, no_fill_allowed);
    if (t.point == FAULT_AT_NONE && t.global_map && !leaf_global[w]) begin
      if (!pointers_global[w]) global_by_answer++;
      else if (!(vswc_start[w] && vswc_start_global[w])) global_by_entries++;
    end
    result_of[w] = o.result;
    result_cycle_of[w] = o.first_valid;
    walks_done++;
    if (o.result.no_fill) no_fill_answers++;
    if (o.result.fault_point != FAULT_AT_NONE) faults_seen[int'(o.result.fault_class)]++;
    if (o.result.fault_point == FAULT_AT_FINAL_G && o.result.fault_class == FAULT_ACCESS)
      final_g_access_faults++;
    if (!killed_during(w, o.cycle) && t.point == FAULT_AT_NONE) begin
      if (o.result.epoch != o.epoch_now) begin
        fail($sformatf("walker %0d: result epochs %h, current %h", w, o.result.epoch, o.epoch_now));
      end
    end

    // the walk without caches must agree when nothing was injected or changed on the way
    if (!poisoned(w) && !error_seen[w] && table_version == start_version[w]) begin
      full = translate(walks[w].ctx, walks[w].vpn, w);
      // a cache answer whose global bit was drawn at random does not follow the tables
      if (vswc_start[w] && vswc_start_global[w] != full.vs_table_global[vswc_start_level[w]])
        full.global_map = t.global_map;
      if (full.point != t.point || (t.point == FAULT_AT_NONE && (full.host != t.host
          || full.size != t.size || full.vs_perm != t.vs_perm || full.g_perm != t.g_perm
          || full.pbmt != t.pbmt || full.global_map != t.global_map))) begin
        fail($sformatf(
             "walker %0d: step model and full reference disagree, point %0d/%0d host %h/%h size %0d/%0d",
             w,
             t.point,
             full.point,
             t.host,
             full.host,
             t.size,
             full.size
             ));
      end
    end

    // commits, once the walker is free again
    while (free_q[w].size() == 0) begin
      @(posedge clk);
      if (generation != reset_generation) begin
        shadows_running--;
        return;
      end
    end
    free_cycle = free_q[w].pop_front();
    take_fences(w, free_cycle);
    if (t.point == FAULT_AT_NONE) begin
      l2_fill_t expected_l2;
      expected_l2.vpn = walks[w].vpn & VPN_W'(~low_mask(t.size));
      expected_l2.vmid_idx = VMID_IDX_W'(vmid);
      expected_l2.ctx_idx = CTX_IDX_W'(walks[w].ctx);
      expected_l2.epoch = o.result.epoch;
      expected_l2.data.ppn = t.host & ~low_mask(t.size);
      expected_l2.data.size = page_size_e'(t.size);
      expected_l2.data.vs_size = page_size_e'(t.vs_size);
      expected_l2.data.vs_perm = t.vs_perm;
      expected_l2.data.g_perm = t.g_perm;
      expected_l2.data.pbmt = t.pbmt;
      expected_l2.data.global_map = t.global_map;
      wanted = expected_fills[w];
      wanted.push_back(l2_text(expected_l2));
    end

    // the walk state is final once a fill or the result shows, so a fence from then on is
    // judged at the final region and no fill may follow it, while fills before it must match
    settled   = o.first_valid - 1;
    last_fill = -1;
    foreach (fill_q[w][i]) begin
      if (fill_q[w][i].cycle < settled) settled = fill_q[w][i].cycle;
      if (fill_q[w][i].cycle > last_fill) last_fill = fill_q[w][i].cycle;
    end
    cut = sure_poison[w];
    late_fence = -1;
    for (int i = first_fence[w]; i < fences.size() && fences[i].cycle < free_cycle; i++) begin
      if (fences[i].cycle < settled || !probe_hits(fences[i], vmid, walks[w].ctx)) continue;
      if (fences[i].kind == FENCE_KILL || region_hit(w, region_now[w], fences[i].vpn)) begin
        late_fence = fences[i].cycle;
        break;
      end
    end
    if (late_fence >= 0 && (cut < 0 || late_fence < cut)) cut = late_fence;
    foreach (fill_q[w][i]) begin
      seen.push_back(fill_q[w][i].text);
      if (cut >= 0 && fill_q[w][i].cycle > cut) begin
        fail($sformatf(
             "walker %0d filled %s in cycle %0d after its poison in cycle %0d",
             w,
             fill_q[w][i].text,
             fill_q[w][i].cycle,
             cut
             ));
      end
    end
    if (seen.size() != 0 && o.result.no_fill) no_fill_after_fills++;
    if (o.result.no_fill && seen.size() != 0
        && !(late_fence >= last_fill && late_fence < o.first_valid)) begin
      fail($sformatf(
           "walker %0d answered no_fill after %0d fills, the last in cycle %0d, with no fence reaching it before its result in cycle %0d",
           w,
           seen.size(),
           last_fill,
           o.first_valid
           ));
    end
    if (t.point == FAULT_AT_NONE && late_fence >= 0 && late_fence < o.first_valid
        && !o.result.no_fill) begin
      fail($sformatf(
           "walker %0d: fence in cycle %0d after the walk ended, result presented in cycle %0d without no_fill",
           w,
           late_fence,
           o.first_valid
           ));
    end
    foreach (seen[i]) begin
      int found[$];
      found = wanted.find_first_index(x) with (x == seen[i]);
      if (found.size() == 0) begin
        fail($sformatf("walker %0d: unexpected fill %s", w, seen[i]));
      end else begin
        wanted.delete(found[0]);
      end
    end
    if (seen.size() != 0 && wanted.size() != 0 && late_fence >= 0) commits_cut++;
    if (!poisoned(w) && !o.result.no_fill && wanted.size() != 0) begin
      fail($sformatf("walker %0d: %0d fills missing, first %s", w, wanted.size(), wanted[0]));
    end
    fills_of[w] = seen.size();
    fill_q[w].delete();
    walk_active[w] = 0;
    shadows_running--;
  endtask

  //--------------------------------------------------------------------------
  // walk starts
  //--------------------------------------------------------------------------

  int walk_serial;

  // every shadow walk is forked from this one process, because a fork in launch was compiled
  // again at each inlined call site of launch and made the Verilator build many times slower
  int shadow_walkers[$];
  int shadow_generations[$];
  event shadow_requested;

  function automatic void start_shadow(int w, int generation);
    shadow_walkers.push_back(w);
    shadow_generations.push_back(generation);
    ->shadow_requested;
  endfunction

  initial begin
    forever begin
      @(shadow_requested);
      while (shadow_walkers.size() != 0) begin
        automatic int w = shadow_walkers.pop_front();
        automatic int generation = shadow_generations.pop_front();
        fork
          shadow_walk(w, generation);
        join_none
      end
    end
  end

  task automatic launch(int ctx, logic [VPN_W-1:0] vpn, int walker = -1);
    int candidates[$];
    int w;
    forever begin
      @(negedge clk);
      candidates.delete();
      for (int i = 0; i < NW; i++) begin
        if (walker_free[i] && !walk_active[i] && (walker < 0 || walker == i))
          candidates.push_back(i);
      end
      if (candidates.size() != 0) break;
    end
    w = candidates[$urandom_range(0, candidates.size()-1)];
    start_valid = 1;
    start.walker = WALKER_W'(w);
    start.vpn = vpn;
    start.vmid_idx = VMID_IDX_W'(ctx_vmid[ctx]);
    start.ctx_idx = CTX_IDX_W'(ctx);
    do @(posedge clk); while (!start_ready);
    walks[w].ctx = ctx;
    walks[w].vpn = vpn;
    walks[w].start_cycle = cycle;
    walks[w].id = walk_serial++;
    start_version[w] = table_version;
    obs_q[w].delete();
    answer_q[w].delete();
    fill_q[w].delete();
    reads_of[w] = 0;
    requests_of[w] = 0;
    answers_of[w] = 0;
    request_kinds[w].delete();
    walk_active[w] = 1;
    last_walker = w;
    start_shadow(w, reset_generation);
    @(negedge clk);
    start_valid = 0;
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 3) begin
      @(negedge clk);
      if (shadows_running == 0 && walker_free == '1) quiet++;
      else quiet = 0;
    end
  endtask

  //--------------------------------------------------------------------------
  // contexts used by the tests
  //--------------------------------------------------------------------------

  typedef int context_list_t[$];

  int ctx_sv48_sv48x4;
  int ctx_sv39_sv39x4;
  int ctx_sv39_sv48x4;
  int ctx_sv48_sv39x4;
  int ctx_bare_sv48x4;
  int ctx_bare_sv39x4;
  int ctx_host_sv48;
  int ctx_host_sv39;
  int ctx_sv48_bare;
  int ctx_sv39_bare;

  task automatic setup_contexts();
    int vm_a;
    int vm_b;
    int vm_host;
    int vm_flat;
    int taken_ctx [$];
    int taken_vmid[$];
    int pick;

    // distinct random indices
    while (taken_vmid.size() < 4) begin
      pick = $urandom_range(0, VMID_ENTRIES - 1);
      if (!(pick inside {taken_vmid})) taken_vmid.push_back(pick);
    end
    while (taken_ctx.size() < 10) begin
      pick = $urandom_range(0, CTX_ENTRIES - 1);
      if (!(pick inside {taken_ctx})) taken_ctx.push_back(pick);
    end
    host_next = PPN_W'(44'h8_0000_0000) | (PPN_W'($urandom_range(0, 16'hffff)) << 12);
    vm_a = vmid_setup(taken_vmid[0], 4);
    vm_b = vmid_setup(taken_vmid[1], 3);
    vm_host = vmid_setup(taken_vmid[2], 0);
    vm_flat = vmid_setup(taken_vmid[3], 0);
    ctx_sv48_sv48x4 = taken_ctx[0];
    ctx_sv39_sv39x4 = taken_ctx[1];
    ctx_sv39_sv48x4 = taken_ctx[2];
    ctx_sv48_sv39x4 = taken_ctx[3];
    ctx_bare_sv48x4 = taken_ctx[4];
    ctx_bare_sv39x4 = taken_ctx[5];
    ctx_host_sv48 = taken_ctx[6];
    ctx_host_sv39 = taken_ctx[7];
    ctx_sv48_bare = taken_ctx[8];
    ctx_sv39_bare = taken_ctx[9];
    ctx_setup(ctx_sv48_sv48x4, vm_a, 1, 4);
    ctx_setup(ctx_sv39_sv48x4, vm_a, 1, 3);
    ctx_setup(ctx_bare_sv48x4, vm_a, 1, 0);
    ctx_setup(ctx_sv39_sv39x4, vm_b, 1, 3);
    ctx_setup(ctx_sv48_sv39x4, vm_b, 1, 4);
    ctx_setup(ctx_bare_sv39x4, vm_b, 1, 0);
    ctx_setup(ctx_host_sv48, vm_host, 0, 4);
    ctx_setup(ctx_host_sv39, vm_host, 0, 3);
    ctx_setup(ctx_sv48_bare, vm_flat, 1, 4);
    ctx_setup(ctx_sv39_bare, vm_flat, 1, 3);
  endtask

  function automatic context_list_t every_context();
    context_list_t walked;
    walked = '{
        ctx_sv48_sv48x4,
        ctx_sv39_sv39x4,
        ctx_sv39_sv48x4,
        ctx_sv48_sv39x4,
        ctx_bare_sv48x4,
        ctx_bare_sv39x4,
        ctx_host_sv48,
        ctx_host_sv39,
        ctx_sv48_bare,
        ctx_sv39_bare
    };
    return walked;
  endfunction

  function automatic int max_vs_size(int ctx);
    return ctx_vs_levels[ctx] == 4 ? SZ_512G : SZ_1G;
  endfunction

  function automatic int max_g_size(int ctx);
    int levels;
    levels = vm_g_levels[ctx_vmid[ctx]];
    return levels == 4 ? SZ_512G : levels == 3 ? SZ_1G : SZ_4K;
  endfunction

  // reads of a cold walk of a 4K page in 4K g pages
  function automatic int cold_reads(int ctx);
    int vs;
    int g;
    vs = ctx_vs_levels[ctx];
    g  = vm_g_levels[ctx_vmid[ctx]];
    if (g == 0) return vs;
    return vs + (vs + 1) * g;
  endfunction

  function automatic bit map_random(int ctx, output logic [VPN_W-1:0] vpn);
    int vs_size;
    int g_size;
    vs_size = ctx_vs_levels[ctx] != 0 ? random_size(max_vs_size(ctx)) : SZ_4K;
    g_size  = vm_g_levels[ctx_vmid[ctx]] != 0 ? random_size(max_g_size(ctx)) : SZ_4K;
    return map_page(ctx, vs_size, g_size, vpn);
  endfunction

  //--------------------------------------------------------------------------
  // tests
  //--------------------------------------------------------------------------

  task automatic test_count();
    int walked_contexts[$];
    walked_contexts = every_context();
    foreach (walked_contexts[i]) begin
      int ctx;
      logic [VPN_W-1:0] vpn;
      ctx = walked_contexts[i];
      if (!map_page(ctx, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");

      // cold, every cache misses
      vswc_mode = CACHE_MISS;
      gtlb_mode = CACHE_MISS;
      launch(ctx, vpn);
      wait_idle();
      $display("cold walk, vs levels %0d g levels %0d: %0d reads, expected %0d", ctx_vs_levels[ctx],
               vm_g_levels[ctx_vmid[ctx]], reads_of[last_walker], cold_reads(ctx));
      if (reads_of[last_walker] != cold_reads(ctx)) fail("cold walk read count");
      if (ctx == ctx_sv48_sv48x4 && reads_of[last_walker] != 24)
        fail("sv48 over sv48x4 is not 24 reads");

      // warm, the caches answer with their deepest entries
      vswc_mode = CACHE_DEEPEST;
      gtlb_mode = CACHE_DEEPEST;
      launch(ctx, vpn);
      wait_idle();
      begin
        int expected;
        expected = ctx_vs_levels[ctx] != 0 ? 1 : 0;
        $display("warm walk, vs levels %0d g levels %0d: %0d reads, expected %0d",
                 ctx_vs_levels[ctx], vm_g_levels[ctx_vmid[ctx]], reads_of[last_walker], expected);
        if (reads_of[last_walker] != expected) fail("warm walk read count");
      end
    end
    vswc_mode = CACHE_RANDOM;
    gtlb_mode = CACHE_RANDOM;
  endtask

  // an axi error on each g-stage read of the final gpa, after a 4k vs leaf
  task automatic test_final_g_error();
    int walked_contexts[$];
    walked_contexts = '{
        ctx_sv39_sv39x4,
        ctx_sv48_sv48x4,
        ctx_sv39_sv48x4,
        ctx_sv48_sv39x4,
        ctx_bare_sv39x4,
        ctx_bare_sv48x4
    };
    vswc_mode = CACHE_MISS;
    gtlb_mode = CACHE_MISS;
    foreach (walked_contexts[i]) begin
      int ctx;
      logic [VPN_W-1:0] vpn;
      path_entry_t path[$];
      ctx = walked_contexts[i];
      if (!map_page(ctx, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
      walk_path(ctx, vpn, path);
      foreach (path[j]) begin
        int faults_before;
        int fills_before;
        if (!path[j].g_stage || !path[j].final_g) continue;
        faults_before = final_g_access_faults;
        fills_before = fills_seen.sum();
        error_word = path[j].word;
        error_word_set = 1;
        launch(ctx, vpn);
        wait_idle();
        error_word_set = 0;
        $display("error on the level %0d g read of the final gpa, vs levels %0d g levels %0d",
                 path[j].level, ctx_vs_levels[ctx], vm_g_levels[ctx_vmid[ctx]]);
        if (final_g_access_faults != faults_before + 1)
          fail("no access fault at the final g stage");
        if (fills_seen.sum() != fills_before) fail("a walk with an axi error filled");
      end
    end
    vswc_mode = CACHE_RANDOM;
    gtlb_mode = CACHE_RANDOM;
  endtask

  // every leaf size at both stages, cache hits and misses, some walks in parallel
  task automatic test_sizes(int rounds);
    int walked_contexts[$];
    walked_contexts = every_context();
    for (int round = 0; round < rounds; round++) begin
      foreach (walked_contexts[i]) begin
        int ctx;
        ctx = walked_contexts[i];
        for (int vs_size = 0; vs_size <= max_vs_size(ctx); vs_size++) begin
          for (int g_size = 0; g_size <= max_g_size(ctx); g_size++) begin
            logic [VPN_W-1:0] vpn;
            if (ctx_vs_levels[ctx] == 0 && vs_size != 0) continue;
            if (!map_page(ctx, vs_size, g_size, vpn)) continue;
            launch(ctx, vpn);
            if ($urandom_range(0, 3) == 0) launch(ctx, vpn);
          end
        end
      end
    end
    wait_idle();
  endtask

  // every malformed pte kind on every pte of the path
  task automatic test_faults(int rounds);
    int walked_contexts[$];
    walked_contexts = '{
        ctx_sv48_sv48x4,
        ctx_sv39_sv39x4,
        ctx_sv39_sv48x4,
        ctx_sv48_sv39x4,
        ctx_bare_sv48x4,
        ctx_host_sv48,
        ctx_sv39_bare
    };
    for (int round = 0; round < rounds; round++) begin
      foreach (walked_contexts[i]) begin
        for (int kind = 1; kind < BAD_COUNT; kind++) begin
          int ctx;
          logic [VPN_W-1:0] vpn;
          path_entry_t path[$];
          ctx = walked_contexts[i];
          wait_idle();
          if (!map_random(ctx, vpn)) continue;
          walk_path(ctx, vpn, path);
          if (!corrupt(ctx, vpn, bad_e'(kind), $urandom_range(0, path.size() - 1))) continue;
          drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
          launch(ctx, vpn);
          wait_idle();
          write_pte(corrupted_word, corrupted_pte, corrupted_pte);
          drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
        end
      end
    end
    wait_idle();
    // the root of a guest table beyond the range
    begin
      logic [PPN_W-1:0] saved;
      logic [VPN_W-1:0] vpn;
      if (map_page(ctx_sv39_sv39x4, SZ_4K, SZ_4K, vpn)) begin
        saved = ctx_keys[ctx_sv39_sv39x4].vs_atp.ppn;
        ctx_keys[ctx_sv39_sv39x4].vs_atp.ppn = saved | (PPN_W'(1) << 30);
        drive_kill(vmid_bit(ctx_vmid[ctx_sv39_sv39x4]), '0, 1);
        launch(ctx_sv39_sv39x4, vpn);
        wait_idle();
        ctx_keys[ctx_sv39_sv39x4].vs_atp.ppn = saved;
      end
      vpn = VPN_W'(1) << 30;
      launch(ctx_bare_sv39x4, vpn);
      wait_idle();
    end
    wide_gpa_ptes();
  endtask

  // vs ptes, table pointers and leaves, whose top ppn bit puts the gpa far past the x4 range
  task automatic wide_gpa_ptes();
    int walked_contexts[$];
    walked_contexts = '{ctx_sv39_sv39x4, ctx_sv48_sv48x4, ctx_sv39_sv48x4, ctx_sv48_sv39x4};
    wide_gpa_faults = 0;
    foreach (walked_contexts[i]) begin
      for (int leaf = 0; leaf < 2; leaf++) begin
        int ctx;
        logic [VPN_W-1:0] vpn;
        path_entry_t path[$];
        path_entry_t entry;
        logic [63:0] pte;
        ctx = walked_contexts[i];
        wait_idle();
        if (!map_page(ctx, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
        walk_path(ctx, vpn, path);
        entry.g_stage = 1;
        foreach (path[j]) begin
          if (!path[j].g_stage && pte_is_leaf(mem_read(path[j].word)) == leaf[0]) entry = path[j];
        end
        if (entry.g_stage) $fatal(1, "no vs pte of the wanted kind");
        pte = mem_read(entry.word);
        corrupted_word = entry.word;
        corrupted_pte = pte;
        pte[10+PPN_W-1] = 1'b1;
        write_pte(entry.word, corrupted_pte, pte);
        drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
        launch(ctx, vpn);
        wait_idle();
        write_pte(corrupted_word, corrupted_pte, corrupted_pte);
        drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
      end
    end
    $display("guest-page faults with a gpa above bit %0d: %0d", GPA_W - 1, wide_gpa_faults);
    if (wide_gpa_faults != 2 * walked_contexts.size()) fail("wide gpa faults missing");
  endtask

  // one walk, poisoned at a swept cycle, with its tables changed after the fence
  task automatic poison_sweep(int ctx, int kind, int span, int stride);
    for (int delay = 0; delay < span; delay += stride) begin
      logic [VPN_W-1:0] vpn;
      path_entry_t path[$];
      if (!map_random(ctx, vpn)) continue;
      walk_path(ctx, vpn, path);
      launch(ctx, vpn);
      repeat (delay) @(negedge clk);
      case (kind)
        0: drive_kill('0, ctx_bit(ctx), 0);
        1:
        drive_probe('0, ctx_bit(ctx), vpn ^ VPN_W'($urandom_range(0, 3) << (9 * $urandom_range(0, 3
                    ))));
        2: drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
        default: drive_probe(vmid_bit(ctx_vmid[ctx]), '0, vpn);
      endcase

      // change a pte on the path once the fence has been applied
      corrupted_word = '0;
      if ((kind == 0 || kind == 2) && path.size() != 0) begin
        path_entry_t entry;
        logic [63:0] pte;
        entry = path[$urandom_range(0, path.size()-1)];
        pte = mem_read(entry.word);
        corrupted_word = entry.word;
        corrupted_pte = pte;
        if (pte_is_leaf(pte)) begin
          pte[7] = ~pte[7];
          pte[62:61] = 2'($urandom_range(0, 2));
        end else if ($urandom_range(0, 3) == 0) begin
          pte[0] = 0;
        end
        if (kind == 2 || !entry.g_stage) write_pte(entry.word, corrupted_pte, pte);
      end
      wait_idle();
      if (corrupted_word != 0) begin
        write_pte(corrupted_word, corrupted_pte, corrupted_pte);
        drive_kill(vmid_bit(ctx_vmid[ctx]), '0, 1);
      end
    end
  endtask

  task automatic test_poison(int span, int stride);
    int walked_contexts[$];
    walked_contexts = '{
        ctx_sv48_sv48x4,
        ctx_sv39_sv39x4,
        ctx_host_sv48,
        ctx_bare_sv48x4,
        ctx_sv48_bare
    };
    foreach (walked_contexts[i]) begin
      for (int kind = 0; kind < 4; kind++) begin
        poison_sweep(walked_contexts[i], kind, span, stride);
      end
    end
  endtask

  // random fences while a stream of walks runs
  bit fence_storm;

  task automatic fence_source();
    while (fence_storm) begin
      int ctx;
      repeat ($urandom_range(5, 60)) @(negedge clk);
      if (!fence_storm) break;
      ctx = contexts[$urandom_range(0, contexts.size()-1)];
      case ($urandom_range(
          0, 3
      ))
        0: drive_kill('0, ctx_bit(ctx), 0);
        1: drive_kill(vmid_bit(ctx_vmid[ctx]), '0, coin());
        2:
        drive_probe('0, ctx_bit(ctx), VPN_W'({$urandom, $urandom}) & ((VPN_W'(1) << va_bits(ctx
                    )) - 1));
        default: begin
          mapping_t m;
          if (mappings.size() != 0) begin
            m = mappings[$urandom_range(0, mappings.size()-1)];
            drive_probe(coin() ? vmid_bit(ctx_vmid[m.ctx]) : '0, ctx_bit(m.ctx),
                        m.vpn ^ VPN_W'($urandom_range(0, 31)));
          end
        end
      endcase
    end
  endtask

  function automatic bit in_flight(int ctx, logic [VPN_W-1:0] vpn);
    for (int w = 0; w < NW; w++) begin
      if (!walker_free[w] && walks[w].ctx == ctx && (walks[w].vpn >> 18) == (vpn >> 18)) return 1;
    end
    return 0;
  endfunction

  task automatic test_stress(int walks_wanted, int malformed_pct, bit with_fences);
    for (int i = 0; i < 120; i++) begin
      mapping_t m;
      m.ctx = contexts[$urandom_range(0, contexts.size()-1)];
      if (!map_random(m.ctx, m.vpn)) continue;
      mappings.push_back(m);
    end
    foreach (mappings[i]) begin
      if ($urandom_range(0, 99) < malformed_pct) begin
        path_entry_t path[$];
        walk_path(mappings[i].ctx, mappings[i].vpn, path);
        void'(corrupt(
            mappings[i].ctx,
            mappings[i].vpn,
            bad_e'($urandom_range(
                1, BAD_COUNT - 1
            )),
            $urandom_range(
                0, path.size() - 1)
        ));
      end
    end
    fence_storm = with_fences;
    fork
      fence_source();
    join_none
    for (int i = 0; i < walks_wanted; i++) begin
      mapping_t m;
      do m = mappings[$urandom_range(0, mappings.size()-1)]; while (in_flight(m.ctx, m.vpn));
      launch(m.ctx, m.vpn);
    end
    fence_storm = 0;
    wait_idle();
  endtask

  // one walk poisoned exactly once, against the requests of the same walk unpoisoned
  localparam int STEP_VSWC = 0;
  localparam int STEP_GTLB = 1;
  localparam int STEP_G_READ = 2;
  localparam int STEP_VS_READ = 3;

  int restart_cover[4][2];
  int restart_cover_last;

  function automatic int count_reads(obs_e kinds[$], int last);
    /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int i = 0; i <= last && i < kinds.size(); i++) begin
      if (kinds[i] == OBS_READ) count++;
    end
    return count;
  endfunction

  // flips d and the memory type of the vs leaf, or of the g leaf of the final page
  function automatic void rewrite_leaf(int ctx, logic [VPN_W-1:0] vpn, bit g_stage);
    path_entry_t path[$];
    walk_path(ctx, vpn, path);
    for (int i = path.size() - 1; i >= 0; i--) begin
      logic [63:0] old;
      logic [63:0] pte;
      if (path[i].g_stage != g_stage || (g_stage && !path[i].final_g)) continue;
      old = mem_read(path[i].word);
      if (!pte_is_leaf(old)) continue;
      pte = old;
      pte[7] = ~pte[7];
      pte[62:61] = pte[62:61] == 2'd2 ? 2'd0 : pte[62:61] + 2'd1;
      write_pte(path[i].word, old, pte);
      return;
    end
    $fatal(1, "no leaf to rewrite on the path of %h", vpn);
  endfunction

  task automatic restart_case(int ctx, int mode, int step, bit answered, int fence, bit rewrite,
                              output bit ran);
    logic [VPN_W-1:0] vpn;
    path_entry_t path[$];
    obs_e kinds[$];
    ref_t old_tables;
    ref_t new_tables;
    bit restart_due;
    int reads_due;
    int kind;
    int w;

    ran = 0;
    if (!map_page(ctx, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
    walk_path(ctx, vpn, path);
    w = $urandom_range(0, NW - 1);
    vswc_mode = mode;
    gtlb_mode = mode;
    if (mode == CACHE_DEEPEST) begin
      launch(ctx, vpn, w);
      wait_idle();
    end
    launch(ctx, vpn, w);
    wait_idle();
    kinds = request_kinds[w];
    if (step >= kinds.size()) return;
    ran = 1;
    old_tables = translate(ctx, vpn);

    // the fence is valid in the cycle after the handshake or the answer
    launch(ctx, vpn, w);
    forever begin
      if ((answered ? answers_of[w] : requests_of[w]) > step) break;
      if (!walk_active[w]) begin
        fail($sformatf("restart case ctx %0d step %0d: the walk ended before the step", ctx, step));
        return;
      end
      @(negedge clk);
    end
    case (fence)
      0: kill_now('0, ctx_bit(ctx), 0);
      1: probe_now('0, ctx_bit(ctx), vpn);
      default: kill_now(vmid_bit(ctx_vmid[ctx]), '0, 1);
    endcase
    // only a leaf the fence covers is changed
    if (rewrite) begin
      bit vs_leaf;
      bit g_leaf;
      vs_leaf = ctx_vs_levels[ctx] != 0;
      g_leaf  = fence == 2 && vm_g_levels[ctx_vmid[ctx]] != 0;
      if (vs_leaf && g_leaf) vs_leaf = coin();
      if (vs_leaf || g_leaf) rewrite_leaf(ctx, vpn, !vs_leaf);
    end
    new_tables = translate(ctx, vpn);
    wait_idle();

    // restarted when a pte read would follow the fence, otherwise answered without fills
    restart_due = count_reads(kinds, kinds.size() - 1) > count_reads(kinds, step) ||
        (kinds[step] == OBS_READ && !answered);
    reads_due = count_reads(kinds, step);
    if (restart_due) begin
      reads_due += mode == CACHE_MISS ? count_reads(kinds, kinds.size() - 1) : ctx_vs_levels[ctx];
    end
    if (restarts_of[w] != int'(restart_due)) begin
      fail($sformatf(
           "restart case ctx %0d mode %0d step %0d answered %0d fence %0d: %0d restarts, expected %0d",
           ctx,
           mode,
           step,
           answered,
           fence,
           restarts_of[w],
           restart_due
           ));
    end
    if (reads_of[w] != reads_due) begin
      fail($sformatf(
           "restart case ctx %0d mode %0d step %0d answered %0d: %0d reads, expected %0d",
           ctx,
           mode,
           step,
           answered,
           reads_of[w],
           reads_due
           ));
    end
    if (restart_due) begin
      check_result(w, new_tables, result_of[w], 0, 0);
    end else begin
      check_result(w, old_tables, result_of[w], 1, 1);
      if (fills_of[w] != 0) begin
        fail($sformatf(
             "restart case ctx %0d step %0d: poisoned after its last read, %0d fills",
             ctx,
             step,
             fills_of[w]
             ));
      end
      if (count_reads(kinds, kinds.size() - 1) != 0) restart_cover_last++;
    end

    kind = kinds[step] == OBS_VSWC ? STEP_VSWC : kinds[step] == OBS_GTLB ? STEP_GTLB : STEP_VS_READ;
    if (kinds[step] == OBS_READ && mode == CACHE_MISS && path[count_reads(
            kinds, step
        )-1].g_stage) begin
      kind = STEP_G_READ;
    end
    restart_cover[kind][answered]++;
  endtask

  // guest page of the vs table that a page's walk reads at a level
  function automatic logic [PPN_W-1:0] vs_table_gppn(int ctx, logic [VPN_W-1:0] vpn, int target);
    int vmid;
    logic [PPN_W-1:0] table_gppn;
    vmid = ctx_vmid[ctx];
    table_gppn = ctx_keys[ctx].vs_atp.ppn;
    for (int level = ctx_vs_levels[ctx] - 1; level > target; level--) begin
      table_gppn = pte_ppn(
          mem_read(word_of(guest_to_host(vmid, table_gppn), table_index(PPN_W'(vpn), level, 0))));
    end
    return table_gppn;
  endfunction

  // a guest page that holds a vs table is also mapped as a data page, and its g leaf is made
  // execute-only. A walk of the data page puts that leaf in the g-tlb, and a walk through the
  // table then hits it and must fault without reading the g-stage tables.
  task automatic gtlb_implicit_case(int ctx, int level, output bit ran);
    int vmid;
    int tries;
    int data_walker;
    int table_walker;
    int faults_before;
    bit found;
    logic [VPN_W-1:0] table_vpn;
    logic [VPN_W-1:0] data_vpn;
    logic [PPN_W-1:0] table_gppn;
    logic [63:0] old;
    logic [63:0] pte;
    path_entry_t path[$];
    gref_t g;
    ref_t expected;

    ran = 0;
    vmid = ctx_vmid[ctx];

    // a table page with a 4K g leaf of its own
    vm_window_left[vmid] = 0;
    found = 0;
    for (tries = 0; tries < 20 && !found; tries++) begin
      if (!map_page(ctx, SZ_4K, SZ_4K, table_vpn)) continue;
      table_gppn = vs_table_gppn(ctx, table_vpn, level);
      g = g_reference(vmid, table_gppn);
      found = !g.fault && g.size == SZ_4K;
    end
    if (!found) return;

    // the same guest page as data, reached through other tables
    found = 0;
    for (tries = 0; tries < 20 && !found; tries++) begin
      data_vpn = VPN_W'(random_page(va_bits(ctx), SZ_4K));
      if (((data_vpn ^ table_vpn) & span_mask(level)) == 0) continue;
      found = vs_map(ctx, data_vpn, SZ_4K, table_gppn, 1, coin(), coin(), coin(), 0, coin(), 0);
    end
    if (!found) return;

    // execute-only g leaf under a g-stage fence
    g_path(vmid, table_gppn, 0, path);
    old = mem_read(path[$].word);
    pte = old;
    pte[1] = 0;
    pte[2] = 0;
    pte[3] = 1;
    write_pte(path[$].word, old, pte);
    drive_kill(vmid_bit(vmid), '0, 1);
    ran = 1;

    data_walker = $urandom_range(0, NW - 1);
    launch(ctx, data_vpn, data_walker);
    wait_idle();
    expected = translate(ctx, data_vpn);
    if (expected.point != FAULT_AT_NONE || expected.g_perm.r) begin
      fail($sformatf(
           "ctx %0d level %0d: data page %h does not reach the execute-only leaf",
           ctx,
           level,
           data_vpn
           ));
    end
    check_result(data_walker, expected, result_of[data_walker], 0, 0);
    found = 0;
    foreach (g_entries[i]) begin
      if (g_entries[i].vmid == vmid && g_entries[i].leaf && !g_entries[i].perm.r
          && g_entries[i].gppn == GPPN_W'(table_gppn)) begin
        found = 1;
      end
    end
    if (!found) begin
      fail($sformatf(
           "ctx %0d level %0d: no g-tlb entry for the execute-only page %h", ctx, level, table_gppn
           ));
    end

    table_walker  = $urandom_range(0, NW - 1);
    faults_before = gtlb_implicit_faults;
    launch(ctx, table_vpn, table_walker);
    wait_idle();
    expected = translate(ctx, table_vpn);
    if (expected.point != FAULT_AT_VS || !expected.implicit) begin
      fail($sformatf(
           "ctx %0d level %0d: the reference walk of %h does not fault on the table",
           ctx,
           level,
           table_vpn
           ));
    end
    check_result(table_walker, expected, result_of[table_walker], 0, 0);
    if (gtlb_implicit_faults != faults_before + 1) begin
      fail($sformatf(
           "ctx %0d level %0d: the walk of %h did not hit the execute-only g-tlb entry",
           ctx,
           level,
           table_vpn
           ));
    end

    // the table page readable again for later cases
    write_pte(path[$].word, pte, old);
    drive_kill(vmid_bit(vmid), '0, 1);
  endtask

  task automatic test_gtlb_implicit(int rounds);
    int walked_contexts[4];
    int cases;
    walked_contexts = '{ctx_sv48_sv48x4, ctx_sv39_sv39x4, ctx_sv39_sv48x4, ctx_sv48_sv39x4};
    gtlb_mode = CACHE_DEEPEST;
    window_size = SZ_4K;
    cases = 0;
    for (int round = 0; round < rounds; round++) begin
      foreach (walked_contexts[i]) begin
        for (int level = 0; level < ctx_vs_levels[walked_contexts[i]] - 1; level++) begin
          bit ran;
          vswc_mode = coin() ? CACHE_MISS : CACHE_DEEPEST;
          gtlb_implicit_case(walked_contexts[i], level, ran);
          if (!ran)
            fail($sformatf("ctx %0d level %0d: no room for the case", walked_contexts[i], level));
          cases += int'(ran);
        end
      end
    end
    $display("implicit faults on a g-tlb hit: %0d in %0d cases", gtlb_implicit_faults, cases);
    if (gtlb_implicit_faults != cases) fail("a case did not hit the execute-only g-tlb entry");
  endtask

  function automatic logic [VPN_W-1:0] unmapped_vpn(int ctx);
    for (int tries = 0; tries < 1000; tries++) begin
      logic [VPN_W-1:0] vpn;
      vpn = VPN_W'(random_page(va_bits(ctx), SZ_4K));
      if (mem_read(
              word_of(ctx_keys[ctx].vs_atp.ppn, table_index(PPN_W'(vpn), ctx_vs_levels[ctx] - 1, 0))
          ) == 0) begin
        return vpn;
      end
    end
    $fatal(1, "no unmapped root entry in context %0d", ctx);
  endfunction

  // The walker's last walk ended at the root of an sv48 table. A probe in the start window of
  // its next walk, an sv39 one, falls in that 512G region but not in the new 1G root region.
  task automatic restart_stale_region(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int delay = 0; delay < 6; delay++) begin
        logic [VPN_W-1:0] vpn;
        int w;
        w = $urandom_range(0, NW - 1);
        launch(ctx_host_sv48, unmapped_vpn(ctx_host_sv48), w);
        wait_idle();
        if (!map_page(ctx_host_sv39, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
        launch(ctx_host_sv39, vpn, w);
        repeat (delay) @(negedge clk);
        drive_probe('0, ctx_bit(ctx_host_sv39), vpn ^ (VPN_W'(1) << 18));
        wait_idle();
        if (restarts_of[w] != 0) begin
          fail($sformatf(
               "walker %0d restarted by a probe outside its root region, delay %0d", w, delay));
        end
      end
    end
  endtask

  task automatic test_restart();
    int walked_contexts[$];
    int modes[2];
    walked_contexts = '{
        ctx_sv48_sv48x4,
        ctx_sv39_sv39x4,
        ctx_bare_sv48x4,
        ctx_host_sv48,
        ctx_sv48_bare
    };
    modes = '{CACHE_MISS, CACHE_DEEPEST};
    cache_latency_min = 3;
    read_latency_min = 3;
    foreach (walked_contexts[i]) begin
      foreach (modes[m]) begin
        for (int step = 0; step < 64; step++) begin
          bit any;
          any = 0;
          for (int answered = 0; answered < 2; answered++) begin
            bit ran;
            restart_case(walked_contexts[i], modes[m], step, answered[0],
                         (step + answered) % (modes[m] == CACHE_MISS ? 3 : 2), coin(), ran);
            any |= ran;
          end
          if (!any) break;
        end
      end
    end
    restart_stale_region(3);
    $display(
        "restart cases: vswc %0d/%0d gtlb %0d/%0d g read %0d/%0d vs read %0d/%0d, after the last read %0d",
        restart_cover[STEP_VSWC][0], restart_cover[STEP_VSWC][1], restart_cover[STEP_GTLB][0],
        restart_cover[STEP_GTLB][1], restart_cover[STEP_G_READ][0], restart_cover[STEP_G_READ][1],
        restart_cover[STEP_VS_READ][0], restart_cover[STEP_VS_READ][1], restart_cover_last);
    foreach (restart_cover[k, a]) begin
      if (restart_cover[k][a] == 0)
        fail($sformatf("no restart case at step %0d answered %0d", k, a));
    end
    if (restart_cover_last == 0) fail("no walk poisoned after its last read");
  endtask

  // restart hold: walks poisoned while a read is outstanding, so each restart is the cycle of
  // the beat it discards, and the hold is checked in every cycle against those restarts
  bit hold_at[longint];
  bit hold_logging;
  semaphore fence_lock = new(1);

  always @(posedge clk) begin
    if (rst_n && hold_logging) hold_at[cycle] = restart_hold;
    if (rst_n && restart_hold && walker_free == '1) fail("restart hold with every walker free");
  end

  task automatic poison_reads(int w, int ctx, int poisons, output longint limit_cycle);
    limit_cycle = -1;
    for (int i = 0; i < poisons; i++) begin
      int target;
      int answered;
      target = reads_of[w] + 1 + $urandom_range(0, 3);
      while (reads_of[w] < target) begin
        if (!walk_active[w]) begin
          fail($sformatf("walker %0d ended before poison %0d", w, i));
          return;
        end
        @(negedge clk);
      end
      answered = answers_of[w];
      fence_lock.get();
      kill_now('0, ctx_bit(ctx), 0);
      fence_lock.put();
      while (answers_of[w] == answered) @(negedge clk);
      if (i == RESTART_LIMIT - 1) limit_cycle = answer_cycle_of[w] + 1;
    end
  endtask

  task automatic restart_limit_round(int first_poisons, int second_poisons, int first_walker,
                                     int second_walker);
    int ctxs[2];
    int walkers[2];
    int poisons[2];
    longint limit_cycle[2];
    longint begin_cycle;
    longint end_cycle;
    int high_cycles;
    int mismatches;
    ctxs = '{ctx_sv48_sv48x4, ctx_sv39_sv39x4};
    walkers = '{first_walker, second_walker};
    poisons = '{first_poisons, second_poisons};
    hold_at.delete();
    hold_logging = 1;
    begin_cycle  = cycle;
    foreach (ctxs[k]) begin
      logic [VPN_W-1:0] vpn;
      limit_cycle[k] = -1;
      if (poisons[k] < 0) continue;
      if (!map_page(ctxs[k], SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
      launch(ctxs[k], vpn, walkers[k]);
    end
    fork
      if (poisons[0] > 0) poison_reads(walkers[0], ctxs[0], poisons[0], limit_cycle[0]);
      if (poisons[1] > 0) poison_reads(walkers[1], ctxs[1], poisons[1], limit_cycle[1]);
    join
    wait_idle();
    end_cycle = cycle;
    hold_logging = 0;

    foreach (ctxs[k]) begin
      if (poisons[k] >= 0 && restarts_of[walkers[k]] != poisons[k]) begin
        fail($sformatf(
             "walker %0d restarted %0d times for %0d poisons",
             walkers[k],
             restarts_of[walkers[k]],
             poisons[k]
             ));
      end
    end
    high_cycles = 0;
    mismatches  = 0;
    for (longint c = begin_cycle + 1; c < end_cycle; c++) begin
      bit expected;
      expected = 0;
      foreach (ctxs[k]) begin
        if (limit_cycle[k] >= 0 && c >= limit_cycle[k] && c < free_cycle_of[walkers[k]])
          expected = 1;
      end
      if (!hold_at.exists(c)) continue;
      high_cycles += int'(hold_at[c]);
      if (hold_at[c] != expected && mismatches++ < 5) begin
        fail($sformatf(
             "restart hold %0d in cycle %0d, expected %0d (limits %0d %0d, free %0d %0d)",
             hold_at[c],
             c,
             expected,
             limit_cycle[0],
             limit_cycle[1],
             free_cycle_of[walkers[0]],
             free_cycle_of[walkers[1]]
             ));
      end
    end
    $display("restart hold round %0d/%0d poisons: high for %0d cycles", first_poisons,
             second_poisons, high_cycles);
  endtask

  task automatic test_restart_limit();
    int first;
    int second;
    vswc_mode = CACHE_MISS;
    gtlb_mode = CACHE_MISS;
    read_latency_min = 4;
    read_latency_max = 10;
    first = $urandom_range(0, NW - 1);
    second = (first + 1 + $urandom_range(0, NW - 2)) % NW;

    // below, at and past the limit, then the same walker again with a cleared count
    restart_limit_round(RESTART_LIMIT - 1, -1, first, second);
    restart_limit_round(RESTART_LIMIT, -1, first, second);
    restart_limit_round(0, -1, first, second);
    restart_limit_round(RESTART_LIMIT + 2, -1, first, second);
    restart_limit_round(RESTART_LIMIT - 1, -1, first, second);

    // two walks at once, each keeping the hold up until it ends
    restart_limit_round(RESTART_LIMIT, RESTART_LIMIT, first, second);
    restart_limit_round(RESTART_LIMIT + 1, RESTART_LIMIT - 1, first, second);
    restart_limit_round(RESTART_LIMIT - 1, RESTART_LIMIT + 1, first, second);
    for (int round = 0; round < 6; round++) begin
      restart_limit_round($urandom_range(0, RESTART_LIMIT + 2), $urandom_range(0, RESTART_LIMIT + 2
                          ), first, second);
    end
  endtask


  // a fence swept over the end of a walk, around the cycle in which its result is loaded
  task automatic test_done_fence();
    int walked_contexts [3];
    int load_cycle_hits;
    int after_hits;
    walked_contexts = '{ctx_sv48_sv48x4, ctx_host_sv39, ctx_bare_sv48x4};
    vswc_mode = CACHE_MISS;
    gtlb_mode = CACHE_MISS;
    cache_latency_min = 3;
    read_latency_min = 3;
    load_cycle_hits = 0;
    after_hits = 0;
    foreach (walked_contexts[i]) begin
      for (int delay = 0; delay < 10; delay++) begin
        logic [VPN_W-1:0] vpn;
        int ctx;
        int answers;
        int w;
        longint fence_cycle;
        ctx = walked_contexts[i];
        if (!map_page(ctx, SZ_4K, SZ_4K, vpn)) $fatal(1, "no room for a mapping");
        w = $urandom_range(0, NW - 1);
        launch(ctx, vpn, w);
        wait_idle();
        answers = answers_of[w];

        launch(ctx, vpn, w);
        while (answers_of[w] < answers && walk_active[w]) @(negedge clk);
        repeat (delay) @(negedge clk);
        fence_cycle = cycle;
        if (delay % 2 == 0) kill_now('0, ctx_bit(ctx), 0);
        else probe_now('0, ctx_bit(ctx), vpn);
        wait_idle();

        if (fence_cycle == result_cycle_of[w] - 1) load_cycle_hits++;
        if (fence_cycle >= result_cycle_of[w]) after_hits++;
        if (fence_cycle < result_cycle_of[w] && !result_of[w].no_fill)
          fail($sformatf(
               "ctx %0d delay %0d: fence in cycle %0d, result presented in cycle %0d without no_fill",
               ctx,
               delay,
               fence_cycle,
               result_cycle_of[w]
               ));
      end
    end
    $display("fences in the result load cycle %0d, after the result %0d", load_cycle_hits,
             after_hits);
    if (load_cycle_hits == 0) fail("no fence landed in the cycle in which a result was loaded");
    if (after_hits == 0) fail("no fence landed after a result was presented");
  endtask

  // vs leaf rights r, rw, x, rx or rwx, with u and d at random
  function automatic logic [63:0] random_vs_rights(logic [63:0] pte);
    /*verilator no_inline_task*/
    int rights;
    rights = $urandom_range(0, 4);
    pte[1] = rights != 2;
    pte[2] = rights == 1 || rights == 4;
    pte[3] = rights >= 2;
    pte[4] = coin();
    pte[7] = coin();
    return pte;
  endfunction

  function automatic bit vs_leaf_entry(int ctx, logic [VPN_W-1:0] vpn, output path_entry_t leaf);
    path_entry_t path[$];
    walk_path(ctx, vpn, path);
    for (int i = path.size() - 1; i >= 0; i--) begin
      if (path[i].g_stage) continue;
      leaf = path[i];
      return pte_is_leaf(mem_read(path[i].word));
    end
    return 0;
  endfunction

  function automatic vs_perm_t perm_of(logic [63:0] pte);
    /*verilator no_inline_task*/
    return '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
  endfunction

  function automatic need_request_t random_request();
    need_request_t request;
    request.access = access_e'($urandom_range(0, 2));
    request.priv_s = coin();
    request.sum = coin();
    request.mxr = coin();
    request.hlvx = request.access == ACC_LOAD && $urandom_range(0, 2) == 0;
    return request;
  endfunction

  // requests that all fail, or all pass, on a leaf
  function automatic request_list_t requests_with(vs_perm_t perm, bit allowed, int count);
    request_list_t matching;
    request_list_t picked;
    foreach (all_requests[i]) begin
      if (vs_request_allows(all_requests[i], perm) == allowed) matching.push_back(all_requests[i]);
    end
    for (int i = 0; i < count && matching.size() != 0; i++) begin
      picked.push_back(matching[$urandom_range(0, matching.size()-1)]);
    end
    return picked;
  endfunction

  function automatic int free_walker();
    int candidates[$];
    for (int i = 0; i < NW; i++) begin
      if (walker_free[i] && !walk_active[i]) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  localparam int NEED_HELD = 0;
  localparam int NEED_BEFORE_STEP = 1;
  localparam int NEED_AFTER_DONE = 2;

  // Random need masks against random vs leaf rights. A walker's mask is changed only before
  // the first step of its walk or after its result, so the leaf step sees exactly one mask.
  task automatic test_vs_need(int batches);
    int walked_contexts[$];
    int outcome_cover[CTX_ENTRIES][2];
    int timing_cover[3][2];
    int single_stage_fails;
    int nested_faults;
    int nested_walks;
    vs_need_t classes_seen;
    walked_contexts = every_context();
    single_stage_fails = 0;
    classes_seen = '0;
    outcome_cover = '{default: '{default: 0}};
    timing_cover = '{default: '{default: 0}};

    for (int batch = 0; batch < batches; batch++) begin
      int batch_walkers[$];
      int walks_wanted;
      int timing[NW];
      int dones_before[NW];
      bit late_pending[NW];
      vs_need_t decoy[NW];
      bit expect_fault[NW];
      int reads_due[NW];
      bit cold;

      vswc_mode = $urandom_range(0, 2);
      gtlb_mode = $urandom_range(0, 2);
      cold = vswc_mode == CACHE_MISS && gtlb_mode == CACHE_MISS;
      walks_wanted = $urandom_range(1, 6);

      for (int k = 0; k < walks_wanted; k++) begin
        int ctx;
        int w;
        bit nested;
        bit allowed;
        logic [VPN_W-1:0] vpn;
        path_entry_t leaf;
        path_entry_t path[$];
        vs_perm_t perm;
        request_list_t requests;

        // two in three walks on a nested context
        if ($urandom_range(0, 2) != 0) begin
          int nested_contexts[4];
          nested_contexts = '{ctx_sv48_sv48x4, ctx_sv39_sv39x4, ctx_sv39_sv48x4, ctx_sv48_sv39x4};
          ctx = nested_contexts[$urandom_range(0, 3)];
        end else begin
          ctx = walked_contexts[$urandom_range(0, walked_contexts.size()-1)];
        end
        w = free_walker();
        if (w < 0) break;
        if (!map_random(ctx, vpn)) continue;
        nested = ctx_vs_levels[ctx] != 0 && vm_g_levels[ctx_vmid[ctx]] != 0;

        // leaf rights
        perm   = '1;
        if (ctx_vs_levels[ctx] != 0) begin
          logic [63:0] old;
          logic [63:0] pte;
          if (!vs_leaf_entry(ctx, vpn, leaf)) $fatal(1, "no vs leaf on the path of %h", vpn);
          old = mem_read(leaf.word);
          pte = random_vs_rights(old);
          write_pte(leaf.word, old, pte);
          perm = perm_of(pte);
        end

        // requests, half of them drawn to fail
        if (coin()) begin
          repeat ($urandom_range(1, 4)) requests.push_back(random_request());
        end else begin
          requests = requests_with(perm, 0, $urandom_range(1, 3));
          if (requests.size() == 0) requests.push_back(random_request());
        end
        allowed = requests_allow(requests, perm);
        classes_seen |= need_mask(requests);

        // a decoy mask of the opposite outcome
        if (allowed) begin
          request_list_t failing;
          failing  = requests_with(perm, 0, $urandom_range(1, 3));
          decoy[w] = failing.size() != 0 ? need_mask(failing) : '0;
        end else begin
          decoy[w] = '1;
        end

        every_class[w] = 0;
        need_requests[w] = requests;
        timing[w] = $urandom_range(NEED_HELD, NEED_AFTER_DONE);
        walker_need[w] = timing[w] == NEED_BEFORE_STEP ? decoy[w] : need_mask(requests);
        expect_fault[w] = nested && !allowed;
        walk_path(ctx, vpn, path);
        reads_due[w] = 0;
        foreach (path[i]) begin
          if (!expect_fault[w] || !path[i].final_g) reads_due[w]++;
        end
        if (ctx_vs_levels[ctx] != 0 && !nested && !allowed) single_stage_fails++;
        if (nested) begin
          outcome_cover[ctx][expect_fault[w]]++;
          timing_cover[timing[w]][expect_fault[w]]++;
        end

        dones_before[w] = dones_of[w];
        launch(ctx, vpn, w);
        if (timing[w] == NEED_BEFORE_STEP) walker_need[w] = need_mask(requests);
        late_pending[w] = timing[w] == NEED_AFTER_DONE;
        batch_walkers.push_back(w);
      end

      // masks of the late walkers change once their results are out
      forever begin
        bit running;
        running = 0;
        foreach (batch_walkers[i]) begin
          int w;
          w = batch_walkers[i];
          running |= walk_active[w];
          if (late_pending[w] && dones_of[w] != dones_before[w]) begin
            walker_need[w]  = decoy[w];
            late_pending[w] = 0;
          end
        end
        if (!running) break;
        @(negedge clk);
      end
      wait_idle();

      foreach (batch_walkers[i]) begin
        int w;
        walk_result_t result;
        w = batch_walkers[i];
        result = result_of[w];
        if (expect_fault[w]) begin
          if (result.fault_point != FAULT_AT_VS_PERM || result.fault_class != FAULT_PAGE) begin
            fail($sformatf(
                 "walker %0d vpn %h: no vs permission fault, point %0d class %0d",
                 w,
                 walks[w].vpn,
                 result.fault_point,
                 result.fault_class
                 ));
          end
          if (fills_of[w] != 0)
            fail($sformatf("walker %0d: %0d fills after a vs permission fault", w, fills_of[w]));
          if (request_kinds[w].size() == 0 || request_kinds[w][$] != OBS_READ) begin
            fail($sformatf("walker %0d: last request of a vs permission fault is no read", w));
          end
        end else if (result.fault_point == FAULT_AT_VS_PERM) begin
          fail($sformatf(
               "walker %0d vpn %h: vs permission fault where a request passes", w, walks[w].vpn));
        end
        if (cold && reads_of[w] != reads_due[w]) begin
          fail($sformatf(
               "walker %0d vpn %h ctx %0d: %0d reads of a cold walk, expected %0d",
               w,
               walks[w].vpn,
               walks[w].ctx,
               reads_of[w],
               reads_due[w]
               ));
        end
        every_class[w] = 1;
        walker_need[w] = '1;
      end
    end

    nested_faults = timing_cover[0][1] + timing_cover[1][1] + timing_cover[2][1];
    nested_walks  = nested_faults + timing_cover[0][0] + timing_cover[1][0] + timing_cover[2][0];
    $display("vs need: faults %0d of %0d nested walks, masks failing a single-stage leaf %0d",
             nested_faults, nested_walks, single_stage_fails);
    foreach (timing_cover[k, f]) begin
      if (timing_cover[k][f] == 0)
        fail($sformatf("no nested walk of timing %0d and fault %0d", k, f));
    end
    foreach (walked_contexts[i]) begin
      int ctx;
      ctx = walked_contexts[i];
      if (ctx_vs_levels[ctx] == 0 || vm_g_levels[ctx_vmid[ctx]] == 0) continue;
      if (outcome_cover[ctx][0] == 0 || outcome_cover[ctx][1] == 0)
        fail($sformatf("context %0d lacks a passing or a failing leaf", ctx));
    end
    if (single_stage_fails == 0) fail("no single-stage walk met a mask that fails its leaf");
    if (classes_seen != '1) fail($sformatf("need classes never drawn: %b", ~classes_seen));
  endtask

  // sets the g bit of each vs pointer on a page's path with the given chance, and of its leaf
  function automatic void draw_vs_globals(int ctx, logic [VPN_W-1:0] vpn, int pointer_pct,
                                          int leaf_pct);
    path_entry_t path[$];
    walk_path(ctx, vpn, path);
    foreach (path[i]) begin
      logic [63:0] old;
      logic [63:0] pte;
      if (path[i].g_stage) continue;
      old = mem_read(path[i].word);
      pte = old;
      pte[5] = $urandom_range(0, 99) < (pte_is_leaf(old) ? leaf_pct : pointer_pct);
      if (pte != old) write_pte(path[i].word, old, pte);
    end
  endfunction

  // g bits on vs pointers, then warm walks whose cache answers carry the entry's global bit or a
  // random one
  task automatic test_vswc_global(int rounds);
    int walked_contexts[8];
    walked_contexts = '{
        ctx_sv48_sv48x4,
        ctx_sv39_sv39x4,
        ctx_sv39_sv48x4,
        ctx_sv48_sv39x4,
        ctx_host_sv48,
        ctx_host_sv39,
        ctx_sv48_bare,
        ctx_sv39_bare
    };
    cache_hit_pct = 80;
    for (int round = 0; round < rounds; round++) begin
      int ctx;
      int warm_walks;
      logic [VPN_W-1:0] vpn;
      ctx = walked_contexts[$urandom_range(0, 7)];
      if (!map_random(ctx, vpn)) continue;
      draw_vs_globals(ctx, vpn, 40, 15);
      drive_kill('0, ctx_bit(ctx), 0);

      // cold walk, which fills the vs walk cache
      vswc_global_random = 0;
      vswc_mode = CACHE_MISS;
      gtlb_mode = $urandom_range(0, 2);
      launch(ctx, vpn);
      wait_idle();

      // warm walks, some side by side
      warm_walks = $urandom_range(2, 5);
      repeat (warm_walks) begin
        vswc_mode = $urandom_range(0, 3) == 0 ? CACHE_DEEPEST : CACHE_RANDOM;
        gtlb_mode = $urandom_range(0, 2);
        vswc_global_random = coin();
        launch(ctx, vpn);
        if (coin()) launch(ctx, vpn);
        wait_idle();
      end
    end
    vswc_global_random = 0;
    vswc_mode = CACHE_RANDOM;
    gtlb_mode = CACHE_RANDOM;
    cache_hit_pct = 50;

    $display("vs walk cache hits by level, global clear/set: %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
             global_answers[0][0], global_answers[0][1], global_answers[1][0],
             global_answers[1][1], global_answers[2][0], global_answers[2][1],
             global_answers[3][0], global_answers[3][1]);
    $display("vs walk cache fills by level, global clear/set: %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
             global_fills[0][0], global_fills[0][1], global_fills[1][0], global_fills[1][1],
             global_fills[2][0], global_fills[2][1], global_fills[3][0], global_fills[3][1]);
    $display(
        "l2 fills global clear/set %0d/%0d, global only from the cache %0d, only from pointers %0d",
        l2_global_fills[0], l2_global_fills[1], global_by_answer, global_by_entries);
    foreach (global_answers[level, global_bit]) begin
      if (global_answers[level][global_bit] == 0)
        fail($sformatf("no vs walk cache hit at level %0d with global %0d", level, global_bit));
    end
    for (int level = 0; level < 3; level++) begin
      for (int global_bit = 0; global_bit < 2; global_bit++) begin
        if (global_fills[level][global_bit] == 0)
          fail($sformatf("no vs walk cache fill at level %0d with global %0d", level, global_bit));
      end
    end
    if (global_by_answer == 0) fail("no walk was global by its cache answer alone");
    if (global_by_entries == 0) fail("no walk was global by its pointers alone");
  endtask

  // reset in the middle of traffic, then a walk in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      logic [VPN_W-1:0] vpn;
      fork
        test_stress(12, 0, 0);
      join_none
      repeat ($urandom_range(20, 400)) @(negedge clk);
      rst_n = 0;
      reset_generation++;
      start_valid = 0;
      disable fork;
      kill = '0;
      va_probe = '0;
      repeat (3) @(negedge clk);
      for (int w = 0; w < NW; w++) begin
        obs_q[w].delete();
        answer_q[w].delete();
        fill_q[w].delete();
        free_q[w].delete();
        walk_active[w] = 0;
      end
      shadows_running = 0;
      fence_storm = 0;
      rst_n = 1;
      if (!map_random(ctx_sv48_sv48x4, vpn)) continue;
      start_valid = 1;
      start.walker = WALKER_W'($urandom_range(0, NW - 1));
      start.vpn = vpn;
      start.vmid_idx = VMID_IDX_W'(ctx_vmid[ctx_sv48_sv48x4]);
      start.ctx_idx = CTX_IDX_W'(ctx_sv48_sv48x4);
      @(posedge clk);
      if (!start_ready) begin
        @(posedge clk);
        if (!start_ready) fail("start not accepted in the second cycle after reset");
      end
      walk_active[int'(start.walker)] = 1;
      walks[int'(start.walker)].ctx = ctx_sv48_sv48x4;
      walks[int'(start.walker)].vpn = vpn;
      walks[int'(start.walker)].start_cycle = cycle;
      walks[int'(start.walker)].id = walk_serial++;
      start_version[int'(start.walker)] = table_version;
      free_q[int'(start.walker)].delete();
      start_shadow(int'(start.walker), reset_generation);
      @(negedge clk);
      start_valid = 0;
      wait_idle();
    end
  endtask

  initial begin
    tb_unit_pkg::read_test_args("stress", test_name, seed);
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    rst_n = 0;
    cycle = 0;
    start_valid = 0;
    start = '0;
    walker_need = '1;
    all_requests = every_request();
    if (need_mask(all_requests) != '1) $fatal(1, "the requests do not cover every need class");
    for (int w = 0; w < NW; w++) every_class[w] = 1;
    kill = '0;
    va_probe = '0;
    r_valid = 0;
    r_beat = '0;
    for (int v = 0; v < VMID_ENTRIES; v++) begin
      vs_epoch[v] = 8'($urandom);
      g_epoch[v]  = 8'($urandom);
    end
    for (int c = 0; c < CTX_ENTRIES; c++) ctx_epoch[c] = 8'($urandom);
    if (test_name == "count") window_size = SZ_4K;
    setup_contexts();
    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    case (test_name)
      "count": begin
        read_latency_max = 1;
        test_count();
      end
      "sizes": test_sizes(3);
      "faults": test_faults(3);
      "axi_errors": begin
        read_error_pct = 60;
        test_sizes(2);
      end
      "final_g_error": test_final_g_error();
      "poison": test_poison(300, 3);
      "restart": test_restart();
      "restart_limit": test_restart_limit();
      "done_fence": test_done_fence();
      "gtlb_implicit": test_gtlb_implicit(3);
      "stress": begin
        read_error_pct = 10;
        test_stress(3000, 5, 1);
        $display("walkers busy at once: %0d", max_busy);
        if (max_busy != NW) fail("the stress test never had every walker busy");
      end
      "backpressure": begin
        ar_ready_pct = 25;
        cache_ready_pct = 30;
        fill_ready_pct = 20;
        done_ready_pct = 15;
        read_latency_max = 30;
        cache_latency_max = 12;
        test_stress(1500, 5, 1);
        if (commits_cut == 0) fail("no fence stopped a commit");
      end
      "reset": test_reset();
      "vs_need": test_vs_need(150);
      "vswc_global": test_vswc_global(120);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(negedge clk);
    $display("walks %0d, restarts %0d, no_fill answers %0d, faults page %0d guest %0d access %0d",
             walks_done, restarts, no_fill_answers, faults_seen[0], faults_seen[1], faults_seen[2]);
    $display("fills vswc %0d gtlb %0d gwc %0d l2 %0d", fills_seen[0], fills_seen[1], fills_seen[2],
             fills_seen[3]);
    $display("commits stopped by a fence %0d, no_fill answers after fills %0d", commits_cut,
             no_fill_after_fills);
    if (walks_done == 0) fail("no walk finished");
    tb_unit_pkg::finish_test(errors);
  end

endmodule
