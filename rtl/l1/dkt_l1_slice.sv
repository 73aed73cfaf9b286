`include "dkt_assert.svh"

module dkt_l1_slice
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // core port
  input  logic       core_req_valid_i,
  output logic       core_req_ready_o,
  input  core_req_t  core_req_i,
  output logic       core_resp_valid_o,
  input  logic       core_resp_ready_i,
  output core_resp_t core_resp_o,

  // context resolve and state
  output logic                      resolve_valid_o,
  input  logic                      resolve_ready_i,
  output ctx_key_t                  resolve_key_o,
  input  logic                      resolve_done_i,
  input  ctx_bind_t                 resolve_bind_i,
  input  ctx_state_t                ctx_state_i,
  output ctx_ref_t   [ NUM_CUR-1:0] cur_ref_o,
  output ctx_ref_t   [L1_SLOTS-1:0] slot_ref_o,
  output vs_need_t   [L1_SLOTS-1:0] slot_need_o,

  // l2 lookups
  output logic     l2_req_valid_o,
  input  logic     l2_req_ready_i,
  output l2_req_t  l2_req_o,
  input  logic     l2_resp_valid_i,
  input  l2_resp_t l2_resp_i,

  // walk results for this core
  input logic                        walk_valid_i,
  input logic         [L1_SLOTS-1:0] walk_slots_i,
  input walk_result_t                walk_result_i,

  // fences
  output logic                      fence_valid_o,
  input  logic                      fence_ready_i,
  output fence_req_t                fence_o,
  input  logic                      fence_done_i,
  input  logic       [REQ_ID_W-1:0] fence_done_id_i,
  input  ctx_kill_t                 kill_i,
  input  va_probe_t                 va_probe_i,
  input  logic                      drain_req_i,
  output logic                      drain_done_o
);

  logic                                      active_q;
  logic                                      is_fence;
  logic                                      take;
  l1_req_t                                   incoming;
  logic                                      skid_valid_q;
  l1_req_t                                   skid_q;
  logic                                      s1_valid_q;
  l1_req_t                                   s1_q;
  logic                                      s2_valid_q;
  pipe_stage_t                               s2_d;
  pipe_stage_t                               s2_q;

  req_decode_t                               decode;
  logic                                      needs_ctx;
  logic                                      ctx_match;
  ctx_bind_t                                 ctx_bind;
  logic                                      s1_advance;
  logic                                      s1_free;
  logic                                      lookup_hit;
  tlb_data_t                                 lookup_data;

  dkt_pte_pkg::access_check_t                hit_check;
  logic                                      force_walk;
  logic                                      pipe_valid;
  core_resp_t                                pipe_resp;
  logic                                      pipe_taken;
  logic                                      alloc_valid;
  alloc_req_t                                alloc;
  logic                                      alloc_ready;
  logic                                      s2_done;
  logic                                      s2_free;

  logic                       [ NUM_CUR-1:0] cur_valid;
  ctx_bind_t                  [ NUM_CUR-1:0] cur_bind;
  logic                       [ NUM_CUR-1:0] flush;
  logic                       [ NUM_CUR-1:0] flush_global;
  logic                                      rebind;
  logic                                      fill_valid;
  logic                                      fill_virt;
  logic                       [   VPN_W-1:0] fill_vpn;
  tlb_data_t                                 fill_data;
  logic                       [L1_SLOTS-1:0] slot_valid;
  logic                       [L1_SLOTS-1:0] slot_grant;
  logic                                      slot_taken;
  core_resp_t                                slot_resp;

  // core port, a fence is taken only together with its grant from the fence unit
  assign is_fence = core_req_i.op != OP_TRANSLATE;
  assign core_req_ready_o = active_q && (is_fence ? fence_ready_i : !skid_valid_q);
  assign take = core_req_valid_i && core_req_ready_o && !is_fence;
  assign fence_valid_o = active_q && core_req_valid_i && is_fence;

  always_comb begin
    fence_o.op = core_req_i.op;
    fence_o.id = core_req_i.id;
    fence_o.rs1 = core_req_i.rs1;
    fence_o.rs2 = core_req_i.rs2;
    fence_o.rs1_x0 = core_req_i.rs1_x0;
    fence_o.rs2_x0 = core_req_i.rs2_x0;
    fence_o.broadcast = core_req_i.broadcast;
    fence_o.virt = core_req_i.virt;
    fence_o.vmid = core_req_i.hgatp.id[VMID_W-1:0];

    incoming.id = core_req_i.id;
    incoming.rs1 = core_req_i.rs1;
    incoming.access = core_req_i.access;
    incoming.priv_s = core_req_i.priv_s;
    incoming.virt = core_req_i.virt;
    incoming.hlvx = core_req_i.hlvx;
    incoming.sum = core_req_i.sum;
    incoming.mxr = core_req_i.mxr;
    incoming.vmxr = core_req_i.vmxr;
    incoming.satp = core_req_i.satp;
    incoming.hgatp = core_req_i.hgatp;
  end

  // first stage, decode and compares
  assign decode = decode_request(s1_q);
  assign needs_ctx = !decode.identity && !decode.fault;

  dkt_l1_context u_context (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_valid_i   (s1_valid_q && needs_ctx),
    .lookup_key_i     (decode.key),
    .resolve_allowed_i(s2_free),
    .lookup_match_o   (ctx_match),
    .lookup_bind_o    (ctx_bind),
    .resolve_valid_o  (resolve_valid_o),
    .resolve_ready_i  (resolve_ready_i),
    .resolve_key_o    (resolve_key_o),
    .resolve_done_i   (resolve_done_i),
    .resolve_bind_i   (resolve_bind_i),
    .cur_valid_o      (cur_valid),
    .cur_bind_o       (cur_bind),
    .flush_o          (flush),
    .flush_global_o   (flush_global),
    .rebind_o         (rebind),
    .cur_ref_o        (cur_ref_o)
  );

  dkt_l1_array u_array (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_virt_i (s1_q.virt),
    .lookup_vpn_i  (decode.vpn),
    .lookup_taken_i(s1_advance && needs_ctx),
    .lookup_hit_o  (lookup_hit),
    .lookup_data_o (lookup_data),
    .fill_valid_i  (fill_valid),
    .fill_virt_i   (fill_virt),
    .fill_vpn_i    (fill_vpn),
    .fill_data_i   (fill_data),
    .cur_bind_i    (cur_bind),
    .flush_i       (flush),
    .flush_global_i(flush_global),
    .kill_i        (kill_i),
    .va_probe_i    (va_probe_i)
  );

  // a context miss holds the first stage until the resolve rebinds the register
  assign s1_advance = s1_valid_q && (!needs_ctx || ctx_match) && s2_free;
  assign s1_free = !s1_valid_q || s1_advance;

  always_comb begin
    s2_d.kind = !needs_ctx ? PIPE_DIRECT : lookup_hit ? PIPE_HIT : PIPE_MISS;
    s2_d.direct_status = decode.fault ? decode.fault_status : RESP_OK;
    s2_d.attr.id = s1_q.id;
    s2_d.attr.access = s1_q.access;
    s2_d.attr.priv_s = s1_q.priv_s;
    s2_d.attr.sum = s1_q.sum;
    s2_d.attr.mxr = s1_q.mxr;
    s2_d.attr.vmxr = s1_q.vmxr && s1_q.virt;
    s2_d.attr.hlvx = s1_q.hlvx;
    s2_d.attr.vs_active = decode.vs_active;
    s2_d.attr.g_active = decode.g_active;
    s2_d.attr.span = decode.span;
    s2_d.attr.offset = s1_q.rs1[PAGE_OFFSET_W-1:0];
    s2_d.attr.vpn = decode.vpn;
    s2_d.attr.binding = ctx_bind;
    s2_d.rs1 = s1_q.rs1;
    s2_d.data = lookup_data;
  end

  // second stage, answer or take a miss slot
  assign hit_check = dkt_pte_pkg::check_access(
      FAULT_AT_NONE,
      FAULT_PAGE,
      s2_q.data.vs_perm,
      s2_q.data.g_perm,
      s2_q.attr.vs_active,
      s2_q.attr.g_active,
      s2_q.attr.access,
      s2_q.attr.priv_s,
      s2_q.attr.sum,
      s2_q.attr.mxr,
      s2_q.attr.vmxr,
      s2_q.attr.hlvx
  );

  // a g-stage permission fault needs the gpa, which only a walk returns
  assign force_walk = s2_q.kind == PIPE_HIT && hit_check.status == RESP_GUEST_PAGE_FAULT;
  assign pipe_valid = s2_valid_q && (s2_q.kind == PIPE_DIRECT
                                  || (s2_q.kind == PIPE_HIT && !force_walk));
  assign pipe_resp = s2_q.kind == PIPE_DIRECT ? direct_response(
      s2_q.attr, s2_q.direct_status, s2_q.rs1
  ) : translation_response(
      s2_q.attr, hit_check, s2_q.data, 1'b0, '0, '0
  );

  assign alloc_valid = s2_valid_q && (s2_q.kind == PIPE_MISS || force_walk);
  assign alloc.attr = s2_q.attr;
  assign alloc.force_walk = force_walk;

  assign s2_done = pipe_valid ? pipe_taken : alloc_valid ? alloc_ready : 1'b1;
  assign s2_free = !s2_valid_q || s2_done;

  // pipeline registers, the skid keeps core_req_ready_o off the stall path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      skid_valid_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (skid_valid_q) begin
        skid_valid_q <= !s1_free;
      end else begin
        skid_valid_q <= take && !s1_free;
      end
      if (s1_free) begin
        s1_valid_q <= skid_valid_q || take;
      end
      if (s2_free) begin
        s2_valid_q <= s1_advance;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !(s1_free && !skid_valid_q)) begin
      skid_q <= incoming;
    end
    if (s1_free) begin
      s1_q <= skid_valid_q ? skid_q : incoming;
    end
    if (s1_advance) begin
      s2_q <= s2_d;
    end
  end

  dkt_l1_slots u_slots (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (alloc_valid),
    .alloc_i        (alloc),
    .alloc_ready_o  (alloc_ready),
    .l2_req_valid_o (l2_req_valid_o),
    .l2_req_ready_i (l2_req_ready_i),
    .l2_req_o       (l2_req_o),
    .l2_resp_valid_i(l2_resp_valid_i),
    .l2_resp_i      (l2_resp_i),
    .walk_valid_i   (walk_valid_i),
    .walk_slots_i   (walk_slots_i),
    .walk_result_i  (walk_result_i),
    .ctx_state_i    (ctx_state_i),
    .cur_valid_i    (cur_valid),
    .cur_bind_i     (cur_bind),
    .rebind_i       (rebind),
    .kill_i         (kill_i),
    .va_probe_i     (va_probe_i),
    .fill_valid_o   (fill_valid),
    .fill_virt_o    (fill_virt),
    .fill_vpn_o     (fill_vpn),
    .fill_data_o    (fill_data),
    .resp_valid_o   (slot_valid),
    .resp_grant_i   (slot_grant),
    .resp_taken_i   (slot_taken),
    .resp_o         (slot_resp),
    .slot_ref_o     (slot_ref_o),
    .slot_need_o    (slot_need_o)
  );

  dkt_l1_resp u_resp (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pipe_valid_i     (pipe_valid),
    .pipe_resp_i      (pipe_resp),
    .pipe_taken_o     (pipe_taken),
    .slot_valid_i     (slot_valid),
    .slot_grant_o     (slot_grant),
    .slot_taken_o     (slot_taken),
    .slot_resp_i      (slot_resp),
    .fence_done_i     (fence_done_i),
    .fence_done_id_i  (fence_done_id_i),
    .core_resp_valid_o(core_resp_valid_o),
    .core_resp_ready_i(core_resp_ready_i),
    .core_resp_o      (core_resp_o),
    .drain_req_i      (drain_req_i),
    .drain_done_o     (drain_done_o)
  );

  // request ids in flight, for the response checks
`ifndef SYNTHESIS
  dkt_id_tracker #(
    .ID_W(REQ_ID_W)
  ) u_ids (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (core_req_valid_i),
    .req_ready_i (core_req_ready_o),
    .req_id_i    (core_req_i.id),
    .resp_valid_i(core_resp_valid_o),
    .resp_ready_i(core_resp_ready_i),
    .resp_id_i   (core_resp_o.id)
  );
`endif

  `DKT_ASSUME(CoreReqHeld, core_req_valid_i && !core_req_ready_o |=> core_req_valid_i && $stable
                           (core_req_i))
  `DKT_ASSERT(FenceHeld, fence_valid_o && !fence_ready_i |=> fence_valid_o && $stable(fence_o))
  `DKT_ASSERT(NoSkidWhileFull, skid_valid_q |-> s1_valid_q)
  `DKT_ASSERT(HitOnlyWithContext, s2_valid_q && s2_q.kind != PIPE_DIRECT |-> cur_valid != '0)
  `DKT_ASSERT(StageAnswersOnce, pipe_valid |-> !alloc_valid)
  `DKT_ASSERT_KNOWN(ReqReadyKnown, core_req_ready_o)
  `DKT_ASSERT_KNOWN(FenceValidKnown, fence_valid_o)
  `DKT_ASSERT(FenceKnown, fence_valid_o |-> !$isunknown(fence_o))
  `DKT_ASSERT_KNOWN(RespValidKnown, core_resp_valid_o)
  `DKT_ASSERT(RespKnown, core_resp_valid_o |-> !$isunknown(core_resp_o))
  `DKT_ASSERT_KNOWN(StageValidKnown, {s1_valid_q, s2_valid_q})

endmodule
