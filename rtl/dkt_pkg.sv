package dkt_pkg;

  // DKT_SMALL selects the reduced sizes that are laid out on one machine
`ifdef DKT_SMALL
  localparam bit REDUCED = 1'b1;
`else
  localparam bit REDUCED = 1'b0;
`endif

  // cluster and request
  localparam int unsigned NUM_CORES = REDUCED ? 4 : 8;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned REQ_ID_W = 4;
  localparam int unsigned NUM_REQ_IDS = 1 << REQ_ID_W;
  localparam int unsigned XLEN = 64;

  // address widths
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PA_W = 56;
  localparam int unsigned PPN_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned GPA_W = 50;
  localparam int unsigned GPPN_W = GPA_W - PAGE_OFFSET_W;
  localparam int unsigned VPN_W = GPPN_W;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VMID_W = 14;
  localparam int unsigned PTE_W = 64;

  // address widths that the modes check, GPA_W is the sv48x4 one
  localparam int unsigned SV39_VA_W = 39;
  localparam int unsigned SV48_VA_W = 48;
  localparam int unsigned SV39X4_GPA_W = 41;

  // 4k page number bits inside each larger page
  localparam int unsigned PAGES_IN_64K_W = 4;
  localparam int unsigned PAGES_IN_2M_W = 9;
  localparam int unsigned PAGES_IN_1G_W = 18;
  localparam int unsigned PAGES_IN_512G_W = 27;

  // fields of the port and table formats
  localparam int unsigned MODE_W = 4;
  localparam int unsigned EXC_W = 5;
  localparam int unsigned PBMT_W = 2;
  localparam int unsigned LEVEL_W = 2;

  // arrays
  localparam int unsigned L1_ENTRIES = REDUCED ? 4 : 64;
  localparam int unsigned L1_SLOTS = REDUCED ? 2 : 8;
  localparam int unsigned SLOT_W = $clog2(L1_SLOTS);
  localparam int unsigned NUM_SLOTS = NUM_CORES * L1_SLOTS;
  localparam int unsigned L2_BANKS = 4;
  localparam int unsigned L2_BANK_W = $clog2(L2_BANKS);
  localparam int unsigned L2_SETS = 128;
  localparam int unsigned L2_WAYS = REDUCED ? 4 : 8;
  localparam int unsigned L2_HUGE_ENTRIES = REDUCED ? 4 : 32;
  localparam int unsigned MISS_LANES = REDUCED ? 2 : 4;
  localparam int unsigned NUM_WALKERS = REDUCED ? 2 : 16;
  localparam int unsigned WALKER_W = $clog2(NUM_WALKERS);
  localparam int unsigned PENDING_DEPTH = REDUCED ? 4 : 16;
  localparam int unsigned VSWC_ENTRIES = REDUCED ? 4 : 64;
  localparam int unsigned GTLB_SETS = 128;
  localparam int unsigned GTLB_WAYS = 4;
  localparam int unsigned GWC_ENTRIES = REDUCED ? 4 : 32;

  // contexts and epochs
  localparam int unsigned VMID_ENTRIES = REDUCED ? 16 : 64;
  localparam int unsigned VMID_IDX_W = $clog2(VMID_ENTRIES);
  localparam int unsigned CTX_ENTRIES = REDUCED ? 32 : 128;
  localparam int unsigned CTX_IDX_W = $clog2(CTX_ENTRIES);
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned SCRUB_LATENCY = 4;
  localparam int unsigned NUM_CUR = 2;
  localparam int unsigned NUM_CUR_REFS = NUM_CUR * NUM_CORES;

  // copies of the kill and the address probe, one per group of consumers
  localparam int unsigned SLICES_PER_KILL = 4;
  localparam int unsigned L1_KILL_COPIES = (NUM_CORES + SLICES_PER_KILL - 1) / SLICES_PER_KILL;
  localparam int unsigned KILL_TO_L2 = L1_KILL_COPIES;
  localparam int unsigned KILL_TO_WALK = L1_KILL_COPIES + 1;
  localparam int unsigned KILL_TO_CACHES = L1_KILL_COPIES + 2;
  localparam int unsigned KILL_COPIES = L1_KILL_COPIES + 3;

  // shootdown tree
  localparam int unsigned MAX_INSTANCES = 8;
  localparam int unsigned INST_W = $clog2(MAX_INSTANCES);
  localparam int unsigned FLIT_W = 96;
  localparam int unsigned NUM_CHILDREN = 2;
  localparam int unsigned SDN_CLASSES = 2;
  localparam int unsigned SDN_CREDITS = 4;
  localparam int unsigned RESTART_LIMIT = 2;
  localparam int unsigned DRAIN_DEPTH = 16;

  // axi
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = WALKER_W;

  // exception codes
  localparam logic [EXC_W-1:0] EXC_INST_ACCESS = 5'd1;
  localparam logic [EXC_W-1:0] EXC_LOAD_ACCESS = 5'd5;
  localparam logic [EXC_W-1:0] EXC_STORE_ACCESS = 5'd7;
  localparam logic [EXC_W-1:0] EXC_INST_PAGE = 5'd12;
  localparam logic [EXC_W-1:0] EXC_LOAD_PAGE = 5'd13;
  localparam logic [EXC_W-1:0] EXC_STORE_PAGE = 5'd15;
  localparam logic [EXC_W-1:0] EXC_INST_GUEST_PAGE = 5'd20;
  localparam logic [EXC_W-1:0] EXC_LOAD_GUEST_PAGE = 5'd21;
  localparam logic [EXC_W-1:0] EXC_STORE_GUEST_PAGE = 5'd23;

  // satp and hgatp mode field
  localparam logic [MODE_W-1:0] MODE_BARE = 4'd0;
  localparam logic [MODE_W-1:0] MODE_SV39 = 4'd8;
  localparam logic [MODE_W-1:0] MODE_SV48 = 4'd9;

  typedef enum logic [1:0] {
    OP_TRANSLATE   = 2'd0,
    OP_SFENCE_VMA  = 2'd1,
    OP_HFENCE_VVMA = 2'd2,
    OP_HFENCE_GVMA = 2'd3
  } req_op_e;

  typedef enum logic [1:0] {
    ACC_LOAD  = 2'd0,
    ACC_STORE = 2'd1,
    ACC_EXEC  = 2'd2
  } access_e;

  typedef enum logic [2:0] {
    SIZE_4K   = 3'd0,
    SIZE_64K  = 3'd1,
    SIZE_2M   = 3'd2,
    SIZE_1G   = 3'd3,
    SIZE_512G = 3'd4
  } page_size_e;

  typedef enum logic [1:0] {
    RESP_OK = 2'd0,
    RESP_PAGE_FAULT = 2'd1,
    RESP_GUEST_PAGE_FAULT = 2'd2,
    RESP_ACCESS_FAULT = 2'd3
  } resp_status_e;

  // where a walk stopped, in walk order
  typedef enum logic [1:0] {
    FAULT_AT_NONE = 2'd0,
    FAULT_AT_VS = 2'd1,
    FAULT_AT_FINAL_G = 2'd2,
    FAULT_AT_VS_PERM = 2'd3
  } fault_point_e;

  typedef enum logic [1:0] {
    FAULT_PAGE = 2'd0,
    FAULT_GUEST_PAGE = 2'd1,
    FAULT_ACCESS = 2'd2
  } fault_class_e;

  // satp, vsatp and hgatp share one layout, the vmid sits in id[VMID_W-1:0]
  typedef struct packed {
    logic [MODE_W-1:0] mode;
    logic [ASID_W-1:0] id;
    logic [PPN_W-1:0]  ppn;
  } atp_t;

  typedef struct packed {
    req_op_e op;
    logic [REQ_ID_W-1:0] id;
    logic [XLEN-1:0] rs1;
    logic [ASID_W-1:0] rs2;
    logic rs1_x0;
    logic rs2_x0;
    logic broadcast;
    access_e access;
    logic priv_s;
    logic virt;
    logic hlvx;
    logic sum;
    logic mxr;
    logic vmxr;
    atp_t satp;
    atp_t hgatp;
  } core_req_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
  } perm_t;

  typedef struct packed {
    logic [REQ_ID_W-1:0] id;
    resp_status_e status;
    logic [EXC_W-1:0] cause;
    logic [PPN_W-1:0] ppn;
    page_size_e size;
    perm_t perm;
    logic [PBMT_W-1:0] pbmt;
    logic [XLEN-1:0] gpa;
    logic implicit_access;
  } core_resp_t;

  // leaf permissions kept per stage
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } vs_perm_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic d;
  } g_perm_t;

  // combined translation, payload of every L1, L2 and 1G entry
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    page_size_e size;
    page_size_e vs_size;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    logic [PBMT_W-1:0] pbmt;
    logic global_map;
  } tlb_data_t;

  // context key as the slice normalizes it, with zero g fields when virt is low and zero asid
  // and ppn when the vs stage is bare
  typedef struct packed {
    logic virt;
    atp_t vs_atp;
    atp_t g_atp;
  } ctx_key_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0]  ctx_idx;
  } ctx_bind_t;

  typedef struct packed {
    logic valid;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } ctx_ref_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] vs_epoch;
    logic [EPOCH_W-1:0] ctx_epoch;
  } tlb_epoch_t;

  // size-present bits of the native L2 sizes, in the order 4k, 64k, 2m
  typedef logic [2:0] l2_sizes_t;

  // g-tlb size-present bits, in the order 4k, 64k, 2m, 1g
  typedef logic [3:0] g_sizes_t;

  typedef struct packed {
    logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] vs_epoch;
    logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] g_epoch;
    logic [CTX_ENTRIES-1:0][EPOCH_W-1:0] ctx_epoch;
    l2_sizes_t [VMID_ENTRIES-1:0] vmid_sizes;
    l2_sizes_t [CTX_ENTRIES-1:0] ctx_sizes;
    g_sizes_t [VMID_ENTRIES-1:0] g_sizes;
  } ctx_state_t;

  // l1 slice to l2
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    l2_sizes_t sizes;
    logic force_walk;
    // set when a fence made the slot's last result stale, read by the restart hold only
    logic relookup;
  } l2_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    tlb_data_t data;
    tlb_epoch_t epoch;
  } l2_resp_t;

  // l2 miss to the walk scheduler
  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic force_walk;
  } miss_req_t;

  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } walk_start_t;

  typedef struct packed {
    tlb_data_t data;
    fault_point_e fault_point;
    fault_class_e fault_class;
    logic fault_implicit;
    logic [PA_W-1:0] fault_gpa;
    logic [PPN_W-1:0] gppn;
    tlb_epoch_t epoch;
    logic no_fill;
  } walk_result_t;

  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    walk_result_t result;
  } walk_done_t;

  typedef struct packed {
    logic valid;
    logic [NUM_CORES-1:0][L1_SLOTS-1:0] slots;
    walk_result_t result;
  } walk_bcast_t;

  // combined fill into the l2 banks or the 1g array
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    tlb_data_t data;
  } l2_fill_t;

  // fill issued to an sram array, sets size-present and used bits
  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic global_map;
    page_size_e size;
    tlb_epoch_t epoch;
  } l2_fill_note_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    page_size_e size;
    logic [EPOCH_W-1:0] g_epoch;
  } g_fill_note_t;

  // split bit, set on the context or, for a global entry, on the vmid
  typedef struct packed {
    logic vs_split;
    logic g_split;
    logic global_map;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } split_note_t;

  // One bit per class of vs permission check, by the user rule (user, supervisor, supervisor
  // with sum) and the right (read, read or execute, execute, write). A walk that serves merged
  // misses carries the union of their classes.
  localparam int unsigned VS_USER_CLASSES = 3;
  localparam int unsigned VS_RIGHT_CLASSES = 4;
  localparam int unsigned VS_NEED_W = VS_USER_CLASSES * VS_RIGHT_CLASSES;

  // the bit of a class is user * VS_RIGHT_CLASSES + right
  localparam int unsigned VS_USER_U = 0;
  localparam int unsigned VS_USER_S = 1;
  localparam int unsigned VS_USER_S_SUM = 2;
  localparam int unsigned VS_RIGHT_READ = 0;
  localparam int unsigned VS_RIGHT_READ_EXEC = 1;
  localparam int unsigned VS_RIGHT_EXEC = 2;
  localparam int unsigned VS_RIGHT_WRITE = 3;

  typedef logic [VS_NEED_W-1:0] vs_need_t;

  // vs walk cache
  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic [VPN_W-1:0] vpn;
  } vswc_req_t;

  // level is the vs level whose table is given, 0 for the leaf table
  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic hit;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0] table_ppn;
    logic global_map;
  } vswc_resp_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    logic [VPN_W-1:0] vpn;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0] table_ppn;
    logic global_map;
  } vswc_fill_t;

  // g-stage tlb and g walk cache, one request looks up both
  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [GPPN_W-1:0] gppn;
  } gtlb_req_t;

  typedef struct packed {
    logic [WALKER_W-1:0] walker;
    logic leaf_hit;
    logic [PPN_W-1:0] ppn;
    page_size_e size;
    g_perm_t perm;
    logic [PBMT_W-1:0] pbmt;
    logic table_hit;
    logic [LEVEL_W-1:0] table_level;
    logic [PPN_W-1:0] table_ppn;
  } gtlb_resp_t;

  // leaf fill, ppn is the base of the g leaf
  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [EPOCH_W-1:0] g_epoch;
    logic [GPPN_W-1:0] gppn;
    page_size_e size;
    logic [PPN_W-1:0] ppn;
    g_perm_t perm;
    logic [PBMT_W-1:0] pbmt;
  } gtlb_fill_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [EPOCH_W-1:0] g_epoch;
    logic [GPPN_W-1:0] gppn;
    logic [LEVEL_W-1:0] level;
    logic [PPN_W-1:0] table_ppn;
  } gwc_fill_t;

  // fence from a slice to the fence unit
  typedef struct packed {
    req_op_e op;
    logic [REQ_ID_W-1:0] id;
    logic [XLEN-1:0] rs1;
    logic [ASID_W-1:0] rs2;
    logic rs1_x0;
    logic rs2_x0;
    logic broadcast;
    logic virt;
    logic [VMID_W-1:0] vmid;
  } fence_req_t;

  // decoded fence presented to the context tables
  typedef enum logic [2:0] {
    FENCE_VS_EPOCH   = 3'd0,
    FENCE_VS_G_EPOCH = 3'd1,
    FENCE_CTX_EPOCH  = 3'd2,
    FENCE_VA_PROBE   = 3'd3,
    FENCE_GPA_PROBE  = 3'd4
  } fence_kind_e;

  typedef struct packed {
    fence_kind_e kind;
    logic virt;
    logic all_vmid;
    logic [VMID_W-1:0] vmid;
    logic all_asid;
    logic [ASID_W-1:0] asid;
    logic [VPN_W-1:0] page;
  } fence_cmd_t;

  // kill of whole contexts, valid for one cycle, applied at its closing edge
  typedef struct packed {
    logic valid;
    logic g_stage;
    logic [VMID_ENTRIES-1:0] vmid_mask;
    logic [CTX_ENTRIES-1:0] ctx_mask;
  } ctx_kill_t;

  // address probe, valid for one cycle, applied at its closing edge
  typedef struct packed {
    logic valid;
    logic [VPN_W-1:0] vpn;
    logic [VMID_ENTRIES-1:0] vmid_mask;
    logic [CTX_ENTRIES-1:0] ctx_mask;
    logic with_global;
  } va_probe_t;

  typedef struct packed {
    logic valid;
    logic [GPPN_W-1:0] gppn;
    logic [VMID_ENTRIES-1:0] vmid_mask;
  } gpa_probe_t;

  // axi4 read master, ar and r only
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [2:0] prot;
    logic [3:0] cache;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // shootdown tree flit
  localparam int unsigned SDN_TAG_W = 4;
  localparam int unsigned SDN_TAGS = 1 << SDN_TAG_W;
  localparam int unsigned SDN_CLASS_REQUEST = 0;
  localparam int unsigned SDN_CLASS_RESPONSE = 1;

  typedef enum logic [2:0] {
    SDN_MSG_REQUEST = 3'd0,
    SDN_MSG_APPLY = 3'd1,
    SDN_MSG_ACK = 3'd2,
    SDN_MSG_DONE = 3'd3,
    SDN_MSG_HOLD = 3'd4
  } sdn_msg_e;

  localparam int unsigned SDN_MSG_W = $bits(sdn_msg_e);
  localparam int unsigned SDN_OP_W = $bits(req_op_e);

  // message, origin, tag, op, virt and the two x0 flags, vmid, rs2, page and hold
  localparam int unsigned SDN_USED_W = SDN_MSG_W + INST_W + SDN_TAG_W + SDN_OP_W + 3 + VMID_W
                                     + ASID_W + GPPN_W + 1;

  typedef struct packed {
    sdn_msg_e msg;
    logic [INST_W-1:0] origin;
    logic [SDN_TAG_W-1:0] tag;
    req_op_e op;
    logic virt;
    logic rs1_x0;
    logic rs2_x0;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] rs2;
    logic [GPPN_W-1:0] page;
    logic hold;
    logic [FLIT_W-SDN_USED_W-1:0] reserved;
  } sdn_flit_t;

  typedef struct packed {
    logic [INST_W-1:0] instance_id;
    logic root;
    logic [NUM_CHILDREN-1:0] child_present;
  } strap_t;

  function automatic logic is_request_class(sdn_msg_e msg);
    return msg == SDN_MSG_REQUEST || msg == SDN_MSG_APPLY;
  endfunction

  // page number mask for a size, applied to a 4k page number
  function automatic logic [VPN_W-1:0] size_mask(page_size_e size);
    unique case (size)
      SIZE_4K:  return '1;
      SIZE_64K: return {{(VPN_W - PAGES_IN_64K_W) {1'b1}}, {PAGES_IN_64K_W{1'b0}}};
      SIZE_2M:  return {{(VPN_W - PAGES_IN_2M_W) {1'b1}}, {PAGES_IN_2M_W{1'b0}}};
      SIZE_1G:  return {{(VPN_W - PAGES_IN_1G_W) {1'b1}}, {PAGES_IN_1G_W{1'b0}}};
      default:  return {{(VPN_W - PAGES_IN_512G_W) {1'b1}}, {PAGES_IN_512G_W{1'b0}}};
    endcase
  endfunction

endpackage
