`include "dkt_assert.svh"

module dkt_ctx_resolve
  import dkt_pkg::*;
  import dkt_ctx_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // slices
  input  logic      [NUM_CORES-1:0] resolve_valid_i,
  output logic      [NUM_CORES-1:0] resolve_ready_o,
  input  ctx_key_t  [NUM_CORES-1:0] resolve_key_i,
  output logic      [NUM_CORES-1:0] resolve_done_o,
  output ctx_bind_t                 resolve_bind_o,

  // tables
  input  vmid_key_t   [VMID_ENTRIES-1:0] vmid_key_i,
  input  logic        [VMID_ENTRIES-1:0] vmid_valid_i,
  input  ctx_entry_t  [ CTX_ENTRIES-1:0] ctx_entry_i,
  input  logic        [ CTX_ENTRIES-1:0] ctx_valid_i,
  output vmid_write_t                    vmid_write_o,
  output ctx_write_t                     ctx_write_o,

  // victim choice
  input logic [VMID_ENTRIES-1:0] vmid_pinned_i,
  input logic [ CTX_ENTRIES-1:0] ctx_pinned_i,
  input logic [VMID_ENTRIES-1:0] vmid_advance_ok_i,
  input logic [ CTX_ENTRIES-1:0] ctx_advance_ok_i,

  // eviction through the second fence stage
  input  logic       op_slot_free_i,
  output evict_req_t evict_o,
  input  logic       evict_applied_i,
  input  logic       evict_blocked_i,
  output logic       evict_wait_o,
  output logic       evict_pending_o
);

  // arbitration
  logic alive_q;
  logic [NUM_CORES-1:0] grant;
  logic [CORE_W-1:0] grant_idx;
  logic grant_found;
  logic accept;
  logic take;

  // search stage
  logic search_valid_q;
  logic [CORE_W-1:0] search_slice_q;
  ctx_key_t search_key_q;
  logic search_advance;
  vmid_key_t search_vmid_key;
  ctx_raw_key_t search_ctx_key;
  logic [VMID_ENTRIES-1:0] search_vmid_match;
  logic [VMID_IDX_W-1:0] search_vmid_idx;
  logic search_vmid_hit;
  logic [CTX_ENTRIES-1:0] search_ctx_match;

  // resolve stage
  resolve_state_e state_d;
  resolve_state_e state_q;
  logic [CORE_W-1:0] slice_q;
  ctx_key_t key_q;
  logic vmid_hit_q;
  logic [VMID_IDX_W-1:0] vmid_idx_d;
  logic [VMID_IDX_W-1:0] vmid_idx_q;
  logic vmid_new_d;
  logic vmid_new_q;
  logic [CTX_IDX_W-1:0] ctx_idx_d;
  logic [CTX_IDX_W-1:0] ctx_idx_q;
  logic [CTX_ENTRIES-1:0] ctx_match_q;
  vmid_key_t write_vmid_key;
  ctx_raw_key_t write_ctx_key;
  logic [CTX_ENTRIES-1:0] ctx_hit_vec;
  logic [CTX_IDX_W-1:0] ctx_hit_idx;
  logic ctx_hit;
  logic lookup_hit;
  logic complete;
  ctx_bind_t bind_d;

  // free entries and victims
  logic [VMID_IDX_W-1:0] vmid_free_idx;
  logic vmid_free;
  logic [CTX_IDX_W-1:0] ctx_free_idx;
  logic ctx_free;
  logic [VMID_ENTRIES-1:0] vmid_hold;
  logic [CTX_ENTRIES-1:0] ctx_hold;
  logic [VMID_ENTRIES-1:0] vmid_eligible;
  logic [CTX_ENTRIES-1:0] ctx_eligible;
  logic [VMID_IDX_W-1:0] vmid_victim_idx;
  logic vmid_victim_found;
  logic [CTX_IDX_W-1:0] ctx_victim_idx;
  logic ctx_victim_found;
  logic vmid_evict_issue;
  logic ctx_evict_issue;
  logic evict_stalled;
  logic evict_pending_q;

  // Only the index of each selection is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VMID_ENTRIES-1:0] search_vmid_grant;
  logic [CTX_ENTRIES-1:0] ctx_hit_grant;
  logic [VMID_ENTRIES-1:0] vmid_free_grant;
  logic [CTX_ENTRIES-1:0] ctx_free_grant;
  logic [VMID_ENTRIES-1:0] vmid_victim_grant;
  logic [CTX_ENTRIES-1:0] ctx_victim_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // answer and bind history
  logic [NUM_CORES-1:0] done_q;
  ctx_bind_t bind_q;
  logic [BIND_HOLD-1:0] hold_valid_q;
  ctx_bind_t [BIND_HOLD-1:0] hold_bind_q;

  // arbitration
  dkt_rr_arb #(
    .WIDTH(NUM_CORES)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (resolve_valid_i),
    .advance_i(accept),
    .grant_o  (grant),
    .index_o  (grant_idx),
    .found_o  (grant_found)
  );

  assign accept = alive_q && (!search_valid_q || search_advance);
  assign take = grant_found && accept;
  assign resolve_ready_o = accept ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else if (take) begin
      search_valid_q <= 1'b1;
    end else if (search_advance) begin
      search_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      search_slice_q <= grant_idx;
      search_key_q   <= resolve_key_i[grant_idx];
    end
  end

  // cam search
  assign search_vmid_key = vmid_key_of(search_key_q.virt, search_key_q.vs_atp, search_key_q.g_atp);
  assign search_ctx_key = ctx_raw_key_of(
      search_key_q.virt, search_key_q.vs_atp, search_key_q.g_atp
  );

  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_search
    assign search_vmid_match[entry] = vmid_valid_i[entry] && vmid_key_i[entry] == search_vmid_key;
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_search
    assign search_ctx_match[entry] = ctx_valid_i[entry] && ctx_entry_i[entry].key == search_ctx_key;
  end

  dkt_find_first #(
    .WIDTH(VMID_ENTRIES)
  ) u_vmid_hit (
    .req_i  (search_vmid_match),
    .grant_o(search_vmid_grant),
    .index_o(search_vmid_idx),
    .found_o(search_vmid_hit)
  );

  // context hit under the vmid entry found by the search
  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_hit
    assign ctx_hit_vec[entry] = vmid_hit_q && ctx_match_q[entry]
                             && ctx_entry_i[entry].vmid_idx == vmid_idx_q;
  end

  dkt_find_first #(
    .WIDTH(CTX_ENTRIES)
  ) u_ctx_hit (
    .req_i  (ctx_hit_vec),
    .grant_o(ctx_hit_grant),
    .index_o(ctx_hit_idx),
    .found_o(ctx_hit)
  );

  // free entries
  dkt_find_first #(
    .WIDTH(VMID_ENTRIES)
  ) u_vmid_free (
    .req_i  (~vmid_valid_i),
    .grant_o(vmid_free_grant),
    .index_o(vmid_free_idx),
    .found_o(vmid_free)
  );

  dkt_find_first #(
    .WIDTH(CTX_ENTRIES)
  ) u_ctx_free (
    .req_i  (~ctx_valid_i),
    .grant_o(ctx_free_grant),
    .index_o(ctx_free_idx),
    .found_o(ctx_free)
  );

  // recent binds stay pinned until the slice reference is visible
  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_hold
    logic [BIND_HOLD-1:0] hit;

    for (genvar age = 0; age < BIND_HOLD; age++) begin : g_age
      assign hit[age] = hold_valid_q[age] && hold_bind_q[age].vmid_idx == VMID_IDX_W'(entry);
    end

    assign vmid_hold[entry] = |hit;
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_hold
    logic [BIND_HOLD-1:0] hit;

    for (genvar age = 0; age < BIND_HOLD; age++) begin : g_age
      assign hit[age] = hold_valid_q[age] && hold_bind_q[age].ctx_idx == CTX_IDX_W'(entry);
    end

    assign ctx_hold[entry] = |hit;
  end

  // victims
  assign vmid_eligible = vmid_valid_i & ~vmid_pinned_i & ~vmid_hold & vmid_advance_ok_i;
  assign ctx_eligible  = ctx_valid_i & ~ctx_pinned_i & ~ctx_hold & ctx_advance_ok_i;

  dkt_rr_arb #(
    .WIDTH(VMID_ENTRIES)
  ) u_vmid_victim (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (vmid_eligible),
    .advance_i(vmid_evict_issue),
    .grant_o  (vmid_victim_grant),
    .index_o  (vmid_victim_idx),
    .found_o  (vmid_victim_found)
  );

  dkt_rr_arb #(
    .WIDTH(CTX_ENTRIES)
  ) u_ctx_victim (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (ctx_eligible),
    .advance_i(ctx_evict_issue),
    .grant_o  (ctx_victim_grant),
    .index_o  (ctx_victim_idx),
    .found_o  (ctx_victim_found)
  );

  assign vmid_evict_issue = state_q == RES_VMID_EVICT && op_slot_free_i && vmid_victim_found;
  assign ctx_evict_issue  = state_q == RES_CTX_EVICT && op_slot_free_i && ctx_victim_found;

  always_comb begin
    evict_o = '0;
    evict_o.valid = vmid_evict_issue || ctx_evict_issue;
    evict_o.vmid = vmid_evict_issue;
    evict_o.vmid_idx = vmid_victim_idx;
    evict_o.ctx_idx = ctx_victim_idx;
  end

  assign evict_wait_o = (state_q == RES_VMID_EVICT && !vmid_victim_found)
                     || (state_q == RES_CTX_EVICT && !ctx_victim_found);

  // A fence in the first stage keeps a chosen victim out, so dkt_sdn is asked
  // to grant nothing for one cycle. The request lasts one cycle because the
  // withheld grant leaves the first stage empty in the cycle after it.
  assign evict_stalled = !op_slot_free_i && ((state_q == RES_VMID_EVICT && vmid_victim_found)
                                          || (state_q == RES_CTX_EVICT && ctx_victim_found));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_pending_q <= 1'b0;
    end else begin
      evict_pending_q <= evict_stalled && !evict_pending_q;
    end
  end

  assign evict_pending_o = evict_pending_q;

  // resolve sequence
  assign write_vmid_key = vmid_key_of(key_q.virt, key_q.vs_atp, key_q.g_atp);
  assign write_ctx_key = ctx_raw_key_of(key_q.virt, key_q.vs_atp, key_q.g_atp);
  assign lookup_hit = state_q == RES_LOOKUP && vmid_hit_q && ctx_hit;

  // A table write makes the search of the following resolve stale, so it
  // moves on only past an idle stage or a plain hit and searches again.
  assign search_advance = search_valid_q && (state_q == RES_IDLE || lookup_hit);

  always_comb begin
    state_d = state_q;
    vmid_idx_d = vmid_idx_q;
    vmid_new_d = vmid_new_q;
    ctx_idx_d = ctx_idx_q;
    complete = 1'b0;
    bind_d.vmid_idx = vmid_idx_q;
    bind_d.ctx_idx = ctx_free_idx;
    vmid_write_o = '0;
    vmid_write_o.idx = vmid_idx_q;
    vmid_write_o.key = write_vmid_key;
    ctx_write_o = '0;
    ctx_write_o.idx = ctx_free_idx;
    ctx_write_o.entry.key = write_ctx_key;
    ctx_write_o.entry.vmid_idx = vmid_idx_q;

    unique case (state_q)
      RES_LOOKUP: begin
        if (vmid_hit_q && ctx_hit) begin
          complete = 1'b1;
          bind_d.ctx_idx = ctx_hit_idx;
        end else if (vmid_hit_q) begin
          if (ctx_free) begin
            complete = 1'b1;
            ctx_write_o.valid = 1'b1;
          end else begin
            state_d = RES_CTX_EVICT;
          end
        end else if (vmid_free && ctx_free) begin
          complete = 1'b1;
          bind_d.vmid_idx = vmid_free_idx;
          vmid_write_o.valid = 1'b1;
          vmid_write_o.idx = vmid_free_idx;
          ctx_write_o.valid = 1'b1;
          ctx_write_o.entry.vmid_idx = vmid_free_idx;
        end else if (vmid_free) begin
          // the vmid entry is written together with the context victim
          vmid_idx_d = vmid_free_idx;
          vmid_new_d = 1'b1;
          state_d = RES_CTX_EVICT;
        end else begin
          state_d = RES_VMID_EVICT;
        end
      end

      RES_VMID_EVICT: begin
        if (vmid_evict_issue) begin
          vmid_idx_d = vmid_victim_idx;
          state_d = RES_VMID_WAIT;
        end
      end

      RES_VMID_WAIT: begin
        if (evict_applied_i) begin
          vmid_write_o.valid = 1'b1;
          state_d = RES_CTX;
        end else if (evict_blocked_i) begin
          state_d = RES_VMID_EVICT;
        end
      end

      RES_CTX: begin
        if (ctx_free) begin
          complete = 1'b1;
          ctx_write_o.valid = 1'b1;
        end else begin
          state_d = RES_CTX_EVICT;
        end
      end

      RES_CTX_EVICT: begin
        if (ctx_evict_issue) begin
          ctx_idx_d = ctx_victim_idx;
          state_d   = RES_CTX_WAIT;
        end
      end

      RES_CTX_WAIT: begin
        if (evict_applied_i) begin
          complete = 1'b1;
          bind_d.ctx_idx = ctx_idx_q;
          ctx_write_o.valid = 1'b1;
          ctx_write_o.idx = ctx_idx_q;
          vmid_write_o.valid = vmid_new_q;
        end else if (evict_blocked_i) begin
          state_d = RES_CTX_EVICT;
        end
      end

      default: ;
    endcase

    if (complete) begin
      state_d = RES_IDLE;
    end

    if (search_advance) begin
      state_d = RES_LOOKUP;
      vmid_idx_d = search_vmid_idx;
      vmid_new_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RES_IDLE;
      vmid_new_q <= 1'b0;
      done_q <= '0;
      hold_valid_q <= '0;
    end else begin
      state_q <= state_d;
      vmid_new_q <= vmid_new_d;
      done_q <= complete ? NUM_CORES'(1) << slice_q : '0;
      hold_valid_q <= {hold_valid_q[BIND_HOLD-2:0], complete};
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_advance) begin
      slice_q <= search_slice_q;
      key_q <= search_key_q;
      vmid_hit_q <= search_vmid_hit;
      ctx_match_q <= search_ctx_match;
    end

    vmid_idx_q <= vmid_idx_d;
    ctx_idx_q  <= ctx_idx_d;

    if (complete) begin
      bind_q <= bind_d;
    end

    hold_bind_q <= {hold_bind_q[BIND_HOLD-2:0], bind_d};
  end

  assign resolve_done_o = done_q;
  assign resolve_bind_o = bind_q;

  `DKT_ASSERT_ONEHOT0(ReadyOneHot, resolve_ready_o)
  `DKT_ASSERT(ReadyOnlyWhenValid, (resolve_ready_o & ~resolve_valid_i) == '0)
  `DKT_ASSERT_ONEHOT0(DoneOneHot, resolve_done_o)
  `DKT_ASSERT_ONEHOT0(VmidSearchOneHit, search_vmid_match)
  `DKT_ASSERT(CtxLookupOneHit, state_q != RES_LOOKUP || $onehot0(ctx_hit_vec))
  `DKT_ASSERT(VmidEvictOnlyWhenFull, !(evict_o.valid && evict_o.vmid) || !vmid_free)
  `DKT_ASSERT(CtxEvictOnlyWhenFull, !(evict_o.valid && !evict_o.vmid) || !ctx_free)
  `DKT_ASSERT(EvictOnFreeSlot, !evict_o.valid || op_slot_free_i)
  `DKT_ASSERT(SlotFreeAfterPending, !$past(evict_pending_q) || op_slot_free_i)
  `DKT_ASSERT(StallBounded, !evict_stalled || !$past(evict_stalled) || !$past(evict_stalled, 2))
  `DKT_ASSERT(EvictOutcomeOnlyWhenWaiting,
              !(evict_applied_i || evict_blocked_i) || state_q inside {RES_VMID_WAIT, RES_CTX_WAIT})
  `DKT_ASSERT(
      EvictOutcomeExclusive,
      !(state_q inside {RES_VMID_WAIT, RES_CTX_WAIT}) || (evict_applied_i != evict_blocked_i))
  `DKT_ASSERT(VmidVictimUnpinned,
              !vmid_evict_issue || !vmid_pinned_i[vmid_victim_idx] && !vmid_hold[vmid_victim_idx])
  `DKT_ASSERT(CtxVictimUnpinned,
              !ctx_evict_issue || !ctx_pinned_i[ctx_victim_idx] && !ctx_hold[ctx_victim_idx])

`ifndef SYNTHESIS
  logic [VMID_ENTRIES-1:0] vmid_duplicate;
  logic [ CTX_ENTRIES-1:0] ctx_duplicate;

  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_unique
    assign vmid_duplicate[entry] = vmid_valid_i[entry] && vmid_key_i[entry] == vmid_write_o.key
                                && vmid_write_o.idx != VMID_IDX_W'(entry);
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_unique
    assign ctx_duplicate[entry] = ctx_valid_i[entry] && ctx_entry_i[entry] == ctx_write_o.entry
                               && ctx_write_o.idx != CTX_IDX_W'(entry);
  end

  `DKT_ASSERT(VmidKeyUnique, !vmid_write_o.valid || vmid_duplicate == '0)
  `DKT_ASSERT(CtxKeyUnique, !ctx_write_o.valid || ctx_duplicate == '0)
`endif

endmodule
