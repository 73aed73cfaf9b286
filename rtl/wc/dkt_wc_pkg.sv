package dkt_wc_pkg;
  import dkt_pkg::*;

  localparam int unsigned WC_LEVELS = 4;
  localparam int unsigned LEVEL_BITS = 9;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    tlb_epoch_t epoch;
    logic [1:0] level;
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] table_ppn;
    logic global_map;
  } vswc_entry_t;

  typedef struct packed {
    logic [VMID_IDX_W-1:0] vmid_idx;
    logic [EPOCH_W-1:0] g_epoch;
    logic [1:0] level;
    logic [GPPN_W-1:0] gppn;
    logic [PPN_W-1:0] table_ppn;
  } gwc_entry_t;

  typedef struct packed {
    logic hit;
    logic [1:0] level;
    logic [PPN_W-1:0] table_ppn;
  } gwc_result_t;

  // page numbers that a walk cache entry of this level stands for
  function automatic logic [VPN_W-1:0] level_mask(logic [1:0] level);
    unique case (level)
      2'd0: return {VPN_W{1'b1}} << LEVEL_BITS;
      2'd1: return {VPN_W{1'b1}} << (2 * LEVEL_BITS);
      2'd2: return {VPN_W{1'b1}} << (3 * LEVEL_BITS);
      default: return {VPN_W{1'b1}} << (4 * LEVEL_BITS);
    endcase
  endfunction

endpackage
