package dkt_wsched_pkg;

  import dkt_pkg::*;

  localparam int unsigned PENDING_W = $clog2(PENDING_DEPTH);
  localparam int unsigned RECORD_W = WALKER_W > PENDING_W ? WALKER_W : PENDING_W;

  // merge key, one walk per key
  typedef struct packed {
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic [VPN_W-1:0] vpn;
  } miss_key_t;

  // record that holds an attached miss slot
  typedef struct packed {
    logic pending;
    logic [RECORD_W-1:0] index;
  } slot_owner_t;

endpackage
