`include "dkt_assert.svh"

module dkt_l1_array
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lookup
  input  logic                  lookup_virt_i,
  input  logic      [VPN_W-1:0] lookup_vpn_i,
  input  logic                  lookup_taken_i,
  output logic                  lookup_hit_o,
  output tlb_data_t             lookup_data_o,

  // refill
  input logic                  fill_valid_i,
  input logic                  fill_virt_i,
  input logic      [VPN_W-1:0] fill_vpn_i,
  input tlb_data_t             fill_data_i,

  // context changes, kills and probes
  input ctx_bind_t [NUM_CUR-1:0] cur_bind_i,
  input logic      [NUM_CUR-1:0] flush_i,
  input logic      [NUM_CUR-1:0] flush_global_i,
  // the g-stage flag of a kill does not concern combined entries
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_kill_t               kill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input va_probe_t               va_probe_i
);

  logic      [L1_ENTRIES-1:0]            valid_d;
  logic      [L1_ENTRIES-1:0]            valid_q;
  logic      [L1_ENTRIES-1:0]            virt_d;
  logic      [L1_ENTRIES-1:0]            virt_q;
  logic      [L1_ENTRIES-1:0]            used_d;
  logic      [L1_ENTRIES-1:0]            used_q;
  logic      [L1_ENTRIES-1:0][VPN_W-1:0] vpn_q;
  tlb_data_t [L1_ENTRIES-1:0]            data_q;

  logic      [L1_ENTRIES-1:0]            hit;
  logic      [L1_ENTRIES-1:0]            side_hit;
  logic      [L1_ENTRIES-1:0]            same_virt;
  logic      [L1_ENTRIES-1:0]            clear;
  logic      [L1_ENTRIES-1:0]            victim;
  logic      [L1_ENTRIES-1:0]            free_grant;
  logic      [L1_ENTRIES-1:0]            cold_grant;
  logic      [L1_ENTRIES-1:0]            used_set;
  logic      [L1_ENTRIES-1:0]            used_next;
  logic      [L1_ENTRIES-1:0]            write_entry;
  logic      [   ENTRY_W-1:0]            unused_free_index;
  logic      [   ENTRY_W-1:0]            unused_cold_index;
  logic                                  free_found;
  logic                                  cold_found;
  logic                                  all_used;
  logic                                  overlap;
  logic                                  write;
  logic      [     VPN_W-1:0]            side_vpn;
  logic      [     VPN_W-1:0]            fill_mask;

  logic      [   NUM_CUR-1:0]            kill_vmid;
  logic      [   NUM_CUR-1:0]            kill_ctx;
  logic      [   NUM_CUR-1:0]            probe_global;
  logic      [   NUM_CUR-1:0]            probe_ctx;

  // kill and probe reduced to the two current contexts
  for (genvar cur = 0; cur < NUM_CUR; cur++) begin : g_cur
    assign kill_vmid[cur] = kill_i.valid && kill_i.vmid_mask[cur_bind_i[cur].vmid_idx];
    assign kill_ctx[cur] = kill_i.valid && kill_i.ctx_mask[cur_bind_i[cur].ctx_idx];
    assign probe_global[cur] = va_probe_i.valid && va_probe_i.with_global
                            && va_probe_i.vmid_mask[cur_bind_i[cur].vmid_idx];
    assign probe_ctx[cur] = va_probe_i.valid && va_probe_i.ctx_mask[cur_bind_i[cur].ctx_idx];
  end

  // the side compare port serves probes first, refills otherwise
  assign side_vpn  = va_probe_i.valid ? va_probe_i.vpn : fill_vpn_i;
  assign fill_mask = size_mask(fill_data_i.size);

  for (genvar entry = 0; entry < L1_ENTRIES; entry++) begin : g_entry
    logic [VPN_W-1:0] entry_mask;
    logic [VPN_W-1:0] side_mask;
    logic             global_map;
    logic             virt;

    assign entry_mask = size_mask(data_q[entry].size);
    assign side_mask = va_probe_i.valid ? entry_mask & size_mask(
        data_q[entry].vs_size
    ) : entry_mask & fill_mask;
    assign global_map = data_q[entry].global_map;
    assign virt = virt_q[entry];

    assign hit[entry] = valid_q[entry] && virt == lookup_virt_i
                     && ((vpn_q[entry] ^ lookup_vpn_i) & entry_mask) == '0;
    assign side_hit[entry] = ((vpn_q[entry] ^ side_vpn) & side_mask) == '0;
    assign same_virt[entry] = valid_q[entry] && virt == fill_virt_i;

    assign clear[entry] = kill_vmid[virt]
                       || (!global_map && kill_ctx[virt])
                       || (side_hit[entry] && (global_map ? probe_global[virt] : probe_ctx[virt]))
                       || (global_map ? flush_global_i[virt] : flush_i[virt]);
  end

  // lookup result
  dkt_any_match #(
    .WIDTH(L1_ENTRIES)
  ) u_hit_any (
    .in_i (hit),
    .any_o(lookup_hit_o)
  );

  dkt_l1_onehot_mux #(
    .data_t(tlb_data_t),
    .COUNT (L1_ENTRIES)
  ) u_hit_mux (
    .select_i(hit),
    .data_i  (data_q),
    .data_o  (lookup_data_o)
  );

  // refill
  dkt_any_match #(
    .WIDTH(L1_ENTRIES)
  ) u_overlap (
    .in_i (same_virt & side_hit),
    .any_o(overlap)
  );

  // a probe takes the compare port, so a refill in that cycle is dropped
  assign write = fill_valid_i && !va_probe_i.valid && !overlap;

  // victim is an invalid entry, else one not recently used
  dkt_find_first #(
    .WIDTH(L1_ENTRIES)
  ) u_free (
    .req_i  (~valid_q),
    .grant_o(free_grant),
    .index_o(unused_free_index),
    .found_o(free_found)
  );

  dkt_find_first #(
    .WIDTH(L1_ENTRIES)
  ) u_cold (
    .req_i  (~used_q),
    .grant_o(cold_grant),
    .index_o(unused_cold_index),
    .found_o(cold_found)
  );

  assign victim = free_found ? free_grant : cold_grant;
  assign write_entry = write ? victim : '0;

  // not-recently-used bits restart when every entry has been used
  assign used_set = (lookup_taken_i ? hit : '0) | write_entry;
  assign used_next = used_q | used_set;

  dkt_all_done #(
    .WIDTH(L1_ENTRIES)
  ) u_all_used (
    .in_i  (used_next),
    .done_o(all_used)
  );

  assign used_d  = all_used ? used_set : used_next;

  // a refill wins over a kill of its victim, it never belongs to the killed context
  assign valid_d = write_entry | (valid_q & ~clear);
  assign virt_d  = (write_entry & {L1_ENTRIES{fill_virt_i}}) | (~write_entry & virt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      virt_q  <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= valid_d;
      virt_q  <= virt_d;
      used_q  <= used_d;
    end
  end

  for (genvar entry = 0; entry < L1_ENTRIES; entry++) begin : g_store
    always_ff @(posedge clk_i) begin
      if (write_entry[entry]) begin
        vpn_q[entry]  <= fill_vpn_i & fill_mask;
        data_q[entry] <= fill_data_i;
      end
    end
  end

  `DKT_ASSERT(HitOneHot, lookup_taken_i |-> $onehot0(hit))
  `DKT_ASSERT_ONEHOT0(VictimOneHot, write_entry)
  `DKT_ASSERT(UsedNeverFull, !(&used_q))
  `DKT_ASSERT(VictimFound, write |-> free_found || cold_found)
  `DKT_ASSERT(FillNoOverlap, write |-> !overlap)
  `DKT_ASSERT(HitKnown, lookup_taken_i |-> !$isunknown(lookup_hit_o))
  `DKT_ASSERT(HitDataKnown, lookup_taken_i && lookup_hit_o |-> !$isunknown(lookup_data_o))
  `DKT_ASSERT_KNOWN(ValidKnown, valid_q)
  `DKT_ASSERT(FillKnown, fill_valid_i |-> !$isunknown({fill_virt_i, fill_vpn_i, fill_data_i}))

endmodule
