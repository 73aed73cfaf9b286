`include "dkt_assert.svh"

module dkt_gwc
  import dkt_pkg::*;
  import dkt_wc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // search from the g-tlb compare stage
  input  logic        [VMID_IDX_W-1:0] search_vmid_i,
  input  logic        [    GPPN_W-1:0] search_gppn_i,
  output gwc_result_t                  search_o,

  // fill, already checked against queued gpa probes
  input logic      fill_valid_i,
  input gwc_fill_t fill_i,
  input logic      fill_drop_i,

  // only the g epochs and g-stage kills of whole vmids reach these entries
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_state_t ctx_state_i,
  input ctx_kill_t  kill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input gpa_probe_t gpa_probe_i
);

  logic [GWC_ENTRIES-1:0] valid;
  gwc_entry_t [GWC_ENTRIES-1:0] entries;

  logic [GWC_ENTRIES-1:0] cleared;
  logic [WC_LEVELS-1:0][GWC_ENTRIES-1:0] level_match;
  logic [GWC_ENTRIES-1:0] same_key;
  logic [EPOCH_W-1:0] search_epoch;
  logic array_hit;
  logic [1:0] array_level;
  logic search_killed;
  logic search_on_probe;
  logic search_probed;
  logic search_hit;

  logic fill_on_probe;
  logic fill_fenced;
  logic fill_write;
  gwc_entry_t fill_entry;

  assign search_epoch = ctx_state_i.g_epoch[search_vmid_i];

  always_comb begin
    for (int entry = 0; entry < GWC_ENTRIES; entry++) begin
      logic [VMID_IDX_W-1:0] vmid_idx;
      logic [1:0] level;
      logic [GPPN_W-1:0] gppn;
      logic on_path;

      vmid_idx = entries[entry].vmid_idx;
      level = entries[entry].level;
      gppn = entries[entry].gppn;
      on_path = ((gppn ^ gpa_probe_i.gppn) & level_mask(level)) == '0;

      cleared[entry] = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[vmid_idx]
                    || gpa_probe_i.valid && gpa_probe_i.vmid_mask[vmid_idx] && on_path;

      same_key[entry] = fill_valid_i && valid[entry] && vmid_idx == fill_i.vmid_idx
                     && level == fill_i.level
                     && ((gppn ^ fill_i.gppn) & level_mask(fill_i.level)) == '0;

      for (int index = 0; index < WC_LEVELS; index++) begin
        level_match[index][entry] = valid[entry] && level == 2'(index)
                                 && vmid_idx == search_vmid_i
                                 && entries[entry].g_epoch == search_epoch
                                 && ((gppn ^ search_gppn_i) & level_mask(level)) == '0;
      end
    end
  end

  dkt_wc_array #(
    .ENTRIES(GWC_ENTRIES),
    .entry_t(gwc_entry_t)
  ) u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_o        (valid),
    .entry_o        (entries),
    .level_match_i  (level_match),
    .hit_o          (array_hit),
    .hit_level_o    (array_level),
    .hit_table_ppn_o(search_o.table_ppn),
    .clear_i        (cleared),
    .fill_write_i   (fill_write),
    .fill_entry_i   (fill_entry),
    .same_key_i     (same_key)
  );

  // An entry cleared at this edge is already gone for the search. Every match belongs to the
  // searched vmid, and probe masks are nested by level, so the late kill and probe only gate
  // the hit of the deepest match, as in dkt_vswc.
  assign search_killed = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[search_vmid_i];
  assign search_on_probe = ((search_gppn_i ^ gpa_probe_i.gppn) & level_mask(array_level)) == '0;
  assign search_probed = gpa_probe_i.valid && gpa_probe_i.vmid_mask[search_vmid_i]
                      && search_on_probe;
  assign search_hit = array_hit && !search_killed && !search_probed;
  assign search_o.hit = search_hit;
  assign search_o.level = search_hit ? array_level : '0;

  // fill
  assign fill_on_probe = ((fill_i.gppn ^ gpa_probe_i.gppn) & level_mask(fill_i.level)) == '0;
  assign fill_fenced = fill_drop_i
                    || kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[fill_i.vmid_idx]
                    || gpa_probe_i.valid && gpa_probe_i.vmid_mask[fill_i.vmid_idx]
                    && fill_on_probe;
  assign fill_write = fill_valid_i && !fill_fenced
                   && fill_i.g_epoch == ctx_state_i.g_epoch[fill_i.vmid_idx];

  always_comb begin
    fill_entry.vmid_idx = fill_i.vmid_idx;
    fill_entry.g_epoch = fill_i.g_epoch;
    fill_entry.level = fill_i.level;
    fill_entry.gppn = fill_i.gppn & level_mask(fill_i.level);
    fill_entry.table_ppn = fill_i.table_ppn;
  end

  // a g epoch only moves with a g-stage kill, which clears the entries of that vmid
`ifndef SYNTHESIS
  logic [GWC_ENTRIES-1:0] stale;

  always_comb begin
    for (int entry = 0; entry < GWC_ENTRIES; entry++) begin
      stale[entry] = valid[entry]
                  && entries[entry].g_epoch != ctx_state_i.g_epoch[entries[entry].vmid_idx];
    end
  end

  `DKT_ASSERT(NoStaleEntry, stale == '0)
`endif

  `DKT_ASSERT(FillKnown, !fill_valid_i || !$isunknown({fill_i, fill_drop_i}))

endmodule
