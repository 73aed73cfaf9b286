package dkt_walk_pkg;
  import dkt_pkg::*;
  import dkt_pte_pkg::*;

  // one record per translated vs table or final gpa: 4 vs tables and the final page of sv48
  localparam int unsigned LOG_DEPTH = 5;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned LOG_INDEX_W = $clog2(LOG_DEPTH);

  // 8-byte word address of a pte
  localparam int unsigned WORD_W = PA_W - 3;
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned ROOT_INDEX_W = 11;

  localparam logic [7:0] AXI_LEN_SINGLE = 8'd0;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [2:0] AXI_PROT_PTE = 3'b001;
  localparam logic [3:0] AXI_CACHE_PTE = 4'b0011;

  typedef enum logic [1:0] {
    STAGE_BARE = 2'd0,
    STAGE_SV39 = 2'd1,
    STAGE_SV48 = 2'd2
  } stage_mode_e;

  // what the walker's next pipeline event means
  typedef enum logic [2:0] {
    STEP_BEGIN = 3'd0,
    STEP_VSWC = 3'd1,
    STEP_GTLB = 3'd2,
    STEP_G_READ = 3'd3,
    STEP_VS_READ = 3'd4
  } step_e;

  typedef enum logic [1:0] {
    NEXT_VSWC = 2'd0,
    NEXT_GTLB = 2'd1,
    NEXT_READ = 2'd2,
    NEXT_DONE = 2'd3
  } next_e;

  // fixed for the walk, written at start
  typedef struct packed {
    stage_mode_e vs_mode;
    stage_mode_e g_mode;
    logic [PPN_W-1:0] vs_root;
    logic [PPN_W-1:0] g_root;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } walker_key_t;

  // walk progress, written back by the step pipeline
  typedef struct packed {
    step_e step;
    logic final_g;
    logic [1:0] vs_level;
    logic [1:0] g_level;
    logic g_descended;
    logic leaf_seen;
    logic [WORD_W-1:0] read_word;
    logic [PPN_W-1:0] gpa_ppn;
    logic [PPN_W-1:0] host_ppn;
    page_size_e size;
    page_size_e vs_size;
    vs_perm_t vs_perm;
    logic [1:0] vs_pbmt;
    logic global_map;
    page_size_e g_size;
    g_perm_t g_perm;
    logic [1:0] g_pbmt;
    fault_point_e fault_point;
    fault_class_e fault_class;
    logic fault_implicit;
    logic [LOG_COUNT_W-1:0] log_count;
    tlb_epoch_t epoch;
    logic [EPOCH_W-1:0] g_epoch;
  } walker_state_t;

  // last answer to the walker: a pte beat, or a page number from a walk cache
  typedef struct packed {
    logic bus_error;
    logic leaf_hit;
    logic table_hit;
    logic [1:0] level;
    page_size_e size;
    g_perm_t perm;
    logic [1:0] pbmt;
    logic global_map;
    logic [PTE_W-1:0] data;
  } walker_resp_t;

  typedef struct packed {
    logic vs_table;
    logic [1:0] vs_level;
    logic g_leaf;
    logic g_table;
    logic [1:0] g_level;
    logic [PPN_W-1:0] g_table_ppn;
    logic [GPPN_W-1:0] gppn;
    logic [PPN_W-1:0] host_ppn;
    page_size_e g_size;
    g_perm_t g_perm;
    logic [1:0] g_pbmt;
    logic global_map;
  } fill_record_t;

  // functions take whole structs and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic stage_mode_e stage_mode(logic [3:0] mode);
    unique case (mode)
      MODE_SV39: return STAGE_SV39;
      MODE_SV48: return STAGE_SV48;
      default:   return STAGE_BARE;
    endcase
  endfunction

  function automatic logic [1:0] root_level(stage_mode_e mode);
    return mode == STAGE_SV48 ? 2'd3 : 2'd2;
  endfunction

  function automatic logic [INDEX_W-1:0] vs_index(logic [VPN_W-1:0] vpn, logic [1:0] level);
    return INDEX_W'(vpn >> (INDEX_W * level));
  endfunction

  // the x4 root table takes two more index bits
  function automatic logic [ROOT_INDEX_W-1:0] g_index(logic [PPN_W-1:0] gpa_ppn, logic [1:0] level,
                                                      logic root);
    logic [ROOT_INDEX_W-1:0] index;
    index = ROOT_INDEX_W'(gpa_ppn >> (INDEX_W * level));
    if (!root) begin
      index[ROOT_INDEX_W-1:INDEX_W] = '0;
    end
    return index;
  endfunction

  // root tables are 16 KiB aligned, so the two extra index bits land in ppn[1:0]
  function automatic logic [WORD_W-1:0] pte_word(logic [PPN_W-1:0] table_ppn,
                                                 logic [ROOT_INDEX_W-1:0] index);
    return {table_ppn, {INDEX_W{1'b0}}} | WORD_W'(index);
  endfunction

  function automatic logic [WORD_W-1:0] vs_word(logic [PPN_W-1:0] table_ppn, logic [VPN_W-1:0] vpn,
                                                logic [1:0] level);
    return pte_word(table_ppn, ROOT_INDEX_W'(vs_index(vpn, level)));
  endfunction

  // page-number bits below the span of a table at a level
  function automatic logic [VPN_W-1:0] table_span_mask(logic [1:0] level);
    unique case (level)
      2'd0: return {{(VPN_W - 9) {1'b1}}, 9'h0};
      2'd1: return {{(VPN_W - 18) {1'b1}}, 18'h0};
      2'd2: return {{(VPN_W - 27) {1'b1}}, 27'h0};
      default: return {{(VPN_W - 36) {1'b1}}, 36'h0};
    endcase
  endfunction

  // a walk at its root, before its first step, as the fence match sees it
  function automatic walker_state_t begin_state(walker_key_t key);
    walker_state_t state;
    state = '0;
    state.step = STEP_BEGIN;
    state.vs_level = root_level(key.vs_mode);
    state.g_level = root_level(key.g_mode);
    state.vs_size = SIZE_512G;
    state.vs_perm = '1;
    state.g_size = SIZE_512G;
    state.g_perm = '1;
    state.fault_point = FAULT_AT_NONE;
    state.fault_class = FAULT_PAGE;
    return state;
  endfunction

  // size of the region an address probe must match before the vs leaf is known
  function automatic page_size_e probe_size(walker_key_t key, walker_state_t state);
    if (key.vs_mode == STAGE_BARE) begin
      return SIZE_512G;
    end
    if (state.leaf_seen) begin
      return state.vs_size;
    end
    return state.vs_level == 2'd0 ? SIZE_64K : level_size(state.vs_level);
  endfunction

  function automatic tlb_data_t walk_data(walker_state_t state);
    tlb_data_t data;
    data.ppn = page_base(state.host_ppn, state.size);
    data.size = state.size;
    data.vs_size = state.vs_size;
    data.vs_perm = state.vs_perm;
    data.g_perm = state.g_perm;
    data.pbmt = combine_pbmt(state.vs_pbmt, state.g_pbmt);
    data.global_map = state.global_map;
    return data;
  endfunction

  function automatic walk_result_t walk_result(walker_key_t key, walker_state_t state,
                                               logic poisoned);
    walk_result_t result;
    result.data = walk_data(state);
    result.fault_point = state.fault_point;
    result.fault_class = state.fault_class;
    result.fault_implicit = state.fault_implicit;
    if (state.fault_implicit) begin
      result.fault_gpa = {state.gpa_ppn, vs_index(key.vpn, state.vs_level), 3'b000};
    end else begin
      result.fault_gpa = {state.gpa_ppn, {PAGE_OFFSET_W{1'b0}}};
    end
    result.gppn = state.gpa_ppn;
    result.epoch = state.epoch;
    result.no_fill = poisoned;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
