package dkt_gtlb_pkg;
  import dkt_pkg::*;

  localparam int unsigned GTLB_SET_W = $clog2(GTLB_SETS);
  localparam int unsigned GTLB_WAY_W = $clog2(GTLB_WAYS);
  localparam int unsigned PLRU_W = GTLB_WAYS - 1;
  localparam int unsigned NUM_G_SIZES = 4;

  // lookup slots, probe queue and starvation guard
  localparam int unsigned LOOKUP_SLOTS = 4;
  localparam int unsigned PROBE_DEPTH = 4;
  localparam int unsigned PROBE_LOOKAHEAD = 2;
  localparam int unsigned AGE_LIMIT = 8;

  // fills checked against the probe queue
  localparam int unsigned PROBE_QUERIES = 2;
  localparam int unsigned QUERY_GTLB = 0;
  localparam int unsigned QUERY_GWC = 1;

  typedef logic [GTLB_SET_W-1:0] gtlb_set_t;
  typedef logic [GTLB_WAY_W-1:0] gtlb_way_t;
  typedef logic [PLRU_W-1:0] gtlb_plru_t;
  typedef logic [NUM_G_SIZES-1:0] size_mask_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [EPOCH_W-1:0] g_epoch;
    logic [1:0] size;
    logic [GPPN_W-1:0] gppn;
    logic [PPN_W-1:0] ppn;
    g_perm_t perm;
    logic [1:0] pbmt;
  } gtlb_entry_t;

  typedef enum logic [2:0] {
    OP_IDLE = 3'd0,
    OP_PROBE = 3'd1,
    OP_FILL_READ = 3'd2,
    OP_FILL_WRITE = 3'd3,
    OP_LOOKUP = 3'd4,
    OP_SCRUB = 3'd5
  } gtlb_op_e;

  typedef enum logic [1:0] {
    FILL_IDLE  = 2'd0,
    FILL_READ  = 2'd1,
    FILL_CHECK = 2'd2,
    FILL_WRITE = 2'd3
  } fill_state_e;

  // Every helper below selects among four constant shifts, because a shift by a variable amount
  // builds a barrel shifter on each of its many instances.
  localparam int unsigned SHIFT_64K = 4;
  localparam int unsigned SHIFT_2M = 9;
  localparam int unsigned SHIFT_1G = 18;

  function automatic logic [GPPN_W-1:0] g_size_mask(logic [1:0] size);
    unique case (size)
      2'd0: return '1;
      2'd1: return {GPPN_W{1'b1}} << SHIFT_64K;
      2'd2: return {GPPN_W{1'b1}} << SHIFT_2M;
      default: return {GPPN_W{1'b1}} << SHIFT_1G;
    endcase
  endfunction

  // Each size takes the seven page bits right above its own offset, salted by its size code
  // so that the leaves of one region land in four different sets.
  function automatic gtlb_set_t gtlb_set_of(logic [GPPN_W-1:0] gppn, logic [1:0] size);
    gtlb_set_t index;
    unique case (size)
      2'd0: index = gtlb_set_t'(gppn);
      2'd1: index = gtlb_set_t'(gppn >> SHIFT_64K);
      2'd2: index = gtlb_set_t'(gppn >> SHIFT_2M);
      default: index = gtlb_set_t'(gppn >> SHIFT_1G);
    endcase
    return index ^ {size, {(GTLB_SET_W - 2) {1'b0}}};
  endfunction

  function automatic logic g_leaf_contains(logic [GPPN_W-1:0] leaf, logic [1:0] size,
                                           logic [GPPN_W-1:0] page);
    return ((leaf ^ page) & g_size_mask(size)) == '0;
  endfunction

  function automatic logic [PPN_W-1:0] g_leaf_page(logic [PPN_W-1:0] base, logic [1:0] size,
                                                   logic [GPPN_W-1:0] gppn);
    logic [PPN_W-1:0] low;
    low = '0;
    low[GPPN_W-1:0] = ~g_size_mask(size);
    return (base & ~low) | (PPN_W'(gppn) & low);
  endfunction

  function automatic gtlb_way_t plru_victim(gtlb_plru_t bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  // a touched way turns the tree away from itself
  function automatic gtlb_plru_t plru_touch(gtlb_plru_t bits, gtlb_way_t way);
    gtlb_plru_t touched;
    touched = bits;
    touched[0] = !way[1];
    if (way[1]) begin
      touched[2] = !way[0];
    end else begin
      touched[1] = !way[0];
    end
    return touched;
  endfunction

endpackage
