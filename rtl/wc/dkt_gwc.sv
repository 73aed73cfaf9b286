`include "dkt_assert.svh"

module dkt_gwc
  import dkt_pkg::*;
  import dkt_wc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // search from the g-tlb compare stage
  input  logic [VMID_IDX_W-1:0] search_vmid_i,
  input  logic [    GPPN_W-1:0] search_gppn_i,
  output gwc_result_t           search_o,

  // fill, already checked against queued gpa probes
  input logic      fill_valid_i,
  input gwc_fill_t fill_i,
  input logic      fill_drop_i,

  input ctx_state_t ctx_state_i,
  input ctx_kill_t  kill_i,
  input gpa_probe_t gpa_probe_i
);

  localparam int unsigned INDEX_W = $clog2(GWC_ENTRIES);

  logic [GWC_ENTRIES-1:0] valid_d;
  logic [GWC_ENTRIES-1:0] valid_q;
  gwc_entry_t [GWC_ENTRIES-1:0] entry_q;

  logic [GWC_ENTRIES-1:0] cleared;
  logic [WC_LEVELS-1:0][GWC_ENTRIES-1:0] level_match;
  logic [WC_LEVELS-1:0] level_any;
  logic [WC_LEVELS-1:0] level_grant;
  logic [1:0] level_index;
  logic level_found;
  logic [GWC_ENTRIES-1:0] selected;
  logic [PPN_W-1:0] table_ppn;
  logic [EPOCH_W-1:0] search_epoch;

  logic [GWC_ENTRIES-1:0] same_key;
  logic [GWC_ENTRIES-1:0] unused_same_grant;
  logic [INDEX_W-1:0] same_index;
  logic same_found;
  logic [GWC_ENTRIES-1:0] unused_free_grant;
  logic [INDEX_W-1:0] free_index;
  logic free_found;
  logic [INDEX_W-1:0] victim_q;
  logic [INDEX_W-1:0] fill_index;
  logic unused_inputs;
  logic fill_fenced;
  logic fill_write;
  gwc_entry_t fill_entry;

  assign search_epoch = ctx_state_i.g_epoch[search_vmid_i];

  assign unused_inputs = ^{ctx_state_i.vs_epoch, ctx_state_i.ctx_epoch, ctx_state_i.vmid_sizes,
                           ctx_state_i.ctx_sizes, ctx_state_i.g_sizes, kill_i.ctx_mask};

  always_comb begin
    for (int entry = 0; entry < GWC_ENTRIES; entry++) begin
      logic [VMID_IDX_W-1:0] vmid_idx;
      logic [1:0] level;
      logic [GPPN_W-1:0] gppn;
      logic on_path;

      vmid_idx = entry_q[entry].vmid_idx;
      level = entry_q[entry].level;
      gppn = entry_q[entry].gppn;
      on_path = ((gppn ^ gpa_probe_i.gppn) & level_mask(level)) == '0;

      cleared[entry] = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[vmid_idx]
                    || gpa_probe_i.valid && gpa_probe_i.vmid_mask[vmid_idx] && on_path;

      same_key[entry] = fill_valid_i && valid_q[entry] && vmid_idx == fill_i.vmid_idx
                     && level == fill_i.level
                     && ((gppn ^ fill_i.gppn) & level_mask(fill_i.level)) == '0;

      for (int index = 0; index < WC_LEVELS; index++) begin
        level_match[index][entry] = valid_q[entry] && !cleared[entry] && level == 2'(index)
                                 && vmid_idx == search_vmid_i
                                 && entry_q[entry].g_epoch == search_epoch
                                 && ((gppn ^ search_gppn_i) & level_mask(level)) == '0;
      end
    end
  end

  // deepest table on the path
  for (genvar level = 0; level < WC_LEVELS; level++) begin : g_level_any
    dkt_any_match #(
      .WIDTH(GWC_ENTRIES)
    ) u_any (
      .in_i (level_match[level]),
      .any_o(level_any[level])
    );
  end

  dkt_find_first #(
    .WIDTH(WC_LEVELS)
  ) u_deepest (
    .req_i  (level_any),
    .grant_o(level_grant),
    .index_o(level_index),
    .found_o(level_found)
  );

  always_comb begin
    selected  = '0;
    table_ppn = '0;
    for (int level = 0; level < WC_LEVELS; level++) begin
      selected |= level_grant[level] ? level_match[level] : '0;
    end
    for (int entry = 0; entry < GWC_ENTRIES; entry++) begin
      table_ppn |= selected[entry] ? entry_q[entry].table_ppn : '0;
    end
  end

  assign search_o.hit = level_found;
  assign search_o.level = level_found ? level_index : '0;
  assign search_o.table_ppn = table_ppn;

  // fill placement: the same key, then a free entry, then the rotating victim
  assign fill_fenced = fill_drop_i
                    || kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[fill_i.vmid_idx]
                    || gpa_probe_i.valid && gpa_probe_i.vmid_mask[fill_i.vmid_idx]
                    && ((fill_i.gppn ^ gpa_probe_i.gppn) & level_mask(fill_i.level)) == '0;
  assign fill_write = fill_valid_i && !fill_fenced
                   && fill_i.g_epoch == ctx_state_i.g_epoch[fill_i.vmid_idx];

  dkt_find_first #(
    .WIDTH(GWC_ENTRIES)
  ) u_same (
    .req_i  (same_key),
    .grant_o(unused_same_grant),
    .index_o(same_index),
    .found_o(same_found)
  );

  dkt_find_first #(
    .WIDTH(GWC_ENTRIES)
  ) u_free (
    .req_i  (~valid_q),
    .grant_o(unused_free_grant),
    .index_o(free_index),
    .found_o(free_found)
  );

  assign fill_index = same_found ? same_index : free_found ? free_index : victim_q;

  always_comb begin
    fill_entry.vmid_idx = fill_i.vmid_idx;
    fill_entry.g_epoch = fill_i.g_epoch;
    fill_entry.level = fill_i.level;
    fill_entry.gppn = fill_i.gppn & level_mask(fill_i.level);
    fill_entry.table_ppn = fill_i.table_ppn;
  end

  always_comb begin
    valid_d = valid_q & ~cleared;
    if (fill_write) begin
      valid_d[fill_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (fill_write && !same_found && !free_found) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_write) begin
      entry_q[fill_index] <= fill_entry;
    end
  end

  // a g epoch only moves with a g-stage kill, which clears the entries of that vmid
`ifndef SYNTHESIS
  logic [GWC_ENTRIES-1:0] stale;

  always_comb begin
    for (int entry = 0; entry < GWC_ENTRIES; entry++) begin
      stale[entry] = valid_q[entry]
                  && entry_q[entry].g_epoch != ctx_state_i.g_epoch[entry_q[entry].vmid_idx];
    end
  end

  `DKT_ASSERT(NoStaleEntry, stale == '0)
`endif

  for (genvar level = 0; level < WC_LEVELS; level++) begin : g_one_hit
    `DKT_ASSERT_ONEHOT0(OneHitPerLevel, level_match[level])
  end

  `DKT_ASSERT_ONEHOT0(OneEntryPerKey, same_key)
  `DKT_ASSERT(FillKnown, !fill_valid_i || !$isunknown({fill_i, fill_drop_i}))

endmodule
