`include "dkt_assert.svh"

module dkt_l1
  import dkt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // core ports
  input  logic       [NUM_CORES-1:0] core_req_valid_i,
  output logic       [NUM_CORES-1:0] core_req_ready_o,
  input  core_req_t  [NUM_CORES-1:0] core_req_i,
  output logic       [NUM_CORES-1:0] core_resp_valid_o,
  input  logic       [NUM_CORES-1:0] core_resp_ready_i,
  output core_resp_t [NUM_CORES-1:0] core_resp_o,

  // context resolve and state
  output logic       [   NUM_CORES-1:0] resolve_valid_o,
  input  logic       [   NUM_CORES-1:0] resolve_ready_i,
  output ctx_key_t   [   NUM_CORES-1:0] resolve_key_o,
  input  logic       [   NUM_CORES-1:0] resolve_done_i,
  input  ctx_bind_t                     resolve_bind_i,
  input  ctx_state_t                    ctx_state_i,
  output ctx_ref_t   [NUM_CUR_REFS-1:0] cur_ref_o,
  output ctx_ref_t   [   NUM_SLOTS-1:0] slot_ref_o,
  output vs_need_t   [   NUM_SLOTS-1:0] slot_need_o,

  // l2 lookups
  output logic     [NUM_CORES-1:0] l2_req_valid_o,
  input  logic     [NUM_CORES-1:0] l2_req_ready_i,
  output l2_req_t  [NUM_CORES-1:0] l2_req_o,
  input  logic     [NUM_CORES-1:0] l2_resp_valid_i,
  input  l2_resp_t [NUM_CORES-1:0] l2_resp_i,

  // walk results
  input walk_bcast_t walk_bcast_i,

  // fences
  output logic       [     NUM_CORES-1:0]               fence_valid_o,
  input  logic       [     NUM_CORES-1:0]               fence_ready_i,
  output fence_req_t [     NUM_CORES-1:0]               fence_o,
  input  logic       [     NUM_CORES-1:0]               fence_done_i,
  input  logic       [     NUM_CORES-1:0][REQ_ID_W-1:0] fence_done_id_i,
  input  ctx_kill_t  [L1_KILL_COPIES-1:0]               kill_i,
  input  va_probe_t  [L1_KILL_COPIES-1:0]               va_probe_i,
  input  logic                                          drain_req_i,
  output logic       [     NUM_CORES-1:0]               drain_done_o
);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    dkt_l1_slice u_slice (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_req_valid_i (core_req_valid_i[core]),
      .core_req_ready_o (core_req_ready_o[core]),
      .core_req_i       (core_req_i[core]),
      .core_resp_valid_o(core_resp_valid_o[core]),
      .core_resp_ready_i(core_resp_ready_i[core]),
      .core_resp_o      (core_resp_o[core]),
      .resolve_valid_o  (resolve_valid_o[core]),
      .resolve_ready_i  (resolve_ready_i[core]),
      .resolve_key_o    (resolve_key_o[core]),
      .resolve_done_i   (resolve_done_i[core]),
      .resolve_bind_i   (resolve_bind_i),
      .ctx_state_i      (ctx_state_i),
      .cur_ref_o        (cur_ref_o[NUM_CUR*core+:NUM_CUR]),
      .slot_ref_o       (slot_ref_o[L1_SLOTS*core+:L1_SLOTS]),
      .slot_need_o      (slot_need_o[L1_SLOTS*core+:L1_SLOTS]),
      .l2_req_valid_o   (l2_req_valid_o[core]),
      .l2_req_ready_i   (l2_req_ready_i[core]),
      .l2_req_o         (l2_req_o[core]),
      .l2_resp_valid_i  (l2_resp_valid_i[core]),
      .l2_resp_i        (l2_resp_i[core]),
      .walk_valid_i     (walk_bcast_i.valid),
      .walk_slots_i     (walk_bcast_i.slots[core]),
      .walk_result_i    (walk_bcast_i.result),
      .fence_valid_o    (fence_valid_o[core]),
      .fence_ready_i    (fence_ready_i[core]),
      .fence_o          (fence_o[core]),
      .fence_done_i     (fence_done_i[core]),
      .fence_done_id_i  (fence_done_id_i[core]),
      .kill_i           (kill_i[core/SLICES_PER_KILL]),
      .va_probe_i       (va_probe_i[core/SLICES_PER_KILL]),
      .drain_req_i      (drain_req_i),
      .drain_done_o     (drain_done_o[core])
    );
  end

  // one bind bus serves every slice
  `DKT_ASSERT_ONEHOT0(ResolveDoneOneHot, resolve_done_i)

endmodule
