`include "dkt_assert.svh"

module dkt_ctx
  import dkt_pkg::*;
  import dkt_ctx_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // resolve from the slices
  input  logic      [NUM_CORES-1:0] resolve_valid_i,
  output logic      [NUM_CORES-1:0] resolve_ready_o,
  input  ctx_key_t  [NUM_CORES-1:0] resolve_key_i,
  output logic      [NUM_CORES-1:0] resolve_done_o,
  output ctx_bind_t                 resolve_bind_o,

  // current epochs and size bits
  output ctx_state_t ctx_state_o,

  // pinning references
  input ctx_ref_t [ NUM_CUR_REFS-1:0] cur_ref_i,
  input ctx_ref_t [    NUM_SLOTS-1:0] slot_ref_i,
  input ctx_ref_t [PENDING_DEPTH-1:0] pending_ref_i,
  input ctx_ref_t [  NUM_WALKERS-1:0] walker_ref_i,

  // walker context read
  input  logic     [CTX_IDX_W-1:0] read_ctx_idx_i,
  output ctx_key_t                 read_key_o,

  // fill notes
  input logic          l2_fill_note_valid_i,
  input l2_fill_note_t l2_fill_note_i,
  input logic          g_fill_note_valid_i,
  input g_fill_note_t  g_fill_note_i,
  input logic          split_valid_i,
  input split_note_t   split_i,

  // fences
  input  logic                         fence_valid_i,
  input  fence_cmd_t                   fence_i,
  output logic                         fence_status_valid_o,
  output logic                         fence_blocked_o,
  output logic                         evict_pending_o,
  output ctx_kill_t  [KILL_COPIES-1:0] kill_o,
  output va_probe_t  [KILL_COPIES-1:0] va_probe_o,
  output gpa_probe_t                   gpa_probe_o,

  // scrubber
  output logic scrub_urgent_o,
  input  logic sweep_start_i,
  input  logic sweep_done_i
);

  // tables
  vmid_key_t [VMID_ENTRIES-1:0] vmid_key_q;
  logic [VMID_ENTRIES-1:0] vmid_valid_q;
  ctx_entry_t [CTX_ENTRIES-1:0] ctx_entry_q;
  logic [CTX_ENTRIES-1:0] ctx_valid_d;
  logic [CTX_ENTRIES-1:0] ctx_valid_q;
  vmid_write_t vmid_write;
  ctx_write_t ctx_write;
  logic [CTX_ENTRIES-1:0] ctx_release;

  // size and split bits
  l2_sizes_t [VMID_ENTRIES-1:0] vmid_sizes;
  g_sizes_t [VMID_ENTRIES-1:0] g_sizes;
  l2_sizes_t [CTX_ENTRIES-1:0] ctx_sizes;
  logic [VMID_ENTRIES-1:0] vs_split;
  logic [VMID_ENTRIES-1:0] g_split;
  logic [CTX_ENTRIES-1:0] ctx_split;
  logic [VMID_ENTRIES-1:0] vs_split_now;
  logic [VMID_ENTRIES-1:0] g_split_now;
  logic [CTX_ENTRIES-1:0] ctx_split_now;

  // pins
  logic [VMID_ENTRIES-1:0] vmid_pinned;
  logic [CTX_ENTRIES-1:0] ctx_pinned;
  logic [VMID_ENTRIES-1:0] vmid_pinned_now;
  logic [CTX_ENTRIES-1:0] ctx_pinned_now;

  // first fence stage
  logic [VMID_ENTRIES-1:0] vmid_fence_match;
  logic [CTX_ENTRIES-1:0] ctx_fence_match;
  ctx_op_e fence_op;
  evict_req_t evict;

  // second fence stage
  logic op_valid_q;
  ctx_op_e op_kind_q;
  logic [VMID_ENTRIES-1:0] op_vmid_q;
  logic [CTX_ENTRIES-1:0] op_ctx_q;
  logic [VMID_IDX_W-1:0] op_vmid_idx_q;
  logic [CTX_IDX_W-1:0] op_ctx_idx_q;
  logic op_all_asid_q;
  logic [VPN_W-1:0] op_page_q;
  logic op_fence;
  logic op_va;
  logic op_gpa;
  logic vs_all;
  logic g_all;
  logic ctx_all;
  logic [VMID_ENTRIES-1:0] vs_candidate;
  logic [VMID_ENTRIES-1:0] g_candidate;
  logic [CTX_ENTRIES-1:0] ctx_candidate;
  logic [VMID_ENTRIES-1:0] vs_base;
  logic [VMID_ENTRIES-1:0] g_base;
  logic [CTX_ENTRIES-1:0] ctx_base;
  logic vs_note_candidate;
  logic g_note_candidate;
  logic ctx_note_candidate;
  logic vs_base_any;
  logic g_base_any;
  logic ctx_base_any;
  logic vs_base_block;
  logic g_base_block;
  logic ctx_base_block;
  logic vs_any;
  logic g_any;
  logic ctx_any;
  logic blocked;
  logic apply;
  logic kill_valid;
  logic va_probe_valid;
  logic evict_applied;
  logic evict_blocked;
  logic evict_wait;

  // epoch registers
  logic vs_note_current;
  logic g_note_current;
  logic ctx_note_current;
  logic vs_block;
  logic g_block;
  logic ctx_block;
  logic [VMID_ENTRIES-1:0] vs_advance;
  logic [VMID_ENTRIES-1:0] g_advance;
  logic [CTX_ENTRIES-1:0] ctx_advance;
  logic [VMID_ENTRIES-1:0] vs_advance_ok;
  logic [VMID_ENTRIES-1:0] g_advance_ok;
  logic [CTX_ENTRIES-1:0] ctx_advance_ok;
  logic vs_half;
  logic g_half;
  logic ctx_half;
  logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] vs_epoch;
  logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] g_epoch;
  logic [CTX_ENTRIES-1:0][EPOCH_W-1:0] ctx_epoch;

  // scrub pressure
  logic urgent_q;

  dkt_ctx_pin u_pin (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cur_ref_i        (cur_ref_i),
    .slot_ref_i       (slot_ref_i),
    .pending_ref_i    (pending_ref_i),
    .walker_ref_i     (walker_ref_i),
    .vmid_pinned_o    (vmid_pinned),
    .ctx_pinned_o     (ctx_pinned),
    .vmid_pinned_now_o(vmid_pinned_now),
    .ctx_pinned_now_o (ctx_pinned_now)
  );

  dkt_ctx_resolve u_resolve (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .resolve_valid_i  (resolve_valid_i),
    .resolve_ready_o  (resolve_ready_o),
    .resolve_key_i    (resolve_key_i),
    .resolve_done_o   (resolve_done_o),
    .resolve_bind_o   (resolve_bind_o),
    .vmid_key_i       (vmid_key_q),
    .vmid_valid_i     (vmid_valid_q),
    .ctx_entry_i      (ctx_entry_q),
    .ctx_valid_i      (ctx_valid_q),
    .vmid_write_o     (vmid_write),
    .ctx_write_o      (ctx_write),
    .vmid_pinned_i    (vmid_pinned),
    .ctx_pinned_i     (ctx_pinned),
    .vmid_advance_ok_i(vs_advance_ok & g_advance_ok),
    .ctx_advance_ok_i (ctx_advance_ok),
    .op_slot_free_i   (!fence_valid_i),
    .evict_o          (evict),
    .evict_applied_i  (evict_applied),
    .evict_blocked_i  (evict_blocked),
    .evict_wait_o     (evict_wait),
    .evict_pending_o  (evict_pending_o)
  );

  // table storage
  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_release
    assign ctx_release[entry] = evict_applied && op_kind_q == CTX_OP_EVICT_VMID
                             && ctx_entry_q[entry].vmid_idx == op_vmid_idx_q;
  end

  always_comb begin
    ctx_valid_d = ctx_valid_q & ~ctx_release;

    if (ctx_write.valid) begin
      ctx_valid_d[ctx_write.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmid_valid_q <= '0;
      ctx_valid_q  <= '0;
    end else begin
      if (vmid_write.valid) begin
        vmid_valid_q[vmid_write.idx] <= 1'b1;
      end

      ctx_valid_q <= ctx_valid_d;
    end
  end

  // keys are qualified by the valid bits and need no reset
  always_ff @(posedge clk_i) begin
    if (vmid_write.valid) begin
      vmid_key_q[vmid_write.idx] <= vmid_write.key;
    end

    if (ctx_write.valid) begin
      ctx_entry_q[ctx_write.idx] <= ctx_write.entry;
    end
  end

  // fence search
  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_fence
    assign vmid_fence_match[entry] = vmid_valid_q[entry]
                                  && vmid_key_q[entry].virt == fence_i.virt
                                  && (fence_i.all_vmid || vmid_key_q[entry].vmid == fence_i.vmid);
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_fence
    assign ctx_fence_match[entry] = ctx_valid_q[entry]
                                 && ctx_entry_q[entry].key.virt == fence_i.virt
                                 && (fence_i.all_vmid || ctx_entry_q[entry].key.vmid == fence_i.vmid)
                                 && (fence_i.all_asid || ctx_entry_q[entry].key.asid == fence_i.asid);
  end

  always_comb begin
    unique case (fence_i.kind)
      FENCE_VS_G_EPOCH: fence_op = CTX_OP_VS_G;
      FENCE_CTX_EPOCH: fence_op = CTX_OP_CTX;
      FENCE_VA_PROBE: fence_op = CTX_OP_VA;
      FENCE_GPA_PROBE: fence_op = CTX_OP_GPA;
      default: fence_op = CTX_OP_VS;
    endcase
  end

  // An eviction enters the second stage only in a cycle without a fence in
  // the first, so fences keep their two-cycle timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_kind_q  <= CTX_OP_VS;
      op_vmid_q  <= '0;
      op_ctx_q   <= '0;
    end else if (fence_valid_i) begin
      op_valid_q <= 1'b1;
      op_kind_q  <= fence_op;
      op_vmid_q  <= fence_op == CTX_OP_CTX ? '0 : vmid_fence_match;
      op_ctx_q   <= fence_op inside {CTX_OP_CTX, CTX_OP_VA} ? ctx_fence_match : '0;
    end else if (evict.valid) begin
      op_valid_q <= 1'b1;
      op_kind_q  <= evict.vmid ? CTX_OP_EVICT_VMID : CTX_OP_EVICT_CTX;
      op_vmid_q  <= evict.vmid ? VMID_ENTRIES'(1) << evict.vmid_idx : '0;
      op_ctx_q   <= evict.vmid ? '0 : CTX_ENTRIES'(1) << evict.ctx_idx;
    end else begin
      op_valid_q <= 1'b0;
      op_vmid_q  <= '0;
      op_ctx_q   <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fence_valid_i) begin
      op_all_asid_q <= fence_i.all_asid;
      op_page_q     <= fence_i.page;
    end

    if (evict.valid) begin
      op_vmid_idx_q <= evict.vmid_idx;
      op_ctx_idx_q  <= evict.ctx_idx;
    end
  end

  // advance candidates of the second stage
  assign op_fence = op_valid_q && !(op_kind_q inside {CTX_OP_EVICT_VMID, CTX_OP_EVICT_CTX});
  assign op_va = op_valid_q && op_kind_q == CTX_OP_VA;
  assign op_gpa = op_valid_q && op_kind_q == CTX_OP_GPA;
  assign vs_all = op_kind_q inside {CTX_OP_VS, CTX_OP_VS_G, CTX_OP_GPA, CTX_OP_EVICT_VMID};
  assign g_all = op_kind_q inside {CTX_OP_VS_G, CTX_OP_EVICT_VMID};
  assign ctx_all = op_kind_q inside {CTX_OP_CTX, CTX_OP_EVICT_CTX};

  always_comb begin
    vs_candidate  = '0;
    g_candidate   = '0;
    ctx_candidate = '0;

    if (op_valid_q) begin
      vs_candidate  = op_vmid_q & (vs_all ? '1 : op_va ? vs_split_now : '0);
      g_candidate   = op_vmid_q & (g_all ? '1 : op_gpa ? g_split_now : '0);
      ctx_candidate = op_ctx_q & (ctx_all ? '1 : op_va ? ctx_split_now : '0);
    end
  end

  // The kill reduces the registered candidates and adds the one entry that a
  // split note of this cycle can bring, through a mux on the note's index, so
  // the note does not pass a decode and a full reduction on its way.
  assign vs_base = op_vmid_q & (vs_all ? '1 : op_va ? vs_split : '0);
  assign g_base = op_vmid_q & (g_all ? '1 : op_gpa ? g_split : '0);
  assign ctx_base = op_ctx_q & (ctx_all ? '1 : op_va ? ctx_split : '0);

  assign vs_note_candidate = split_valid_i && split_i.vs_split && split_i.global_map && op_va
                          && op_vmid_q[split_i.vmid_idx];
  assign g_note_candidate = split_valid_i && split_i.g_split && op_gpa
                         && op_vmid_q[split_i.vmid_idx];
  assign ctx_note_candidate = split_valid_i && split_i.vs_split && !split_i.global_map && op_va
                           && op_ctx_q[split_i.ctx_idx];

  dkt_any_match #(
    .WIDTH(VMID_ENTRIES)
  ) u_vs_any (
    .in_i (vs_base),
    .any_o(vs_base_any)
  );

  dkt_any_match #(
    .WIDTH(VMID_ENTRIES)
  ) u_g_any (
    .in_i (g_base),
    .any_o(g_base_any)
  );

  dkt_any_match #(
    .WIDTH(CTX_ENTRIES)
  ) u_ctx_any (
    .in_i (ctx_base),
    .any_o(ctx_base_any)
  );

  assign vs_any  = vs_base_any || vs_note_candidate;
  assign g_any   = g_base_any || g_note_candidate;
  assign ctx_any = ctx_base_any || ctx_note_candidate;

  // floor check, the same as the block outputs of the epoch registers
  dkt_any_match #(
    .WIDTH(VMID_ENTRIES)
  ) u_vs_block (
    .in_i (vs_base & ~vs_advance_ok),
    .any_o(vs_base_block)
  );

  dkt_any_match #(
    .WIDTH(VMID_ENTRIES)
  ) u_g_block (
    .in_i (g_base & ~g_advance_ok),
    .any_o(g_base_block)
  );

  dkt_any_match #(
    .WIDTH(CTX_ENTRIES)
  ) u_ctx_block (
    .in_i (ctx_base & ~ctx_advance_ok),
    .any_o(ctx_base_block)
  );

  assign blocked = vs_base_block || g_base_block || ctx_base_block
                || (vs_note_candidate && !vs_advance_ok[split_i.vmid_idx])
                || (g_note_candidate && !g_advance_ok[split_i.vmid_idx])
                || (ctx_note_candidate && !ctx_advance_ok[split_i.ctx_idx]);
  assign apply = op_valid_q && !blocked;
  assign evict_applied = apply && !op_fence;
  assign evict_blocked = op_valid_q && !op_fence && blocked;

  // epoch registers
  dkt_ctx_epochs #(
    .ENTRIES(VMID_ENTRIES)
  ) u_vs_epochs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .note_valid_i  (l2_fill_note_valid_i),
    .note_idx_i    (l2_fill_note_i.vmid_idx),
    .note_epoch_i  (l2_fill_note_i.epoch.vs_epoch),
    .note_current_o(vs_note_current),
    .candidate_i   (vs_candidate),
    .apply_i       (apply),
    .block_o       (vs_block),
    .advance_o     (vs_advance),
    .advance_ok_o  (vs_advance_ok),
    .sweep_start_i (sweep_start_i),
    .sweep_done_i  (sweep_done_i),
    .half_o        (vs_half),
    .epoch_o       (vs_epoch)
  );

  dkt_ctx_epochs #(
    .ENTRIES(VMID_ENTRIES)
  ) u_g_epochs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .note_valid_i  (g_fill_note_valid_i),
    .note_idx_i    (g_fill_note_i.vmid_idx),
    .note_epoch_i  (g_fill_note_i.g_epoch),
    .note_current_o(g_note_current),
    .candidate_i   (g_candidate),
    .apply_i       (apply),
    .block_o       (g_block),
    .advance_o     (g_advance),
    .advance_ok_o  (g_advance_ok),
    .sweep_start_i (sweep_start_i),
    .sweep_done_i  (sweep_done_i),
    .half_o        (g_half),
    .epoch_o       (g_epoch)
  );

  dkt_ctx_epochs #(
    .ENTRIES(CTX_ENTRIES)
  ) u_ctx_epochs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .note_valid_i  (l2_fill_note_valid_i && !l2_fill_note_i.global_map),
    .note_idx_i    (l2_fill_note_i.ctx_idx),
    .note_epoch_i  (l2_fill_note_i.epoch.ctx_epoch),
    .note_current_o(ctx_note_current),
    .candidate_i   (ctx_candidate),
    .apply_i       (apply),
    .block_o       (ctx_block),
    .advance_o     (ctx_advance),
    .advance_ok_o  (ctx_advance_ok),
    .sweep_start_i (sweep_start_i),
    .sweep_done_i  (sweep_done_i),
    .half_o        (ctx_half),
    .epoch_o       (ctx_epoch)
  );

  dkt_ctx_sizes u_sizes (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .l2_fill_note_i    (l2_fill_note_i),
    .vs_note_current_i (vs_note_current),
    .ctx_note_current_i(ctx_note_current),
    .g_fill_note_i     (g_fill_note_i),
    .g_note_current_i  (g_note_current),
    .split_valid_i     (split_valid_i),
    .split_i           (split_i),
    .vmid_write_i      (vmid_write),
    .ctx_write_i       (ctx_write),
    .vs_advance_i      (vs_advance),
    .g_advance_i       (g_advance),
    .ctx_advance_i     (ctx_advance),
    .vmid_sizes_o      (vmid_sizes),
    .g_sizes_o         (g_sizes),
    .ctx_sizes_o       (ctx_sizes),
    .vs_split_o        (vs_split),
    .g_split_o         (g_split),
    .ctx_split_o       (ctx_split),
    .vs_split_now_o    (vs_split_now),
    .g_split_now_o     (g_split_now),
    .ctx_split_now_o   (ctx_split_now)
  );

  // fence outputs, valid in the second stage only
  assign fence_status_valid_o = op_fence;
  assign fence_blocked_o = op_fence && blocked;
  assign kill_valid = apply && (vs_any || ctx_any);
  assign va_probe_valid = apply && op_va;

  // Every consumer group gets its own copy of the kill and the address probe,
  // each in its own module so that synthesis keeps them apart. A single copy
  // would drive over 40 loads before placement.
  for (genvar copy = 0; copy < KILL_COPIES; copy++) begin : g_kill
    dkt_ctx_kill u_kill (
      .blocked_i   (blocked),
      .any_i       (vs_any || ctx_any),
      .g_any_i     (g_any),
      .vs_all_i    (vs_all),
      .ctx_all_i   (ctx_all),
      .op_va_i     (op_va),
      .vmid_match_i(op_vmid_q),
      .ctx_match_i (op_ctx_q),
      .vs_split_i  (vs_split_now),
      .ctx_split_i (ctx_split_now),
      .page_i      (op_page_q),
      .all_asid_i  (op_all_asid_q),
      .kill_o      (kill_o[copy]),
      .va_probe_o  (va_probe_o[copy])
    );

    `DKT_ASSERT(KillCopyExact,
                kill_o[copy].valid == kill_valid && kill_o[copy].g_stage == g_any
                && kill_o[copy].vmid_mask == vs_candidate && kill_o[copy].ctx_mask == ctx_candidate)
    `DKT_ASSERT(ProbeCopyExact,
                va_probe_o[copy].valid == va_probe_valid
                && va_probe_o[copy].vmid_mask == op_vmid_q && va_probe_o[copy].ctx_mask == op_ctx_q)
  end

  always_comb begin
    gpa_probe_o = '0;
    gpa_probe_o.valid = apply && op_gpa;
    gpa_probe_o.gppn = op_page_q;
    gpa_probe_o.vmid_mask = op_vmid_q;
  end

  // state and key read
  always_comb begin
    ctx_state_o.vs_epoch = vs_epoch;
    ctx_state_o.g_epoch = g_epoch;
    ctx_state_o.ctx_epoch = ctx_epoch;
    ctx_state_o.vmid_sizes = vmid_sizes;
    ctx_state_o.ctx_sizes = ctx_sizes;
    ctx_state_o.g_sizes = g_sizes;
  end

  always_comb begin
    ctx_entry_t entry;

    entry = ctx_entry_q[read_ctx_idx_i];
    read_key_o =
        ctx_key_of(entry.key, vmid_key_q[entry.vmid_idx].g_mode, vmid_key_q[entry.vmid_idx].g_ppn);
  end

  // A fence blocked on a floor leaves a full window until the next sweep
  // ends, so the half-window term also covers blocked fences.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_q <= 1'b0;
    end else begin
      urgent_q <= vs_half || g_half || ctx_half || evict_wait;
    end
  end

  assign scrub_urgent_o = urgent_q;

  `DKT_ASSERT(StatusAtSecondStage, fence_status_valid_o == $past(fence_valid_i))
  `DKT_ASSERT(ProbeAtSecondStage, !(va_probe_valid || gpa_probe_o.valid) || $past(fence_valid_i))
  `DKT_ASSERT(KillAtSecondStage, !kill_valid || op_valid_q)
  `DKT_ASSERT(BlockedExact, blocked == (vs_block || g_block || ctx_block))
  `DKT_ASSERT(
      AnyExact,
      {vs_any, g_any, ctx_any} == {vs_candidate != '0, g_candidate != '0, ctx_candidate != '0})
  `DKT_ASSERT(FenceOrEvictNotBoth, !(fence_valid_i && evict.valid))
  `DKT_ASSERT(
      FenceKindLegal,
      !fence_valid_i || fence_i.kind inside {FENCE_VS_EPOCH, FENCE_VS_G_EPOCH, FENCE_CTX_EPOCH, FENCE_VA_PROBE, FENCE_GPA_PROBE})
  `DKT_ASSERT(EvictedVmidUnpinned,
              !(evict_applied && op_kind_q == CTX_OP_EVICT_VMID) || !vmid_pinned_now[op_vmid_idx_q])
  `DKT_ASSERT(EvictedCtxUnpinned,
              !(evict_applied && op_kind_q == CTX_OP_EVICT_CTX) || !ctx_pinned_now[op_ctx_idx_q])
  `DKT_ASSERT(BlockedMeansHalfUsed, !fence_blocked_o || vs_half || g_half || ctx_half)
  `DKT_ASSERT_KNOWN(FenceValidKnown, fence_valid_i)
  `DKT_ASSERT_KNOWN(SweepKnown, {sweep_start_i, sweep_done_i})

`ifndef SYNTHESIS
  logic [CTX_ENTRIES-1:0] ctx_orphan;

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_orphan
    assign ctx_orphan[entry] = ctx_valid_q[entry] && !vmid_valid_q[ctx_entry_q[entry].vmid_idx];
  end

  `DKT_ASSERT(ContextHasVmid, ctx_orphan == '0)
`endif

endmodule
