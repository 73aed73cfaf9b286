`include "dkt_assert.svh"

module dkt_l2_front
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lookups from the slices
  input  logic    [NUM_CORES-1:0] req_valid_i,
  output logic    [NUM_CORES-1:0] req_ready_o,
  input  l2_req_t [NUM_CORES-1:0] req_i,

  // accepted lookups
  output logic       [NUM_CORES-1:0] accept_o,
  output l2_accept_t [NUM_CORES-1:0] accept_info_o,

  // bank requests
  output logic       [L2_BANKS-1:0][NUM_CORES-1:0] lookup_valid_o,
  output l2_lookup_t [L2_BANKS-1:0][NUM_CORES-1:0] lookup_o,
  input  logic       [L2_BANKS-1:0][NUM_CORES-1:0] lookup_grant_i,

  // contexts
  input vs_epochs_t  vs_epoch_i,
  input ctx_epochs_t ctx_epoch_i,
  input ctx_select_t kill_i
);

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    l2_lookup_t fresh;
    l2_lookup_t source;
    l2_lookup_t hold_d;
    l2_lookup_t hold_q;
    l2_sizes_t want;
    l2_sizes_t granted;
    l2_sizes_t left_d;
    l2_sizes_t left_q;
    logic hold_valid_q;
    l2_bank_t [NUM_SIZES-1:0] bank_of;

    assign req_ready_o[core] = alive_q && !hold_valid_q;
    assign accept_o[core] = req_valid_i[core] && req_ready_o[core];

    // epochs are read in the handshake cycle
    always_comb begin
      fresh.slot = req_i[core].slot;
      fresh.vpn = req_i[core].vpn;
      fresh.size = SIZE_4K;
      fresh.vmid_idx = req_i[core].vmid_idx;
      fresh.ctx_idx = req_i[core].ctx_idx;
      fresh.epoch.vs_epoch = vs_epoch_i[req_i[core].vmid_idx];
      fresh.epoch.ctx_epoch = ctx_epoch_i[req_i[core].ctx_idx];
      fresh.stale = 1'b0;
    end

    always_comb begin
      accept_info_o[core].slot = fresh.slot;
      accept_info_o[core].vpn = fresh.vpn;
      accept_info_o[core].vmid_idx = fresh.vmid_idx;
      accept_info_o[core].ctx_idx = fresh.ctx_idx;
      accept_info_o[core].sizes = req_i[core].sizes;
      accept_info_o[core].force_walk = req_i[core].force_walk;
      accept_info_o[core].epoch = fresh.epoch;
    end

    // a held lookup blocks the port, so the two sources never compete
    assign source = hold_valid_q ? hold_q : fresh;
    assign want = hold_valid_q ? left_q :
        (accept_o[core] && !req_i[core].force_walk ? req_i[core].sizes : '0);

    for (genvar size = 0; size < NUM_SIZES; size++) begin : g_size
      assign bank_of[size] = l2_place(source.vpn, page_size_e'(size)).bank;
      assign granted[size] = want[size] && lookup_grant_i[bank_of[size]][core];
    end

    // bank requests
    for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_bank
      always_comb begin
        lookup_valid_o[bank][core] = 1'b0;
        lookup_o[bank][core] = source;
        for (int size = 0; size < NUM_SIZES; size++) begin
          if (want[size] && bank_of[size] == l2_bank_t'(bank)) begin
            lookup_valid_o[bank][core] = 1'b1;
            lookup_o[bank][core].size  = page_size_e'(size);
          end
        end
      end
    end

    // sizes that lost arbitration retry from the hold register
    assign left_d = want & ~granted;

    always_comb begin
      hold_d = source;
      hold_d.stale = source.stale || context_hit(kill_i, source.vmid_idx, source.ctx_idx);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q <= 1'b0;
        left_q <= '0;
      end else begin
        hold_valid_q <= left_d != '0;
        left_q <= left_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (left_d != '0) begin
        hold_q <= hold_d;
      end
    end

    `DKT_ASSUME(
        RequestHeld,
        req_valid_i[core] && !req_ready_o[core] |=> req_valid_i[core] && $stable(req_i[core]))
    `DKT_ASSERT(ProbesInOwnBanks,
                want != '0 |->
                bank_of[0] != bank_of[1] && bank_of[0] != bank_of[2] && bank_of[1] != bank_of[2])
    `DKT_ASSERT_KNOWN(ReadyKnown, req_ready_o[core])
  end

  for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_grant_check
    `DKT_ASSERT(GrantRequested, (lookup_grant_i[bank] & ~lookup_valid_o[bank]) == '0)
  end

endmodule
