class tb_log;
  static int errors = 0;
  static int shown_limit = 40;

  static function void error(string message);
    errors++;
    if (errors <= shown_limit) $display("ERROR: [%0t] %s", $time, message);
    else if (errors == shown_limit + 1) $display("ERROR: further errors not shown");
  endfunction

  static function void info(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  static function void measure(string name, string value);
    $display("MEASURE %s %s", name, value);
  endfunction
endclass

// xorshift64*, seeded from +seed so that every run is repeatable
class tb_random;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function int below(int limit);
    if (limit <= 0) return 0;
    return int'(next() % longint'(limit));
  endfunction

  function bit percent(int value);
    return below(100) < value;
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction
endclass

class tb_item;
  core_req_t req;
  string name;
  int core;
  longint accept_cycle;
  longint valid_cycle;
  longint stall_mark;
  longint port_stall_mark;
  longint port_stalls;
  int version_low;
  bit late_reported;
  bit has_intent;
  resp_status_e intent;
  bit answered;
  core_resp_t resp;
  longint answer_cycle;
  longint not_before;
  int fence_id;
  int seen_version;
  bit quick;

  function new(core_req_t request, string label);
    req = request;
    name = label;
    core = -1;
    accept_cycle = -1;
    valid_cycle = -1;
    stall_mark = 0;
    port_stall_mark = 0;
    port_stalls = 0;
    version_low = 0;
    late_reported = 1'b0;
    has_intent = 1'b0;
    intent = RESP_OK;
    answered = 1'b0;
    resp = '0;
    answer_cycle = -1;
    not_before = -1;
    fence_id = -1;
    seen_version = -1;
    quick = 1'b0;
  endfunction

  function void expect_status(resp_status_e status);
    has_intent = 1'b1;
    intent = status;
  endfunction
endclass

function automatic request_bits_t pack_request(core_req_t req);
  request_bits_t bits = '0;
  bits[63:0] = req.rs1;
  bits[127:64] = req.satp;
  bits[191:128] = req.hgatp;
  bits[193:192] = req.op;
  bits[195:194] = req.access;
  bits[211:196] = req.rs2;
  bits[212] = req.rs1_x0;
  bits[213] = req.rs2_x0;
  bits[214] = req.priv_s;
  bits[215] = req.virt;
  bits[216] = req.hlvx;
  bits[217] = req.sum;
  bits[218] = req.mxr;
  bits[219] = req.vmxr;
  bits[220] = req.broadcast;
  return bits;
endfunction

function automatic core_req_t unpack_request(request_bits_t bits);
  core_req_t req = '0;
  req.rs1 = bits[63:0];
  req.satp = bits[127:64];
  req.hgatp = bits[191:128];
  req.op = req_op_e'(bits[193:192]);
  req.access = access_e'(bits[195:194]);
  req.rs2 = bits[211:196];
  req.rs1_x0 = bits[212];
  req.rs2_x0 = bits[213];
  req.priv_s = bits[214];
  req.virt = bits[215];
  req.hlvx = bits[216];
  req.sum = bits[217];
  req.mxr = bits[218];
  req.vmxr = bits[219];
  req.broadcast = bits[220];
  return req;
endfunction

function automatic response_bits_t pack_response(core_resp_t resp);
  response_bits_t bits = '0;
  bits[63:0] = 64'(resp.ppn);
  bits[127:64] = resp.gpa;
  bits[129:128] = resp.status;
  bits[134:130] = resp.cause;
  bits[137:135] = resp.size;
  bits[141:138] = resp.perm;
  bits[143:142] = resp.pbmt;
  bits[144] = resp.implicit_access;
  return bits;
endfunction

function automatic core_resp_t unpack_response(response_bits_t bits, logic [REQ_ID_W-1:0] id);
  core_resp_t resp = '0;
  resp.id = id;
  resp.ppn = bits[PPN_W-1:0];
  resp.gpa = bits[127:64];
  resp.status = resp_status_e'(bits[129:128]);
  resp.cause = bits[134:130];
  resp.size = page_size_e'(bits[137:135]);
  resp.perm = bits[141:138];
  resp.pbmt = bits[143:142];
  resp.implicit_access = bits[144];
  return resp;
endfunction

// identity requests, and those that fail the address checks
function automatic bit answered_without_lookup(core_req_t req);
  logic [MODE_W-1:0] vs_mode = req.satp.mode;
  logic [MODE_W-1:0] g_mode = req.virt ? req.hgatp.mode : MODE_BARE;
  if (req.op != OP_TRANSLATE) return 1'b0;
  if (vs_mode == MODE_SV39) return req.rs1[63:38] != '0 && req.rs1[63:38] != '1;
  if (vs_mode == MODE_SV48) return req.rs1[63:47] != '0 && req.rs1[63:47] != '1;
  if (g_mode == MODE_SV39) return req.rs1[63:41] != '0;
  if (g_mode == MODE_SV48) return req.rs1[63:50] != '0;
  return 1'b1;
endfunction

// expected response at one table version, and the references of a cold walk
function automatic core_resp_t model_response(core_req_t req, int version, output int refs);
  response_bits_t bits;
  core_resp_t resp = '0;
  dkt_dpi_translate(pack_request(req), version, bits);
  resp.id = req.id;
  resp.ppn = bits[PPN_W-1:0];
  resp.gpa = bits[127:64];
  resp.status = resp_status_e'(bits[129:128]);
  resp.cause = bits[134:130];
  resp.size = page_size_e'(bits[137:135]);
  resp.perm = bits[141:138];
  resp.pbmt = bits[143:142];
  resp.implicit_access = bits[144];
  refs = int'(bits[159:152]);
  return resp;
endfunction

function automatic string describe_request(core_req_t req);
  return $sformatf(
      "op %s rs1 %h access %s priv_s %0d virt %0d hlvx %0d sum %0d mxr %0d vmxr %0d satp %h hgatp %h",
      req.op.name(),
      req.rs1,
      req.access.name(),
      req.priv_s,
      req.virt,
      req.hlvx,
      req.sum,
      req.mxr,
      req.vmxr,
      req.satp,
      req.hgatp
  );
endfunction

function automatic string describe_response(core_resp_t resp);
  return $sformatf(
      "id %0d %s cause %0d ppn %h size %s perm %b pbmt %0d gpa %h implicit %0d",
      resp.id,
      resp.status.name(),
      resp.cause,
      resp.ppn,
      resp.size.name(),
      resp.perm,
      resp.pbmt,
      resp.gpa,
      resp.implicit_access
  );
endfunction

// Whether a fence covers the translation that a response carries, judged at the ports. The G bit
// is not shown there, so an ASID fence covers a translation only when the caller knows that no
// leaf is global. A VS leaf is never smaller than the combined page, so the fenced page is
// compared over the combined page, and a larger VS leaf is left out.
function automatic bit covers_response(core_req_t fence, core_req_t req, core_resp_t resp,
                                       bit no_globals);
  bit guest_fence;
  int shift;
  logic [XLEN-1:0] page_mask;
  if (req.op != OP_TRANSLATE || resp.status != RESP_OK) return 1'b0;

  // identity answers are never cached
  if (req.satp.mode == MODE_BARE && (!req.virt || req.hgatp.mode == MODE_BARE)) return 1'b0;

  // every guest translation of the vmid, whatever the address
  if (fence.op == OP_HFENCE_GVMA)
    return req.virt && (fence.rs2_x0 || req.hgatp.id[VMID_W-1:0] == fence.rs2[VMID_W-1:0]);

  guest_fence = fence.op == OP_HFENCE_VVMA || fence.virt;
  if (req.virt != guest_fence || req.satp.mode == MODE_BARE) return 1'b0;
  if (guest_fence && req.hgatp.id[VMID_W-1:0] != fence.hgatp.id[VMID_W-1:0]) return 1'b0;
  if (!fence.rs2_x0 && (!no_globals || req.satp.id != fence.rs2)) return 1'b0;
  if (fence.rs1_x0) return 1'b1;

  // fenced page rs1[49:12]
  case (resp.size)
    SIZE_64K:  shift = 16;
    SIZE_2M:   shift = 21;
    SIZE_1G:   shift = 30;
    SIZE_512G: shift = 39;
    default:   shift = 12;
  endcase
  page_mask = ((XLEN'(1) << 50) - 1) & ~((XLEN'(1) << shift) - 1);
  return ((fence.rs1 ^ req.rs1) & page_mask) == '0;
endfunction

// counts from the monitors bound to unit ports
class tb_probe;
  static longint l2_lookups[NUM_CORES];
  static longint forced_walks[NUM_CORES];
  static longint blocked_fences = 0;
  static longint vs_steps[VMID_ENTRIES];
  static longint g_steps[VMID_ENTRIES];
  static longint vs_wraps[VMID_ENTRIES];
  static longint g_wraps[VMID_ENTRIES];
  static longint context_steps[CTX_ENTRIES];
  static longint context_wraps[CTX_ENTRIES];
  static longint odd_steps = 0;
  static longint sweeps = 0;
  static longint sweep_max = 0;
  static longint context_notes[CTX_ENTRIES];
  static longint last_note_cycle[CTX_ENTRIES];
  static longint note_ring[CTX_ENTRIES][16];
  static int last_note_ctx = -1;
  static longint urgent_cycles = 0;

  static function void l2_lookup(int core, logic force_walk);
    l2_lookups[core]++;
    if (force_walk) forced_walks[core]++;
  endfunction

  // lookups with their slot and page, queued only while a test drains them
  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    logic force_walk;
  } l2_request_t;

  static bit keep_requests = 1'b0;
  static l2_request_t requests[$];

  static function void l2_request(int core, logic [SLOT_W-1:0] slot, logic [VPN_W-1:0] vpn,
                                  logic force_walk);
    l2_request_t request;
    if (!keep_requests) return;
    request.core = CORE_W'(core);
    request.slot = slot;
    request.vpn = vpn;
    request.force_walk = force_walk;
    requests.push_back(request);
  endfunction

  static function void sweep(longint cycles);
    sweeps++;
    if (cycles > sweep_max) sweep_max = cycles;
  endfunction

  static function void context_note(int ctx_idx, longint cycle);
    note_ring[ctx_idx][4'(context_notes[ctx_idx])] = cycle;
    context_notes[ctx_idx]++;
    last_note_cycle[ctx_idx] = cycle;
    last_note_ctx = ctx_idx;
  endfunction

  static function bit note_in(int ctx_idx, longint cycle);
    foreach (note_ring[ctx_idx][i]) if (note_ring[ctx_idx][i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  static function void scrub_sample(logic scrub_urgent);
    if (scrub_urgent) urgent_cycles++;
  endfunction

  static function void fence_blocked();
    blocked_fences++;
  endfunction

  // an epoch moves by one, and passes from 255 to 0 on a wrap
  static function void epoch_step(int vmid_idx, bit g_stage, logic [EPOCH_W-1:0] from,
                                  logic [EPOCH_W-1:0] to);
    if (to != EPOCH_W'(from + 1)) odd_steps++;
    if (g_stage) begin
      g_steps[vmid_idx]++;
      if (to < from) g_wraps[vmid_idx]++;
    end else begin
      vs_steps[vmid_idx]++;
      if (to < from) vs_wraps[vmid_idx]++;
    end
  endfunction

  static function void context_step(int ctx_idx, logic [EPOCH_W-1:0] from, logic [EPOCH_W-1:0] to);
    if (to != EPOCH_W'(from + 1)) odd_steps++;
    context_steps[ctx_idx]++;
    if (to < from) context_wraps[ctx_idx]++;
  endfunction

  static function longint total_lookups();
    longint sum = 0;
    foreach (l2_lookups[c]) sum += l2_lookups[c];
    return sum;
  endfunction
endclass

// lookups on the L1 to L2 request interface, stamped for the forced-lookup check of every test
class tb_forced;
  typedef struct packed {
    longint cycle;
    logic [CORE_W-1:0] core;
    l2_req_t request;
  } lookup_t;

  // advanced after every edge by tb_forced_monitor, so every sampler of one edge reads one value
  static longint cycle = 0;
  static lookup_t lookups[$];

  static function void lookup(int core, l2_req_t request);
    lookup_t entry;
    entry.cycle = cycle;
    entry.core = CORE_W'(core);
    entry.request = request;
    lookups.push_back(entry);
  endfunction
endclass

// one request of a core port as the forced-lookup check follows it
class tb_forced_track;
  core_req_t req;
  bit fence;
  bit looks_up;
  longint accept;
  longint valid;
  bit fenced;
  longint mark;
  int forced;
  int worst;
  longint lives[$];
  string history;

  function new(core_req_t request, longint cycle, bit fence_near, longint fence_mark);
    req = request;
    fence = request.op != OP_TRANSLATE;
    looks_up = !fence && !answered_without_lookup(request);
    accept = cycle;
    valid = -1;
    fenced = fence_near;
    mark = fence_mark;
    forced = 0;
    worst = 0;
    history = "";
  endfunction

  function logic [VPN_W-1:0] page();
    return VPN_W'(req.rs1 >> 12);
  endfunction

  // a lookup handshaken after this request and before its response was valid
  function bit owns(longint cycle, logic [VPN_W-1:0] vpn);
    return looks_up && accept < cycle && (valid < 0 || valid > cycle) && page() == vpn;
  endfunction

  function void charge(longint cycle, logic [SLOT_W-1:0] slot, longint life);
    int same = 1;
    foreach (lives[i]) if (lives[i] == life) same++;
    lives.push_back(life);
    forced++;
    if (same > worst) worst = same;
    history = {history, $sformatf(" %0d (slot %0d)", cycle, slot)};
  endfunction
endclass
