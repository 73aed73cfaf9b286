`include "dkt_assert.svh"

module dkt_vswc
  import dkt_pkg::*;
  import dkt_wc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic       req_valid_i,
  output logic       req_ready_o,
  input  vswc_req_t  req_i,
  output logic       resp_valid_o,
  output vswc_resp_t resp_o,
  input  logic       fill_valid_i,
  output logic       fill_ready_o,
  input  vswc_fill_t fill_i,

  // every kill and probe clears entries whatever its stage or global flag
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_state_t ctx_state_i,
  input ctx_kill_t  kill_i,
  input va_probe_t  va_probe_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic alive_q;

  logic [VSWC_ENTRIES-1:0] valid;
  vswc_entry_t [VSWC_ENTRIES-1:0] entries;

  // per-entry kill, probe and compare
  logic [VSWC_ENTRIES-1:0] cleared;
  logic [VSWC_ENTRIES-1:0] match;
  logic [WC_LEVELS-1:0][VSWC_ENTRIES-1:0] level_match;
  logic [VSWC_ENTRIES-1:0] same_key;
  tlb_epoch_t lookup_epoch;
  logic lookup_killed;
  logic lookup_on_probe;
  logic lookup_probed;

  // lookup result
  logic hit;
  logic hit_kept;
  logic [1:0] hit_level;
  logic [PPN_W-1:0] hit_table_ppn;
  logic [VSWC_ENTRIES-1:0] global_entry;
  logic hit_global;
  logic resp_valid_q;
  vswc_resp_t resp_q;

  // fill
  tlb_epoch_t fill_current;
  logic fill_take;
  logic fill_on_probe;
  logic fill_fenced;
  logic fill_write;
  vswc_entry_t fill_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req_ready_o = alive_q;
  assign fill_ready_o = alive_q;

  // entry compare
  assign lookup_epoch.vs_epoch = ctx_state_i.vs_epoch[req_i.vmid_idx];
  assign lookup_epoch.ctx_epoch = ctx_state_i.ctx_epoch[req_i.ctx_idx];

  always_comb begin
    for (int entry = 0; entry < VSWC_ENTRIES; entry++) begin
      logic [VMID_IDX_W-1:0] vmid_idx;
      logic [CTX_IDX_W-1:0] ctx_idx;
      logic [1:0] level;
      logic [VPN_W-1:0] vpn;
      logic owner;
      logic on_path;

      vmid_idx = entries[entry].vmid_idx;
      ctx_idx = entries[entry].ctx_idx;
      level = entries[entry].level;
      vpn = entries[entry].vpn;
      owner = va_probe_i.vmid_mask[vmid_idx] || va_probe_i.ctx_mask[ctx_idx];
      on_path = ((vpn ^ va_probe_i.vpn) & level_mask(level)) == '0;

      cleared[entry] = kill_i.valid && (kill_i.vmid_mask[vmid_idx] || kill_i.ctx_mask[ctx_idx])
                    || va_probe_i.valid && owner && on_path;

      match[entry] = valid[entry]
                  && vmid_idx == req_i.vmid_idx && ctx_idx == req_i.ctx_idx
                  && entries[entry].epoch == lookup_epoch
                  && ((vpn ^ req_i.vpn) & level_mask(level)) == '0;

      same_key[entry] = fill_valid_i && valid[entry] && vmid_idx == fill_i.vmid_idx
                     && ctx_idx == fill_i.ctx_idx && level == fill_i.level
                     && ((vpn ^ fill_i.vpn) & level_mask(fill_i.level)) == '0;

      for (int index = 0; index < WC_LEVELS; index++) begin
        level_match[index][entry] = match[entry] && level == 2'(index);
      end

      global_entry[entry] = entries[entry].global_map;
    end
  end

  dkt_wc_array #(
    .ENTRIES(VSWC_ENTRIES),
    .entry_t(vswc_entry_t)
  ) u_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_o        (valid),
    .entry_o        (entries),
    .level_match_i  (level_match),
    .hit_o          (hit),
    .hit_level_o    (hit_level),
    .hit_table_ppn_o(hit_table_ppn),
    .clear_i        (cleared),
    .fill_write_i   (fill_write),
    .fill_entry_i   (fill_entry),
    .same_key_i     (same_key)
  );

  // An entry cleared at this edge is already gone for the lookup. Every entry that matches
  // belongs to the request's own context, so a kill clears all of them or none. Address probe
  // masks are nested by level, so a probe that clears the deepest match clears every shallower
  // one too. The late kill and probe therefore only gate the hit at the register.
  assign lookup_killed = kill_i.valid
                      && (kill_i.vmid_mask[req_i.vmid_idx] || kill_i.ctx_mask[req_i.ctx_idx]);
  assign lookup_on_probe = ((req_i.vpn ^ va_probe_i.vpn) & level_mask(hit_level)) == '0;
  assign lookup_probed = va_probe_i.valid
                      && (va_probe_i.vmid_mask[req_i.vmid_idx]
                          || va_probe_i.ctx_mask[req_i.ctx_idx])
                      && lookup_on_probe;
  assign hit_kept = hit && !lookup_killed && !lookup_probed;

  // g bit of the entry that answers, whose level is the deepest match
  dkt_any_match #(
    .WIDTH(VSWC_ENTRIES)
  ) u_hit_global (
    .in_i (level_match[hit_level] & global_entry),
    .any_o(hit_global)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_q <= '0;
    end else begin
      resp_valid_q <= req_valid_i && req_ready_o;
      if (req_valid_i && req_ready_o) begin
        resp_q.walker <= req_i.walker;
        resp_q.hit <= hit_kept;
        resp_q.level <= hit_kept ? hit_level : '0;
        resp_q.table_ppn <= hit_table_ppn;
        resp_q.global_map <= hit_kept && hit_global;
      end
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_o = resp_q;

  // fill
  assign fill_current.vs_epoch = ctx_state_i.vs_epoch[fill_i.vmid_idx];
  assign fill_current.ctx_epoch = ctx_state_i.ctx_epoch[fill_i.ctx_idx];
  assign fill_take = fill_valid_i && fill_ready_o;

  // a kill or probe in the fill cycle wins over the fill
  assign fill_on_probe = ((fill_i.vpn ^ va_probe_i.vpn) & level_mask(fill_i.level)) == '0;
  assign fill_fenced = kill_i.valid && (kill_i.vmid_mask[fill_i.vmid_idx]
                                     || kill_i.ctx_mask[fill_i.ctx_idx])
                    || va_probe_i.valid
                    && (va_probe_i.vmid_mask[fill_i.vmid_idx]
                        || va_probe_i.ctx_mask[fill_i.ctx_idx])
                    && fill_on_probe;
  assign fill_write = fill_take && !fill_fenced && fill_i.epoch == fill_current;

  always_comb begin
    fill_entry.vmid_idx = fill_i.vmid_idx;
    fill_entry.ctx_idx = fill_i.ctx_idx;
    fill_entry.epoch = fill_i.epoch;
    fill_entry.level = fill_i.level;
    fill_entry.vpn = fill_i.vpn & level_mask(fill_i.level);
    fill_entry.table_ppn = fill_i.table_ppn;
    fill_entry.global_map = fill_i.global_map;
  end

  // Valid entries always carry the current epochs, because every epoch change comes with a
  // kill that clears them. Replacement therefore needs no dead-entry search.
`ifndef SYNTHESIS
  logic [VSWC_ENTRIES-1:0] stale;

  always_comb begin
    for (int entry = 0; entry < VSWC_ENTRIES; entry++) begin
      tlb_epoch_t current;

      current.vs_epoch = ctx_state_i.vs_epoch[entries[entry].vmid_idx];
      current.ctx_epoch = ctx_state_i.ctx_epoch[entries[entry].ctx_idx];
      stale[entry] = valid[entry] && entries[entry].epoch != current;
    end
  end

  `DKT_ASSERT(NoStaleEntry, stale == '0)
`endif

  `DKT_ASSERT(FixedLatency, resp_valid_o == $past(req_valid_i && req_ready_o))
  `DKT_ASSERT(RespWalker, !resp_valid_o || resp_o.walker == $past(req_i.walker))
  `DKT_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `DKT_ASSERT_KNOWN(FillValidKnown, fill_valid_i)
  `DKT_ASSERT_KNOWN(KillKnown, kill_i.valid)
  `DKT_ASSERT_KNOWN(ProbeKnown, va_probe_i.valid)
  `DKT_ASSERT(ReqKnown, !req_valid_i || !$isunknown(req_i))
  `DKT_ASSERT(FillKnown, !fill_valid_i || !$isunknown(fill_i))
  `DKT_ASSERT_KNOWN(RespValidOutKnown, resp_valid_o)
  `DKT_ASSERT(RespKnown, !resp_valid_o || !$isunknown(resp_o))
  `DKT_ASSERT(GlobalOnlyOnHit, !resp_valid_o || !resp_o.global_map || resp_o.hit)
  `DKT_ASSERT_KNOWN(ReadyKnown, {req_ready_o, fill_ready_o})

endmodule
