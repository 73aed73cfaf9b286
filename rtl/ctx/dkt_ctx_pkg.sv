package dkt_ctx_pkg;
  import dkt_pkg::*;

  localparam int unsigned NUM_REFS = NUM_CUR_REFS + NUM_SLOTS + PENDING_DEPTH + NUM_WALKERS;

  // binds of the last cycles, pinned until the slice reference shows them
  localparam int unsigned BIND_HOLD = 3;

  // a guest with a bare vs stage gets an entry of its own, so it never shares global entries
  typedef struct packed {
    logic virt;
    logic vs_bare;
    logic [MODE_W-1:0] g_mode;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0] g_ppn;
  } vmid_key_t;

  typedef struct packed {
    logic virt;
    logic [VMID_W-1:0] vmid;
    logic [MODE_W-1:0] vs_mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0] vs_ppn;
  } ctx_raw_key_t;

  typedef struct packed {
    ctx_raw_key_t key;
    logic [VMID_IDX_W-1:0] vmid_idx;
  } ctx_entry_t;

  typedef struct packed {
    logic valid;
    logic [VMID_IDX_W-1:0] idx;
    vmid_key_t key;
  } vmid_write_t;

  typedef struct packed {
    logic valid;
    logic [CTX_IDX_W-1:0] idx;
    ctx_entry_t entry;
  } ctx_write_t;

  // operation held in the second fence stage
  typedef enum logic [2:0] {
    CTX_OP_VS = 3'd0,
    CTX_OP_VS_G = 3'd1,
    CTX_OP_CTX = 3'd2,
    CTX_OP_VA = 3'd3,
    CTX_OP_GPA = 3'd4,
    CTX_OP_EVICT_VMID = 3'd5,
    CTX_OP_EVICT_CTX = 3'd6
  } ctx_op_e;

  typedef struct packed {
    logic valid;
    logic vmid;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } evict_req_t;

  typedef enum logic [2:0] {
    RES_IDLE = 3'd0,
    RES_LOOKUP = 3'd1,
    RES_VMID_EVICT = 3'd2,
    RES_VMID_WAIT = 3'd3,
    RES_CTX = 3'd4,
    RES_CTX_EVICT = 3'd5,
    RES_CTX_WAIT = 3'd6
  } resolve_state_e;

  // The slice zeroes the hgatp id bits above the vmid, so they are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vmid_key_t vmid_key_of(logic virt, atp_t vs_atp, atp_t g_atp);
    vmid_key_t result;
    result.virt    = virt;
    result.vs_bare = virt && vs_atp.mode == MODE_BARE;
    result.g_mode = g_atp.mode;
    result.vmid   = g_atp.id[VMID_W-1:0];
    result.g_ppn  = g_atp.ppn;
    return result;
  endfunction

  function automatic ctx_raw_key_t ctx_raw_key_of(logic virt, atp_t vs_atp, atp_t g_atp);
    ctx_raw_key_t result;
    result.virt = virt;
    result.vmid = g_atp.id[VMID_W-1:0];
    result.vs_mode = vs_atp.mode;
    result.asid = vs_atp.id;
    result.vs_ppn = vs_atp.ppn;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ctx_key_t ctx_key_of(ctx_raw_key_t raw, logic [MODE_W-1:0] g_mode,
                                          logic [PPN_W-1:0] g_ppn);
    ctx_key_t result;
    result.virt = raw.virt;
    result.vs_atp.mode = raw.vs_mode;
    result.vs_atp.id = raw.asid;
    result.vs_atp.ppn = raw.vs_ppn;
    result.g_atp.mode = g_mode;
    result.g_atp.id = ASID_W'(raw.vmid);
    result.g_atp.ppn = g_ppn;
    return result;
  endfunction

endpackage
