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
    l2_lookup_t hold_q;
    logic hold_valid_q;
    l2_bank_t [NUM_SIZES-1:0] fresh_bank;
    logic [L2_BANKS-1:0] fresh_valid;
    page_size_e [L2_BANKS-1:0] fresh_size;
    logic [L2_BANKS-1:0] held_d;
    logic [L2_BANKS-1:0] held_q;
    page_size_e [L2_BANKS-1:0] held_size_q;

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

    // A new lookup is placed from the port and a held one from its own flops, so the bank
    // hash never follows the hold register and its multiplexer.
    for (genvar size = 0; size < NUM_SIZES; size++) begin : g_size
      assign fresh_bank[size] = l2_place(req_i[core].vpn, page_size_e'(size)).bank;
    end

    for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_place
      always_comb begin
        fresh_valid[bank] = 1'b0;
        fresh_size[bank]  = SIZE_4K;
        for (int size = 0; size < NUM_SIZES; size++) begin
          if (req_i[core].sizes[size] && fresh_bank[size] == l2_bank_t'(bank)) begin
            fresh_valid[bank] = 1'b1;
            fresh_size[bank]  = page_size_e'(size);
          end
        end
        fresh_valid[bank] = fresh_valid[bank] && accept_o[core] && !req_i[core].force_walk;
      end
    end

    // bank requests, a held lookup blocks the port so the two sources never compete
    for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_bank
      always_comb begin
        lookup_valid_o[bank][core] = held_q[bank] || fresh_valid[bank];
        lookup_o[bank][core] = hold_valid_q ? hold_q : fresh;
        lookup_o[bank][core].size = hold_valid_q ? held_size_q[bank] : fresh_size[bank];
      end

      assign held_d[bank] = lookup_valid_o[bank][core] && !lookup_grant_i[bank][core];
    end

    // banks that did not grant retry from the hold register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q <= 1'b0;
        held_q <= '0;
      end else begin
        hold_valid_q <= held_d != '0;
        held_q <= held_d;
      end
    end

    // The hold register loads on every handshake, whatever the grants, so the late grants reach
    // no wide enable. It is read only while a bank request is held.
    always_ff @(posedge clk_i) begin
      if (accept_o[core]) begin
        hold_q <= fresh;
        hold_q.stale <= context_hit(kill_i, fresh.vmid_idx, fresh.ctx_idx);
        held_size_q <= fresh_size;
      end else if (hold_valid_q) begin
        hold_q.stale <= hold_q.stale || context_hit(kill_i, hold_q.vmid_idx, hold_q.ctx_idx);
      end
    end

    `DKT_ASSUME(
        RequestHeld,
        req_valid_i[core] && !req_ready_o[core] |=> req_valid_i[core] && $stable(req_i[core]))
    `DKT_ASSERT(ProbesInOwnBanks,
                req_valid_i[core] |->
                fresh_bank[0] != fresh_bank[1] && fresh_bank[0] != fresh_bank[2] &&
                fresh_bank[1] != fresh_bank[2])
    `DKT_ASSERT(HeldOnlyWhenHolding, (held_q != '0) == hold_valid_q)
    `DKT_ASSERT_KNOWN(ReadyKnown, req_ready_o[core])
  end

  for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_grant_check
    `DKT_ASSERT(GrantRequested, (lookup_grant_i[bank] & ~lookup_valid_o[bank]) == '0)
  end

endmodule
