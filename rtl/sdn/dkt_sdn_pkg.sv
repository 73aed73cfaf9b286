package dkt_sdn_pkg;
  import dkt_pkg::*;

  // fence unit
  localparam int unsigned FENCE_SOURCES = NUM_CORES + 2;
  localparam int unsigned RETRY_SOURCE = NUM_CORES;
  localparam int unsigned TREE_SOURCE = NUM_CORES + 1;
  localparam int unsigned PARK_DEPTH = 4;
  localparam int unsigned WAIT_DEPTH = 8;
  localparam int unsigned RETRY_GAP = 16;
  localparam int unsigned TRACK_DEPTH = 32;
  localparam int unsigned TRACK_SLOT_W = $clog2(TRACK_DEPTH);
  localparam int unsigned APPLY_DEPTH = 4;

  // hfence.gvma carries the guest-physical address shifted right by two
  localparam int unsigned GPA_RS1_SHIFT = 2;
  localparam int unsigned GPA_PAGE_LSB = PAGE_OFFSET_W - GPA_RS1_SHIFT;

  // a core fence, an own broadcast fence (slot is its tag) or a tree apply (slot is its track slot)
  typedef enum logic [1:0] {
    OWNER_LOCAL = 2'd0,
    OWNER_OWN   = 2'd1,
    OWNER_TREE  = 2'd2
  } owner_kind_e;

  typedef struct packed {
    owner_kind_e kind;
    logic [CORE_W-1:0] core;
    logic [REQ_ID_W-1:0] id;
    logic [TRACK_SLOT_W-1:0] slot;
  } fence_owner_t;

  typedef struct packed {
    fence_owner_t owner;
    fence_req_t   fence;
  } fence_entry_t;

  typedef struct packed {
    logic [CORE_W-1:0]   core;
    logic [REQ_ID_W-1:0] id;
  } tag_owner_t;

  typedef struct packed {
    fence_req_t fence;
    logic [TRACK_SLOT_W-1:0] slot;
  } apply_entry_t;

  // the rs1 bits around the page and the fields other than op and rs1 are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [VPN_W-1:0] fence_page(fence_req_t fence);
    logic [VPN_W-1:0] page;
    if (fence.op == OP_HFENCE_GVMA) begin
      page = fence.rs1[GPA_PAGE_LSB+:GPPN_W];
    end else begin
      page = fence.rs1[PAGE_OFFSET_W+:VPN_W];
    end
    return page;
  endfunction

  // the id and the broadcast bit are not part of the command
  function automatic fence_cmd_t decode(fence_req_t fence);
    fence_cmd_t cmd;
    cmd = '0;
    cmd.page = fence_page(fence);
    if (fence.op == OP_HFENCE_GVMA) begin
      cmd.virt = 1'b1;
      cmd.all_vmid = fence.rs2_x0;
      cmd.vmid = fence.rs2[VMID_W-1:0];
      cmd.all_asid = 1'b1;
      cmd.kind = fence.rs1_x0 ? FENCE_VS_G_EPOCH : FENCE_GPA_PROBE;
    end else begin
      // sfence.vma with V clear fences the host's own contexts
      cmd.virt = fence.op == OP_HFENCE_VVMA || fence.virt;
      cmd.vmid = cmd.virt ? fence.vmid : '0;
      cmd.all_asid = fence.rs2_x0;
      cmd.asid = fence.rs2;
      if (!fence.rs1_x0) begin
        cmd.kind = FENCE_VA_PROBE;
      end else if (fence.rs2_x0) begin
        cmd.kind = FENCE_VS_EPOCH;
      end else begin
        cmd.kind = FENCE_CTX_EPOCH;
      end
    end
    return cmd;
  endfunction

  function automatic logic [NUM_CORES-1:0] broadcast_bits(fence_req_t [NUM_CORES-1:0] fences);
    logic [NUM_CORES-1:0] bits;
    for (int core = 0; core < NUM_CORES; core++) begin
      bits[core] = fences[core].broadcast;
    end
    return bits;
  endfunction

  function automatic logic needs_l2_probe(fence_req_t fence);
    return fence.op != OP_HFENCE_GVMA && !fence.rs1_x0;
  endfunction

  function automatic logic needs_g_probe(fence_req_t fence);
    return fence.op == OP_HFENCE_GVMA && !fence.rs1_x0;
  endfunction

  function automatic sdn_flit_t request_flit(fence_req_t fence, logic [INST_W-1:0] origin,
                                             logic [SDN_TAG_W-1:0] fence_tag);
    sdn_flit_t flit;
    flit = '0;
    flit.msg = SDN_MSG_REQUEST;
    flit.origin = origin;
    flit.tag = fence_tag;
    flit.op = fence.op;
    flit.virt = fence.virt;
    flit.rs1_x0 = fence.rs1_x0;
    flit.rs2_x0 = fence.rs2_x0;
    flit.vmid = fence.vmid;
    flit.rs2 = fence.rs2;
    flit.page = fence_page(fence);
    return flit;
  endfunction

  // the page goes back to the rs1 bits that fence_page reads
  function automatic fence_req_t apply_fence(sdn_flit_t flit);
    fence_req_t fence;
    fence = '0;
    fence.op = flit.op;
    fence.rs2 = flit.rs2;
    fence.rs1_x0 = flit.rs1_x0;
    fence.rs2_x0 = flit.rs2_x0;
    fence.virt = flit.virt;
    fence.vmid = flit.vmid;
    if (flit.op == OP_HFENCE_GVMA) begin
      fence.rs1[GPA_PAGE_LSB+:GPPN_W] = flit.page;
    end else begin
      fence.rs1[PAGE_OFFSET_W+:VPN_W] = flit.page;
    end
    return fence;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sdn_flit_t hold_flit(logic [INST_W-1:0] origin, logic level);
    sdn_flit_t flit;
    flit = '0;
    flit.msg = SDN_MSG_HOLD;
    flit.origin = origin;
    flit.hold = level;
    return flit;
  endfunction

endpackage
