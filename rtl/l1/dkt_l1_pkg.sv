package dkt_l1_pkg;
  import dkt_pkg::*;

  localparam int unsigned ENTRY_W = $clog2(L1_ENTRIES);

  // response sources in arbiter order
  localparam int unsigned RESP_SOURCES = L1_SLOTS + 2;
  localparam int unsigned SOURCE_PIPE = 0;
  localparam int unsigned SOURCE_SLOT = 1;
  localparam int unsigned SOURCE_FENCE = L1_SLOTS + 1;

  // Largest vs leaf that a translation mode allows. A bare vs stage takes the widest span, as the
  // walker poison does.
  typedef enum logic {
    SPAN_512G = 1'b0,
    SPAN_1G   = 1'b1
  } leaf_span_e;

  // page number bits just above each span
  localparam int unsigned REGION_W = PAGES_IN_512G_W - PAGES_IN_1G_W;
  localparam int unsigned REGION_1G_LSB = PAGES_IN_1G_W;
  localparam int unsigned REGION_512G_LSB = PAGES_IN_512G_W;

  // translate request as held in the slice pipeline
  typedef struct packed {
    logic [REQ_ID_W-1:0] id;
    logic [XLEN-1:0] rs1;
    access_e access;
    logic priv_s;
    logic virt;
    logic hlvx;
    logic sum;
    logic mxr;
    logic vmxr;
    atp_t satp;
    atp_t hgatp;
  } l1_req_t;

  // what a miss slot keeps of its request, vmxr is already qualified by virt
  typedef struct packed {
    logic [REQ_ID_W-1:0] id;
    access_e access;
    logic priv_s;
    logic sum;
    logic mxr;
    logic vmxr;
    logic hlvx;
    logic vs_active;
    logic g_active;
    leaf_span_e span;
    logic [PAGE_OFFSET_W-1:0] offset;
    logic [VPN_W-1:0] vpn;
    ctx_bind_t binding;
  } req_attr_t;

  typedef enum logic [1:0] {
    PIPE_MISS = 2'd0,
    PIPE_HIT = 2'd1,
    PIPE_DIRECT = 2'd2
  } pipe_kind_e;

  // second pipeline stage
  typedef struct packed {
    pipe_kind_e kind;
    resp_status_e direct_status;
    req_attr_t attr;
    logic [XLEN-1:0] rs1;
    tlb_data_t data;
  } pipe_stage_t;

  typedef struct packed {
    req_attr_t attr;
    logic force_walk;
  } alloc_req_t;

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_SEND   = 3'd1,
    SLOT_WAIT   = 3'd2,
    SLOT_FOLLOW = 3'd3,
    SLOT_RESULT = 3'd4,
    SLOT_READY  = 3'd5,
    SLOT_FILL   = 3'd6
  } slot_state_e;

  typedef enum logic [1:0] {
    RESOLVE_IDLE = 2'd0,
    RESOLVE_REQ  = 2'd1,
    RESOLVE_WAIT = 2'd2
  } resolve_state_e;

  // refill on its way into the array
  typedef struct packed {
    logic killed;
    logic [VPN_W-1:0] vpn;
    ctx_bind_t binding;
    tlb_data_t data;
    tlb_epoch_t epoch;
  } fill_stage_t;

  // translation decode of one request
  typedef struct packed {
    logic vs_active;
    logic g_active;
    logic identity;
    logic fault;
    resp_status_e fault_status;
    leaf_span_e span;
    logic [VPN_W-1:0] vpn;
    ctx_key_t key;
  } req_decode_t;

  // functions take whole structs and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic mode_active(logic [MODE_W-1:0] mode);
    return mode == MODE_SV39 || mode == MODE_SV48;
  endfunction

  function automatic req_decode_t decode_request(l1_req_t req);
    req_decode_t decode;
    logic [XLEN-1:0] rs1;
    logic canonical;
    logic gpa_in_range;

    rs1 = req.rs1;
    decode = '0;
    decode.vs_active = mode_active(req.satp.mode);
    decode.g_active = req.virt && mode_active(req.hgatp.mode);
    decode.identity = !decode.vs_active && !decode.g_active;
    decode.span = decode.vs_active && req.satp.mode == MODE_SV39 ? SPAN_1G : SPAN_512G;

    // address checks
    canonical = req.satp.mode == MODE_SV39
              ? (&rs1[XLEN-1:SV39_VA_W-1] || !(|rs1[XLEN-1:SV39_VA_W-1]))
              : (&rs1[XLEN-1:SV48_VA_W-1] || !(|rs1[XLEN-1:SV48_VA_W-1]));
    gpa_in_range = req.hgatp.mode == MODE_SV39 ? !(|rs1[XLEN-1:SV39X4_GPA_W])
                                              : !(|rs1[XLEN-1:GPA_W]);

    if (decode.identity) begin
      decode.fault = |rs1[XLEN-1:PA_W];
      decode.fault_status = RESP_ACCESS_FAULT;
    end else if (decode.vs_active) begin
      decode.fault = !canonical;
      decode.fault_status = RESP_PAGE_FAULT;
    end else begin
      decode.fault = !gpa_in_range;
      decode.fault_status = RESP_GUEST_PAGE_FAULT;
    end

    // a high-half virtual address keeps its sign bits 49:48 in the page, as the page of a va
    // fence does, so that probes and walker poison find it
    decode.vpn = rs1[GPA_W-1:PAGE_OFFSET_W];

    // normalized context key
    decode.key.virt = req.virt;
    if (decode.vs_active) begin
      decode.key.vs_atp = req.satp;
    end
    if (req.virt) begin
      decode.key.g_atp.id = ASID_W'(req.hgatp.id[VMID_W-1:0]);
      if (decode.g_active) begin
        decode.key.g_atp.mode = req.hgatp.mode;
        decode.key.g_atp.ppn  = req.hgatp.ppn;
      end
    end
    return decode;
  endfunction

  // The sign bits above the region are left out of the compare. A non-canonical fence address
  // then marks more slots than it must, never fewer.
  function automatic logic [REGION_W-1:0] leaf_region(logic [VPN_W-1:0] vpn, leaf_span_e span);
    return span == SPAN_1G ? vpn[REGION_1G_LSB+:REGION_W] : vpn[REGION_512G_LSB+:REGION_W];
  endfunction

  // An address fence reaches a miss only within the largest leaf of its mode. The VMID term is
  // needed for global leaves, which a fence with an ASID leaves alone.
  function automatic logic probe_reaches(va_probe_t probe, req_attr_t attr);
    return probe.valid
        && (probe.ctx_mask[attr.binding.ctx_idx]
         || (probe.with_global && probe.vmid_mask[attr.binding.vmid_idx]))
        && leaf_region(probe.vpn, attr.span) == leaf_region(attr.vpn, attr.span);
  endfunction

  function automatic logic kill_reaches(ctx_kill_t kill, ctx_bind_t binding);
    return kill.valid && (kill.vmid_mask[binding.vmid_idx] || kill.ctx_mask[binding.ctx_idx]);
  endfunction

  // response for a translation that was looked up or walked
  function automatic core_resp_t translation_response(
      req_attr_t attr, dkt_pte_pkg::access_check_t check, tlb_data_t data, logic fault_implicit,
      logic [PA_W-1:0] fault_gpa, logic [PPN_W-1:0] gppn);
    core_resp_t resp;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    logic [VPN_W-1:0] page_low;

    resp = '0;
    resp.id = attr.id;
    resp.status = check.status;
    resp.cause = check.cause;
    vs_perm = attr.vs_active ? data.vs_perm : '1;
    g_perm = attr.g_active ? data.g_perm : '1;

    if (check.status == RESP_OK) begin
      page_low = attr.vpn & ~size_mask(data.size);
      resp.ppn = data.ppn | PPN_W'(page_low);
      resp.size = data.size;
      resp.perm.r = vs_perm.r && g_perm.r;
      resp.perm.w = vs_perm.w && g_perm.w;
      resp.perm.x = vs_perm.x && g_perm.x;
      resp.perm.u = vs_perm.u;
      resp.pbmt = data.pbmt;
    end else if (check.status == RESP_GUEST_PAGE_FAULT) begin
      resp.gpa = fault_implicit ? XLEN'(fault_gpa) : XLEN'({gppn, attr.offset});
      resp.implicit_access = fault_implicit;
    end
    return resp;
  endfunction

  // identity answers and address faults, no lookup
  function automatic core_resp_t direct_response(req_attr_t attr, resp_status_e status,
                                                 logic [XLEN-1:0] rs1);
    core_resp_t resp;

    resp = '0;
    resp.id = attr.id;
    resp.status = status;
    resp.cause = dkt_pte_pkg::cause_for(status, attr.access);
    if (status == RESP_OK) begin
      resp.ppn  = rs1[PA_W-1:PAGE_OFFSET_W];
      resp.size = SIZE_4K;
      resp.perm = '1;
    end else if (status == RESP_GUEST_PAGE_FAULT) begin
      resp.gpa = rs1;
    end
    return resp;
  endfunction

  function automatic dkt_pte_pkg::access_check_t check_attr(req_attr_t attr, walk_result_t result);
    return dkt_pte_pkg::check_access(
        result.fault_point,
        result.fault_class,
        result.data.vs_perm,
        result.data.g_perm,
        attr.vs_active,
        attr.g_active,
        attr.access,
        attr.priv_s,
        attr.sum,
        attr.mxr,
        attr.vmxr,
        attr.hlvx
    );
  endfunction

  function automatic vs_need_t attr_need(req_attr_t attr);
    return dkt_pte_pkg::vs_need(attr.access, attr.priv_s, attr.sum, attr.mxr || attr.vmxr,
                                attr.hlvx);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
