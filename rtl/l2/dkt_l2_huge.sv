`include "dkt_assert.svh"

module dkt_l2_huge
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lookups, searched the cycle after their handshake
  input  logic         [NUM_CORES-1:0] accept_i,
  input  l2_accept_t   [NUM_CORES-1:0] accept_info_i,
  output logic         [NUM_CORES-1:0] result_valid_o,
  output huge_result_t [NUM_CORES-1:0] result_o,

  // 1g fills
  input logic        fill_valid_i,
  input l2_fill_op_t fill_i,

  // contexts
  input vs_epochs_t  vs_epoch_i,
  input ctx_epochs_t ctx_epoch_i,
  input ctx_select_t kill_i,
  input va_probe_t   va_probe_i
);

  l2_probe_t probe;

  huge_entry_t [L2_HUGE_ENTRIES-1:0] entry_q;
  logic [L2_HUGE_ENTRIES-1:0] valid_q;
  logic [L2_HUGE_ENTRIES-1:0] used_q;
  logic [L2_HUGE_ENTRIES-1:0] hit_marks;
  logic [L2_HUGE_ENTRIES-1:0] kill_clear;
  logic [L2_HUGE_ENTRIES-1:0] probe_clear;
  logic [L2_HUGE_ENTRIES-1:0] same_key;
  logic [L2_HUGE_ENTRIES-1:0] clear_other;
  logic [L2_HUGE_ENTRIES-1:0] write_mark;
  logic [L2_HUGE_ENTRIES-1:0] used_next;
  logic [HUGE_W-1:0] same_index;
  logic [HUGE_W-1:0] free_index;
  logic [HUGE_W-1:0] cold_index;
  logic [HUGE_W-1:0] victim;
  logic same_any;
  logic [L2_HUGE_ENTRIES-1:0] unused_same_grant;
  logic [L2_HUGE_ENTRIES-1:0] unused_free_grant;
  logic [L2_HUGE_ENTRIES-1:0] unused_cold_grant;
  logic free_any;
  logic cold_any;
  logic write_commit;
  huge_entry_t fill_entry;

  // search, one row per slice
  logic [NUM_CORES-1:0] look_valid_q;
  huge_lookup_t [NUM_CORES-1:0] look_q;
  logic [NUM_CORES-1:0][L2_HUGE_ENTRIES-1:0] match;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_search
    logic stale;
    huge_result_t result_d;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        look_valid_q[core]   <= 1'b0;
        result_valid_o[core] <= 1'b0;
      end else begin
        look_valid_q[core]   <= accept_i[core] && !accept_info_i[core].force_walk;
        result_valid_o[core] <= look_valid_q[core];
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept_i[core]) begin
        look_q[core].slot <= accept_info_i[core].slot;
        look_q[core].page <= accept_info_i[core].vpn[VPN_W-1:SHIFT_1G];
        look_q[core].vmid_idx <= accept_info_i[core].vmid_idx;
        look_q[core].ctx_idx <= accept_info_i[core].ctx_idx;
        look_q[core].epoch <= accept_info_i[core].epoch;
        look_q[core].stale <= context_hit(
            kill_i, accept_info_i[core].vmid_idx, accept_info_i[core].ctx_idx
        );
      end
      if (look_valid_q[core]) begin
        result_o[core] <= result_d;
      end
    end

    for (genvar index = 0; index < L2_HUGE_ENTRIES; index++) begin : g_entry
      logic global_map;

      assign global_map = entry_q[index].data.global_map;
      assign match[core][index] = valid_q[index] &&
          entry_q[index].page == look_q[core].page &&
          entry_q[index].vmid_idx == look_q[core].vmid_idx &&
          (global_map || entry_q[index].ctx_idx == look_q[core].ctx_idx) &&
          entry_q[index].epoch.vs_epoch == look_q[core].epoch.vs_epoch &&
          (global_map || entry_q[index].epoch.ctx_epoch == look_q[core].epoch.ctx_epoch);
    end

    assign stale = look_q[core].stale || context_hit(
        kill_i, look_q[core].vmid_idx, look_q[core].ctx_idx
    );

    always_comb begin
      result_d.slot = look_q[core].slot;
      result_d.hit = match[core] != '0 && !stale;
      result_d.payload.epoch = look_q[core].epoch;
      result_d.payload.data = '0;
      for (int index = 0; index < L2_HUGE_ENTRIES; index++) begin
        result_d.payload.data |= match[core][index] ? entry_q[index].data : '0;
      end
    end

    `DKT_ASSERT(OneHitPerKey, look_valid_q[core] |-> $onehot0(match[core]))
    `DKT_ASSERT_KNOWN(ResultValidKnown, result_valid_o[core])
    `DKT_ASSERT(ResultKnown, result_valid_o[core] |-> !$isunknown(result_o[core]))
  end

  // fences
  assign probe.vpn = va_probe_i.vpn;
  assign probe.vmid_mask = va_probe_i.vmid_mask;
  assign probe.ctx_mask = va_probe_i.ctx_mask;
  assign probe.with_global = va_probe_i.with_global;

  for (genvar index = 0; index < L2_HUGE_ENTRIES; index++) begin : g_fence
    logic global_map;

    assign global_map = entry_q[index].data.global_map;
    assign kill_clear[index] = kill_clears(
        kill_i, entry_q[index].vmid_idx, entry_q[index].ctx_idx, global_map
    );
    assign probe_clear[index] = va_probe_i.valid && probe_clears(
        probe,
        entry_q[index].vmid_idx,
        entry_q[index].ctx_idx,
        global_map,
        {entry_q[index].page, SHIFT_1G'(0)},
        entry_q[index].data.vs_size
    );
    assign same_key[index] = valid_q[index] && entry_q[index].page == fill_entry.page &&
        entry_q[index].vmid_idx == fill_entry.vmid_idx &&
        (global_map || fill_entry.data.global_map || entry_q[index].ctx_idx == fill_entry.ctx_idx);
  end

  // victim order is the entry of the same key, an invalid one, then one not used lately
  assign fill_entry.page = fill_i.fill.vpn[VPN_W-1:SHIFT_1G];
  assign fill_entry.vmid_idx = fill_i.fill.vmid_idx;
  assign fill_entry.ctx_idx = fill_i.fill.ctx_idx;
  assign fill_entry.epoch = fill_i.fill.epoch;
  assign fill_entry.data = fill_i.fill.data;

  dkt_find_first #(
    .WIDTH(L2_HUGE_ENTRIES)
  ) u_same (
    .req_i  (same_key),
    .grant_o(unused_same_grant),
    .index_o(same_index),
    .found_o(same_any)
  );

  dkt_find_first #(
    .WIDTH(L2_HUGE_ENTRIES)
  ) u_free (
    .req_i  (~valid_q),
    .grant_o(unused_free_grant),
    .index_o(free_index),
    .found_o(free_any)
  );

  dkt_find_first #(
    .WIDTH(L2_HUGE_ENTRIES)
  ) u_cold (
    .req_i  (~used_q),
    .grant_o(unused_cold_grant),
    .index_o(cold_index),
    .found_o(cold_any)
  );

  assign victim = same_any ? same_index : free_any ? free_index : cold_any ? cold_index : '0;

  // doomed already covers a kill or probe in the fill cycle itself
  assign write_commit = fill_valid_i && !fill_i.doomed;
  assign write_mark = write_commit ? L2_HUGE_ENTRIES'(1'b1) << victim : '0;
  assign clear_other = write_commit ? same_key & ~write_mark : '0;

  always_comb begin
    hit_marks = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      hit_marks |= look_valid_q[core] ? match[core] : '0;
    end
  end

  // used bits restart once every entry has been used
  assign used_next = used_q | hit_marks | write_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= (valid_q & ~kill_clear & ~probe_clear & ~clear_other) | write_mark;
      used_q  <= used_next == '1 ? hit_marks | write_mark : used_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_commit) begin
      entry_q[victim] <= fill_entry;
    end
  end

  for (genvar index = 0; index < L2_HUGE_ENTRIES; index++) begin : g_live
    `DKT_ASSERT(EntriesLive,
                valid_q[index] |-> epochs_current(
                    vs_epoch_i,
                    ctx_epoch_i,
                    entry_q[index].vmid_idx,
                    entry_q[index].ctx_idx,
                    entry_q[index].data.global_map,
                    entry_q[index].epoch
                ))
  end

  `DKT_ASSERT(FillIsHuge, fill_valid_i |-> fill_i.fill.data.size == SIZE_1G)
  `DKT_ASSERT_KNOWN(FillKnown, fill_valid_i)

endmodule
