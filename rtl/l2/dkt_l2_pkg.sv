package dkt_l2_pkg;
  import dkt_pkg::*;

  // geometry
  localparam int unsigned L2_SET_W = $clog2(L2_SETS);
  localparam int unsigned L2_WAY_W = $clog2(L2_WAYS);
  localparam int unsigned L2_TAG_W = VPN_W - L2_SET_W;
  localparam int unsigned PLRU_W = L2_WAYS - 1;
  localparam int unsigned HUGE_W = $clog2(L2_HUGE_ENTRIES);
  localparam int unsigned SHIFT_64K = 4;
  localparam int unsigned SHIFT_2M = 9;
  localparam int unsigned SHIFT_1G = 18;
  localparam int unsigned HUGE_PAGE_W = VPN_W - SHIFT_1G;
  localparam int unsigned HASH_IN_W = (VPN_W - SHIFT_2M + 1) / 2 * 2;

  // collector and probes
  localparam int unsigned NUM_SIZES = 3;
  localparam int unsigned NUM_PROBES = NUM_SIZES + 1;
  localparam int unsigned PROBE_1G = NUM_SIZES;
  localparam int unsigned LANE_ENTRIES = NUM_SLOTS / MISS_LANES;
  localparam int unsigned LANE_ENTRY_W = $clog2(LANE_ENTRIES);
  localparam int unsigned PROBE_DEPTH = 8;
  localparam int unsigned PROBE_INDEX_W = $clog2(PROBE_DEPTH);
  localparam int unsigned PROBE_LOOKAHEAD = 3;

  // age guard
  localparam int unsigned AGE_LIMIT = 8;
  localparam int unsigned AGE_W = 4;

  typedef logic [L2_SET_W-1:0] l2_set_t;
  typedef logic [L2_WAY_W-1:0] l2_way_t;
  typedef logic [L2_TAG_W-1:0] l2_tag_t;
  typedef logic [PLRU_W-1:0] l2_plru_t;
  typedef logic [L2_BANK_W-1:0] l2_bank_t;
  typedef logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] vs_epochs_t;
  typedef logic [CTX_ENTRIES-1:0][EPOCH_W-1:0] ctx_epochs_t;

  // contexts named by a kill or a probe
  typedef struct packed {
    logic valid;
    logic [VMID_ENTRIES-1:0] vmid_mask;
    logic [CTX_ENTRIES-1:0] ctx_mask;
  } ctx_select_t;

  typedef enum logic [2:0] {
    BANK_IDLE = 3'd0,
    BANK_LOOKUP = 3'd1,
    BANK_PROBE = 3'd2,
    BANK_FILL_READ = 3'd3,
    BANK_FILL_WRITE = 3'd4,
    BANK_SCRUB = 3'd5
  } bank_op_e;

  typedef enum logic [1:0] {
    FILL_IDLE  = 2'd0,
    FILL_READ  = 2'd1,
    FILL_WAIT  = 2'd2,
    FILL_WRITE = 2'd3
  } fill_state_e;

  // one way of a bank set
  typedef struct packed {
    l2_bank_t bank;
    l2_set_t  set;
    l2_tag_t  tag;
  } l2_place_t;

  typedef struct packed {
    l2_tag_t tag;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    tlb_data_t data;
  } l2_entry_t;

  typedef struct packed {
    logic [HUGE_PAGE_W-1:0] page;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    tlb_data_t data;
  } huge_entry_t;

  // lookup accepted from a slice, epochs read in the handshake cycle
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    l2_sizes_t sizes;
    logic force_walk;
    tlb_epoch_t epoch;
  } l2_accept_t;

  // one size of a lookup, presented to its bank
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [VPN_W-1:0] vpn;
    page_size_e size;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    logic stale;
  } l2_lookup_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [HUGE_PAGE_W-1:0] page;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    logic stale;
  } huge_lookup_t;

  typedef struct packed {
    tlb_data_t  data;
    tlb_epoch_t epoch;
  } l2_hit_t;

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [SLOT_W-1:0] slot;
    page_size_e size;
    logic hit;
    l2_hit_t payload;
  } l2_result_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic hit;
    l2_hit_t payload;
  } huge_result_t;

  // what a miss slot keeps for its walk request
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic force_walk;
  } miss_info_t;

  typedef struct packed {
    l2_fill_t fill;
    logic doomed;
  } l2_fill_op_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [VMID_ENTRIES-1:0] vmid_mask;
    logic [CTX_ENTRIES-1:0] ctx_mask;
    logic with_global;
  } l2_probe_t;

  typedef struct packed {
    logic [PROBE_INDEX_W-1:0] index;
    page_size_e size;
  } l2_probe_ref_t;

  // bank pipeline stages, the valid snapshot is taken in the second
  typedef struct packed {
    l2_set_t set;
    logic [CORE_W-1:0] core;
    l2_lookup_t lookup;
    logic [PROBE_INDEX_W-1:0] probe_index;
  } l2_read_t;

  typedef struct packed {
    l2_set_t set;
    logic [L2_WAYS-1:0] snap;
    logic [CORE_W-1:0] core;
    l2_lookup_t lookup;
    logic [PROBE_INDEX_W-1:0] probe_index;
  } l2_stage_t;

  function automatic l2_place_t l2_place(logic [VPN_W-1:0] vpn, page_size_e size);
    logic [HASH_IN_W-1:0] folded;
    l2_bank_t bank_2m;
    l2_bank_t bank_64k;
    l2_place_t place;
    folded  = HASH_IN_W'(vpn[VPN_W-1:SHIFT_2M]);
    bank_2m = '0;
    for (int chunk = 0; chunk < HASH_IN_W / L2_BANK_W; chunk++) begin
      bank_2m ^= folded[chunk*L2_BANK_W+:L2_BANK_W];
    end
    bank_64k = bank_2m ^ {vpn[SHIFT_64K], 1'b1};
    unique case (size)
      SIZE_4K: begin
        place.bank = vpn[0] ? bank_64k ^ 2'b10 : bank_2m ^ 2'b10;
        place.set  = {vpn[8:5], vpn[3:1]};
        place.tag  = {vpn[VPN_W-1:9], vpn[4], vpn[0]};
      end
      SIZE_64K: begin
        place.bank = bank_64k;
        place.set  = vpn[11:5];
        place.tag  = L2_TAG_W'({vpn[VPN_W-1:12], vpn[4]});
      end
      default: begin
        place.bank = bank_2m;
        place.set  = vpn[15:9];
        place.tag  = L2_TAG_W'(vpn[VPN_W-1:16]);
      end
    endcase
    return place;
  endfunction

  function automatic logic [VPN_W-1:0] l2_page(l2_tag_t tag, l2_set_t set, page_size_e size);
    unique case (size)
      SIZE_4K:  return {tag[L2_TAG_W-1:2], set[6:3], tag[1], set[2:0], tag[0]};
      SIZE_64K: return {tag[VPN_W-12:1], set, tag[0], 4'h0};
      default:  return {tag[VPN_W-17:0], set, 9'h0};
    endcase
  endfunction

  function automatic logic same_page(logic [VPN_W-1:0] first, logic [VPN_W-1:0] second,
                                     page_size_e size);
    return ((first ^ second) & size_mask(size)) == '0;
  endfunction

  function automatic l2_way_t way_of(logic [L2_WAYS-1:0] onehot);
    l2_way_t way;
    way = '0;
    for (int index = 0; index < L2_WAYS; index++) begin
      way |= onehot[index] ? l2_way_t'(index) : '0;
    end
    return way;
  endfunction

  function automatic l2_way_t plru_victim(l2_plru_t bits);
    int unsigned node;
    l2_way_t way;
    node = 0;
    way  = '0;
    for (int level = 0; level < L2_WAY_W; level++) begin
      way  = {way[L2_WAY_W-2:0], bits[node]};
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way;
  endfunction

  function automatic l2_plru_t plru_touch(l2_plru_t bits, l2_way_t way);
    int unsigned node;
    l2_plru_t touched;
    node = 0;
    touched = bits;
    for (int level = 0; level < L2_WAY_W; level++) begin
      touched[node] = !way[L2_WAY_W-1-level];
      node = 2 * node + 1 + int'(way[L2_WAY_W-1-level]);
    end
    return touched;
  endfunction

  // kill or probe that dooms a fill or a lookup of this context, whatever the address
  function automatic logic context_hit(ctx_select_t select, logic [VMID_IDX_W-1:0] vmid_idx,
                                       logic [CTX_IDX_W-1:0] ctx_idx);
    return select.valid && (select.vmid_mask[vmid_idx] || select.ctx_mask[ctx_idx]);
  endfunction

  function automatic logic kill_clears(ctx_select_t kill, logic [VMID_IDX_W-1:0] vmid_idx,
                                       logic [CTX_IDX_W-1:0] ctx_idx, logic global_map);
    return kill.valid && (kill.vmid_mask[vmid_idx] || (!global_map && kill.ctx_mask[ctx_idx]));
  endfunction

  function automatic logic probe_clears(l2_probe_t probe, logic [VMID_IDX_W-1:0] vmid_idx,
                                        logic [CTX_IDX_W-1:0] ctx_idx, logic global_map,
                                        logic [VPN_W-1:0] page, page_size_e vs_size);
    logic context_match;
    context_match = probe.vmid_mask[vmid_idx] || probe.ctx_mask[ctx_idx];
    return (!global_map || probe.with_global) && context_match && same_page(
        probe.vpn, page, vs_size
    );
  endfunction

  function automatic logic epochs_current(
      vs_epochs_t vs_epoch, ctx_epochs_t ctx_epoch, logic [VMID_IDX_W-1:0] vmid_idx,
      logic [CTX_IDX_W-1:0] ctx_idx, logic global_map, tlb_epoch_t epoch);
    return epoch.vs_epoch == vs_epoch[vmid_idx] &&
        (global_map || epoch.ctx_epoch == ctx_epoch[ctx_idx]);
  endfunction

endpackage
