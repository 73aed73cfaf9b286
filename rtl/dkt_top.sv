`include "dkt_assert.svh"

module dkt_top
  import dkt_pkg::*;
  import dkt_l2_pkg::l2_set_t;
  import dkt_gtlb_pkg::gtlb_set_t;
(
  input logic   clk_i,
  input logic   rst_ni,
  input strap_t strap_i,

  // core ports
  input  logic       [NUM_CORES-1:0] core_req_valid_i,
  output logic       [NUM_CORES-1:0] core_req_ready_o,
  input  core_req_t  [NUM_CORES-1:0] core_req_i,
  output logic       [NUM_CORES-1:0] core_resp_valid_o,
  input  logic       [NUM_CORES-1:0] core_resp_ready_i,
  output core_resp_t [NUM_CORES-1:0] core_resp_o,

  // axi4 read master
  output logic    axi_ar_valid_o,
  input  logic    axi_ar_ready_i,
  output axi_ar_t axi_ar_o,
  input  logic    axi_r_valid_i,
  output logic    axi_r_ready_o,
  input  axi_r_t  axi_r_i,

  // shootdown link toward the parent
  output logic                        up_tx_valid_o,
  output sdn_flit_t                   up_tx_flit_o,
  input  logic      [SDN_CLASSES-1:0] up_tx_credit_i,
  input  logic                        up_rx_valid_i,
  input  sdn_flit_t                   up_rx_flit_i,
  output logic      [SDN_CLASSES-1:0] up_rx_credit_o,

  // shootdown links toward the children
  output logic      [NUM_CHILDREN-1:0]                  down_tx_valid_o,
  output sdn_flit_t [NUM_CHILDREN-1:0]                  down_tx_flit_o,
  input  logic      [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_tx_credit_i,
  input  logic      [NUM_CHILDREN-1:0]                  down_rx_valid_i,
  input  sdn_flit_t [NUM_CHILDREN-1:0]                  down_rx_flit_i,
  output logic      [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit_o
);

  // context resolve
  logic          [    NUM_CORES-1:0]               resolve_valid;
  logic          [    NUM_CORES-1:0]               resolve_ready;
  ctx_key_t      [    NUM_CORES-1:0]               resolve_key;
  logic          [    NUM_CORES-1:0]               resolve_done;
  ctx_bind_t                                       resolve_bind;
  ctx_state_t                                      ctx_state;

  // pinning references
  ctx_ref_t      [ NUM_CUR_REFS-1:0]               cur_ref;
  ctx_ref_t      [    NUM_SLOTS-1:0]               slot_ref;
  vs_need_t      [    NUM_SLOTS-1:0]               slot_need;
  vs_need_t      [  NUM_WALKERS-1:0]               walker_need;
  ctx_ref_t      [PENDING_DEPTH-1:0]               pending_ref;
  ctx_ref_t      [  NUM_WALKERS-1:0]               walker_ref;

  // l2 lookups and misses
  logic          [    NUM_CORES-1:0]               l2_req_valid;
  logic          [    NUM_CORES-1:0]               l2_req_ready;
  l2_req_t       [    NUM_CORES-1:0]               l2_req;
  logic          [    NUM_CORES-1:0]               l2_resp_valid;
  l2_resp_t      [    NUM_CORES-1:0]               l2_resp;
  logic          [   MISS_LANES-1:0]               miss_valid;
  logic          [   MISS_LANES-1:0]               miss_ready;
  miss_req_t     [   MISS_LANES-1:0]               miss;

  // walks
  logic                                            start_valid;
  logic                                            start_ready;
  walk_start_t                                     start;
  logic          [  NUM_WALKERS-1:0]               walker_free;
  logic          [  NUM_WALKERS-1:0]               walker_attach_ok;
  logic                                            done_valid;
  logic                                            done_ready;
  walk_done_t                                      done;
  walk_bcast_t                                     walk_bcast;
  logic          [    CTX_IDX_W-1:0]               ctx_read_idx;
  ctx_key_t                                        ctx_read_key;

  // commits
  logic                                            l2_fill_valid;
  logic                                            l2_fill_ready;
  l2_fill_t                                        l2_fill;
  logic                                            l2_fill_note_valid;
  l2_fill_note_t                                   l2_fill_note;
  logic                                            g_fill_note_valid;
  g_fill_note_t                                    g_fill_note;
  logic                                            split_valid;
  split_note_t                                     split;

  // walk caches
  logic                                            vswc_req_valid;
  logic                                            vswc_req_ready;
  vswc_req_t                                       vswc_req;
  logic                                            vswc_resp_valid;
  vswc_resp_t                                      vswc_resp;
  logic                                            vswc_fill_valid;
  logic                                            vswc_fill_ready;
  vswc_fill_t                                      vswc_fill;
  logic                                            gtlb_req_valid;
  logic                                            gtlb_req_ready;
  gtlb_req_t                                       gtlb_req;
  logic                                            gtlb_resp_valid;
  gtlb_resp_t                                      gtlb_resp;
  logic                                            gtlb_fill_valid;
  logic                                            gtlb_fill_ready;
  gtlb_fill_t                                      gtlb_fill;
  logic                                            gwc_fill_valid;
  logic                                            gwc_fill_ready;
  gwc_fill_t                                       gwc_fill;

  // fences
  logic          [    NUM_CORES-1:0]               fence_valid;
  logic          [    NUM_CORES-1:0]               fence_ready;
  fence_req_t    [    NUM_CORES-1:0]               fence;
  logic          [    NUM_CORES-1:0]               fence_done;
  logic          [    NUM_CORES-1:0][REQ_ID_W-1:0] fence_done_id;
  logic                                            cmd_valid;
  fence_cmd_t                                      cmd;
  logic                                            cmd_status_valid;
  logic                                            cmd_blocked;
  logic                                            evict_pending;
  ctx_kill_t     [  KILL_COPIES-1:0]               kill;
  va_probe_t     [  KILL_COPIES-1:0]               va_probe;
  gpa_probe_t                                      gpa_probe;
  logic                                            l2_probe_ready;
  logic                                            l2_probe_done;
  logic                                            gtlb_probe_ready;
  logic                                            gtlb_probe_done;
  logic                                            drain_req;
  logic          [    NUM_CORES-1:0]               drain_done;
  logic                                            restart_hold;
  logic                                            walk_hold;

  // scrubber
  logic                                            ctx_urgent;
  logic                                            sweep_start;
  logic                                            sweep_done;
  logic                                            scrub_urgent;
  logic          [     L2_BANKS-1:0]               l2_scrub_valid;
  logic          [     L2_BANKS-1:0]               l2_scrub_ready;
  l2_set_t       [     L2_BANKS-1:0]               l2_scrub_set;
  logic                                            gtlb_scrub_valid;
  logic                                            gtlb_scrub_ready;
  gtlb_set_t                                       gtlb_scrub_set;

  dkt_l1 u_l1 (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .core_resp_valid_o(core_resp_valid_o),
    .core_resp_ready_i(core_resp_ready_i),
    .core_resp_o      (core_resp_o),
    .resolve_valid_o  (resolve_valid),
    .resolve_ready_i  (resolve_ready),
    .resolve_key_o    (resolve_key),
    .resolve_done_i   (resolve_done),
    .resolve_bind_i   (resolve_bind),
    .ctx_state_i      (ctx_state),
    .cur_ref_o        (cur_ref),
    .slot_ref_o       (slot_ref),
    .slot_need_o      (slot_need),
    .l2_req_valid_o   (l2_req_valid),
    .l2_req_ready_i   (l2_req_ready),
    .l2_req_o         (l2_req),
    .l2_resp_valid_i  (l2_resp_valid),
    .l2_resp_i        (l2_resp),
    .walk_bcast_i     (walk_bcast),
    .fence_valid_o    (fence_valid),
    .fence_ready_i    (fence_ready),
    .fence_o          (fence),
    .fence_done_i     (fence_done),
    .fence_done_id_i  (fence_done_id),
    .kill_i           (kill[L1_KILL_COPIES-1:0]),
    .va_probe_i       (va_probe[L1_KILL_COPIES-1:0]),
    .drain_req_i      (drain_req),
    .drain_done_o     (drain_done)
  );

  dkt_ctx u_ctx (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .resolve_valid_i     (resolve_valid),
    .resolve_ready_o     (resolve_ready),
    .resolve_key_i       (resolve_key),
    .resolve_done_o      (resolve_done),
    .resolve_bind_o      (resolve_bind),
    .ctx_state_o         (ctx_state),
    .cur_ref_i           (cur_ref),
    .slot_ref_i          (slot_ref),
    .pending_ref_i       (pending_ref),
    .walker_ref_i        (walker_ref),
    .read_ctx_idx_i      (ctx_read_idx),
    .read_key_o          (ctx_read_key),
    .l2_fill_note_valid_i(l2_fill_note_valid),
    .l2_fill_note_i      (l2_fill_note),
    .g_fill_note_valid_i (g_fill_note_valid),
    .g_fill_note_i       (g_fill_note),
    .split_valid_i       (split_valid),
    .split_i             (split),
    .fence_valid_i       (cmd_valid),
    .fence_i             (cmd),
    .fence_status_valid_o(cmd_status_valid),
    .fence_blocked_o     (cmd_blocked),
    .evict_pending_o     (evict_pending),
    .kill_o              (kill),
    .va_probe_o          (va_probe),
    .gpa_probe_o         (gpa_probe),
    .scrub_urgent_o      (ctx_urgent),
    .sweep_start_i       (sweep_start),
    .sweep_done_i        (sweep_done)
  );

  dkt_l2 u_l2 (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (l2_req_valid),
    .req_ready_o      (l2_req_ready),
    .req_i            (l2_req),
    .resp_valid_o     (l2_resp_valid),
    .resp_o           (l2_resp),
    .miss_valid_o     (miss_valid),
    .miss_ready_i     (miss_ready),
    .miss_o           (miss),
    .fill_valid_i     (l2_fill_valid),
    .fill_ready_o     (l2_fill_ready),
    .fill_i           (l2_fill),
    .fill_note_valid_o(l2_fill_note_valid),
    .fill_note_o      (l2_fill_note),
    .ctx_state_i      (ctx_state),
    .kill_i           (kill[KILL_TO_L2]),
    .va_probe_i       (va_probe[KILL_TO_L2]),
    .probe_ready_o    (l2_probe_ready),
    .probe_done_o     (l2_probe_done),
    .scrub_valid_i    (l2_scrub_valid),
    .scrub_ready_o    (l2_scrub_ready),
    .scrub_set_i      (l2_scrub_set),
    .scrub_urgent_i   (scrub_urgent)
  );

  dkt_wsched u_wsched (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .miss_valid_i      (miss_valid),
    .miss_ready_o      (miss_ready),
    .miss_i            (miss),
    .start_valid_o     (start_valid),
    .start_ready_i     (start_ready),
    .start_o           (start),
    .walker_free_i     (walker_free),
    .walker_attach_ok_i(walker_attach_ok),
    .slot_need_i       (slot_need),
    .walker_need_o     (walker_need),
    .done_valid_i      (done_valid),
    .done_ready_o      (done_ready),
    .done_i            (done),
    .bcast_o           (walk_bcast),
    .pending_ref_o     (pending_ref)
  );

  dkt_walk u_walk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_valid_i     (start_valid),
    .start_ready_o     (start_ready),
    .start_i           (start),
    .walker_free_o     (walker_free),
    .walker_attach_ok_o(walker_attach_ok),
    .walker_need_i     (walker_need),
    .done_valid_o      (done_valid),
    .done_ready_i      (done_ready),
    .done_o            (done),
    .walker_ref_o      (walker_ref),
    .ctx_read_idx_o    (ctx_read_idx),
    .ctx_read_key_i    (ctx_read_key),
    .ctx_state_i       (ctx_state),
    .kill_i            (kill[KILL_TO_WALK]),
    .va_probe_i        (va_probe[KILL_TO_WALK]),
    .ar_valid_o        (axi_ar_valid_o),
    .ar_ready_i        (axi_ar_ready_i),
    .ar_o              (axi_ar_o),
    .r_valid_i         (axi_r_valid_i),
    .r_ready_o         (axi_r_ready_o),
    .r_i               (axi_r_i),
    .vswc_req_valid_o  (vswc_req_valid),
    .vswc_req_ready_i  (vswc_req_ready),
    .vswc_req_o        (vswc_req),
    .vswc_resp_valid_i (vswc_resp_valid),
    .vswc_resp_i       (vswc_resp),
    .vswc_fill_valid_o (vswc_fill_valid),
    .vswc_fill_ready_i (vswc_fill_ready),
    .vswc_fill_o       (vswc_fill),
    .gtlb_req_valid_o  (gtlb_req_valid),
    .gtlb_req_ready_i  (gtlb_req_ready),
    .gtlb_req_o        (gtlb_req),
    .gtlb_resp_valid_i (gtlb_resp_valid),
    .gtlb_resp_i       (gtlb_resp),
    .gtlb_fill_valid_o (gtlb_fill_valid),
    .gtlb_fill_ready_i (gtlb_fill_ready),
    .gtlb_fill_o       (gtlb_fill),
    .gwc_fill_valid_o  (gwc_fill_valid),
    .gwc_fill_ready_i  (gwc_fill_ready),
    .gwc_fill_o        (gwc_fill),
    .l2_fill_valid_o   (l2_fill_valid),
    .l2_fill_ready_i   (l2_fill_ready),
    .l2_fill_o         (l2_fill),
    .split_valid_o     (split_valid),
    .split_o           (split),
    .restart_hold_o    (walk_hold)
  );

  dkt_vswc u_vswc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (vswc_req_valid),
    .req_ready_o (vswc_req_ready),
    .req_i       (vswc_req),
    .resp_valid_o(vswc_resp_valid),
    .resp_o      (vswc_resp),
    .fill_valid_i(vswc_fill_valid),
    .fill_ready_o(vswc_fill_ready),
    .fill_i      (vswc_fill),
    .ctx_state_i (ctx_state),
    .kill_i      (kill[KILL_TO_CACHES]),
    .va_probe_i  (va_probe[KILL_TO_CACHES])
  );

  dkt_gtlb u_gtlb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (gtlb_req_valid),
    .req_ready_o      (gtlb_req_ready),
    .req_i            (gtlb_req),
    .resp_valid_o     (gtlb_resp_valid),
    .resp_o           (gtlb_resp),
    .fill_valid_i     (gtlb_fill_valid),
    .fill_ready_o     (gtlb_fill_ready),
    .fill_i           (gtlb_fill),
    .gwc_fill_valid_i (gwc_fill_valid),
    .gwc_fill_ready_o (gwc_fill_ready),
    .gwc_fill_i       (gwc_fill),
    .fill_note_valid_o(g_fill_note_valid),
    .fill_note_o      (g_fill_note),
    .ctx_state_i      (ctx_state),
    .kill_i           (kill[KILL_TO_CACHES]),
    .gpa_probe_i      (gpa_probe),
    .probe_ready_o    (gtlb_probe_ready),
    .probe_done_o     (gtlb_probe_done),
    .scrub_valid_i    (gtlb_scrub_valid),
    .scrub_ready_o    (gtlb_scrub_ready),
    .scrub_set_i      (gtlb_scrub_set),
    .scrub_urgent_i   (scrub_urgent)
  );

  dkt_scrub u_scrub (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .urgent_i     (ctx_urgent),
    .sweep_start_o(sweep_start),
    .sweep_done_o (sweep_done),
    .l2_valid_o   (l2_scrub_valid),
    .l2_ready_i   (l2_scrub_ready),
    .l2_set_o     (l2_scrub_set),
    .gtlb_valid_o (gtlb_scrub_valid),
    .gtlb_ready_i (gtlb_scrub_ready),
    .gtlb_set_o   (gtlb_scrub_set),
    .urgent_o     (scrub_urgent)
  );

  dkt_sdn_relookup u_relookup (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .l2_req_valid_i(l2_req_valid),
    .l2_req_ready_i(l2_req_ready),
    .l2_req_i      (l2_req),
    .slot_ref_i    (slot_ref),
    .walk_bcast_i  (walk_bcast),
    .walk_hold_i   (walk_hold),
    .restart_hold_o(restart_hold)
  );

  dkt_sdn u_sdn (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .strap_i           (strap_i),
    .restart_hold_i    (restart_hold),
    .fence_valid_i     (fence_valid),
    .fence_ready_o     (fence_ready),
    .fence_i           (fence),
    .fence_done_o      (fence_done),
    .fence_done_id_o   (fence_done_id),
    .cmd_valid_o       (cmd_valid),
    .cmd_o             (cmd),
    .cmd_status_valid_i(cmd_status_valid),
    .cmd_blocked_i     (cmd_blocked),
    .evict_pending_i   (evict_pending),
    .va_probe_valid_i  (va_probe[KILL_TO_L2].valid),
    .gpa_probe_valid_i (gpa_probe.valid),
    .l2_probe_ready_i  (l2_probe_ready),
    .l2_probe_done_i   (l2_probe_done),
    .gtlb_probe_ready_i(gtlb_probe_ready),
    .gtlb_probe_done_i (gtlb_probe_done),
    .drain_req_o       (drain_req),
    .drain_done_i      (drain_done),
    .up_tx_valid_o     (up_tx_valid_o),
    .up_tx_flit_o      (up_tx_flit_o),
    .up_tx_credit_i    (up_tx_credit_i),
    .up_rx_valid_i     (up_rx_valid_i),
    .up_rx_flit_i      (up_rx_flit_i),
    .up_rx_credit_o    (up_rx_credit_o),
    .down_tx_valid_o   (down_tx_valid_o),
    .down_tx_flit_o    (down_tx_flit_o),
    .down_tx_credit_i  (down_tx_credit_i),
    .down_rx_valid_i   (down_rx_valid_i),
    .down_rx_flit_i    (down_rx_flit_i),
    .down_rx_credit_o  (down_rx_credit_o)
  );

  // port checks
`ifndef SYNTHESIS
  localparam int unsigned DRAIN_OPEN_W = $clog2(DRAIN_DEPTH + 2);
  localparam int unsigned CREDIT_W = $clog2(SDN_CREDITS + 1);
  localparam int unsigned R_STALL_LIMIT = 4;
  localparam int unsigned R_STALL_W = $clog2(R_STALL_LIMIT + 2);
  localparam int unsigned LINKS = 2 * (NUM_CHILDREN + 1);

  // axi read encodings of one aligned 8-byte beat
  localparam logic [7:0] AXI_LEN_SINGLE = 8'd0;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int unsigned AXI_OFFSET_W = $clog2(AXI_DATA_W / 8);

  // terms of the properties are declared at module level, because the simulator samples
  // nets declared inside generate blocks after the clock edge
  logic [NUM_CORES-1:0] req_wait;
  logic [NUM_CORES-1:0] resp_wait;
  logic [NUM_CORES-1:0][DRAIN_OPEN_W-1:0] drain_open_q;
  logic [NUM_WALKERS-1:0] read_open_q;
  logic [NUM_WALKERS-1:0] read_set;
  logic [NUM_WALKERS-1:0] read_clear;
  logic [R_STALL_W-1:0] r_stall_q;
  logic ar_single_beat;

  // core ports
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    assign req_wait[core]  = core_req_valid_i[core] && !core_req_ready_o[core];
    assign resp_wait[core] = core_resp_valid_o[core] && !core_resp_ready_i[core];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_open_q[core] <= '0;
      end else begin
        drain_open_q[core] <= drain_open_q[core] + DRAIN_OPEN_W'(drain_req)
                            - DRAIN_OPEN_W'(drain_done[core]);
      end
    end

    dkt_id_tracker #(
      .ID_W(REQ_ID_W)
    ) u_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (core_req_valid_i[core]),
      .req_ready_i (core_req_ready_o[core]),
      .req_id_i    (core_req_i[core].id),
      .resp_valid_i(core_resp_valid_o[core]),
      .resp_ready_i(core_resp_ready_i[core]),
      .resp_id_i   (core_resp_o[core].id)
    );

    `DKT_ASSUME(CoreReqHeld, req_wait[core] |=> core_req_valid_i[core] && $stable(core_req_i[core]))
    `DKT_ASSERT(CoreRespHeld,
                resp_wait[core] |=> core_resp_valid_o[core] && $stable(core_resp_o[core]))
    `DKT_ASSERT_KNOWN(CoreReadyKnown, core_req_ready_o[core])
    `DKT_ASSERT_KNOWN(CoreRespValidKnown, core_resp_valid_o[core])
    `DKT_ASSERT(CoreRespKnown, core_resp_valid_o[core] |-> !$isunknown(core_resp_o[core]))
    `DKT_ASSERT(DrainDoneAfterReq, drain_done[core] |-> drain_open_q[core] != '0)
    `DKT_ASSERT(DrainOpenBound, drain_open_q[core] <= DRAIN_OPEN_W'(DRAIN_DEPTH))
  end

  // axi reads, one per id
  assign ar_single_beat = axi_ar_o.len == AXI_LEN_SINGLE && axi_ar_o.size == AXI_SIZE_8
                       && axi_ar_o.burst == AXI_BURST_INCR && axi_ar_o.addr[AXI_OFFSET_W-1:0] == '0;
  assign read_set = axi_ar_valid_o && axi_ar_ready_i ? NUM_WALKERS'(1) << axi_ar_o.id : '0;
  assign read_clear = axi_r_valid_i && axi_r_ready_o ? NUM_WALKERS'(1) << axi_r_i.id : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      r_stall_q   <= '0;
    end else begin
      read_open_q <= (read_open_q & ~read_clear) | read_set;
      r_stall_q   <= read_open_q != '0 && !axi_r_ready_o ? r_stall_q + 1'b1 : '0;
    end
  end

  `DKT_ASSERT(ArHeld, axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(axi_ar_o))
  `DKT_ASSERT(ArIdInRange, axi_ar_valid_o |-> 32'(axi_ar_o.id) < NUM_WALKERS)
  `DKT_ASSERT(ArOnePerId, axi_ar_valid_o |-> !read_open_q[axi_ar_o.id] || read_clear[axi_ar_o.id])
  `DKT_ASSERT(ArSingleBeat, axi_ar_valid_o |-> ar_single_beat)
  `DKT_ASSERT(RReadyStall, r_stall_q <= R_STALL_W'(R_STALL_LIMIT))
  `DKT_ASSUME(RHeld, axi_r_valid_i && !axi_r_ready_o |=> axi_r_valid_i && $stable(axi_r_i))
  `DKT_ASSUME(RHasRead, axi_r_valid_i |-> read_open_q[axi_r_i.id] && axi_r_i.last)
  `DKT_ASSERT_KNOWN(ArValidKnown, axi_ar_valid_o)
  `DKT_ASSERT(ArKnown, axi_ar_valid_o |-> !$isunknown(axi_ar_o))
  `DKT_ASSERT_KNOWN(RReadyKnown, axi_r_ready_o)

  // a walk result's no_fill covers fences up to its load, so the scheduler must not hold it
  `DKT_ASSERT(WalkDoneTakenAtOnce, done_valid |-> done_ready)

  // old answers after retirement
  // Every apply gets a number. A translation response held on a port at an apply's edge keeps
  // the number of the first such apply until it is accepted. A core fence is applied at t+2 of
  // its handshake, or later after a park, so the apply count of t+2 bounds its number from below.
  logic [31:0] applies_q;
  logic [NUM_CORES-1:0] fence_req;
  logic [NUM_CORES-1:0][1:0] fence_req_q;
  logic [NUM_CORES-1:0][1:0][REQ_ID_W-1:0] fence_req_id_q;
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] fence_open_q;
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0][31:0] fence_apply_q;
  logic [NUM_CORES-1:0] fence_answer;
  logic [NUM_CORES-1:0][31:0] answer_apply;
  logic [NUM_CORES-1:0] held_q;
  logic [NUM_CORES-1:0][31:0] held_apply_q;
  logic [NUM_CORES-1:0] answer_over_held;
  logic [NUM_CORES-1:0] answer_over_drain;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fence_req[core] = core_req_valid_i[core] && core_req_ready_o[core]
                     && core_req_i[core].op != OP_TRANSLATE;
      fence_answer[core] = core_resp_valid_o[core] && fence_open_q[core][core_resp_o[core].id];
      answer_apply[core] = fence_apply_q[core][core_resp_o[core].id];
      answer_over_held[core] = 1'b0;
      answer_over_drain[core] = 1'b0;
      for (int other = 0; other < NUM_CORES; other++) begin
        answer_over_held[core] |= fence_answer[core] && held_q[other]
                               && held_apply_q[other] <= answer_apply[core];
        answer_over_drain[core] |= fence_answer[core]
            && applies_q - 32'(drain_open_q[other]) <= answer_apply[core];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applies_q      <= '0;
      fence_req_q    <= '0;
      fence_req_id_q <= '0;
      fence_open_q   <= '0;
      fence_apply_q  <= '0;
      held_q         <= '0;
      held_apply_q   <= '0;
    end else begin
      applies_q <= applies_q + 32'(drain_req);
      for (int core = 0; core < NUM_CORES; core++) begin
        fence_req_q[core]    <= {fence_req_q[core][0], fence_req[core]};
        fence_req_id_q[core] <= {fence_req_id_q[core][0], core_req_i[core].id};
        if (fence_req_q[core][1]) begin
          fence_apply_q[core][fence_req_id_q[core][1]] <= applies_q;
        end
        if (core_resp_valid_o[core] && core_resp_ready_i[core]) begin
          fence_open_q[core][core_resp_o[core].id] <= 1'b0;
          held_q[core] <= 1'b0;
        end
        if (fence_req[core]) begin
          fence_open_q[core][core_req_i[core].id] <= 1'b1;
        end
        if (drain_req && resp_wait[core] && !held_q[core] && !fence_answer[core]) begin
          held_q[core]       <= 1'b1;
          held_apply_q[core] <= applies_q;
        end
      end
    end
  end

  // answered only once every translation response held at the fence's edge is accepted, and
  // every slice has reported the drains up to the fence's own
  `DKT_ASSERT(FenceAnswerAfterHeldResponses, answer_over_held == '0)
  `DKT_ASSERT(FenceAnswerAfterDrains, answer_over_drain == '0)

  // shootdown credits, counted as the sender of each link direction sees them
  logic [LINKS-1:0] link_send;
  sdn_flit_t [LINKS-1:0] link_flit;
  logic [LINKS-1:0][SDN_CLASSES-1:0] link_credit;
  logic [LINKS-1:0][SDN_CLASSES-1:0] link_class_sent;
  logic [LINKS-1:0][SDN_CLASSES-1:0][CREDIT_W-1:0] credits_d;
  logic [LINKS-1:0][SDN_CLASSES-1:0][CREDIT_W-1:0] credits_q;

  always_comb begin
    link_send[0]   = up_tx_valid_o;
    link_flit[0]   = up_tx_flit_o;
    link_credit[0] = up_tx_credit_i;
    link_send[1]   = up_rx_valid_i;
    link_flit[1]   = up_rx_flit_i;
    link_credit[1] = up_rx_credit_o;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      link_send[2*child+2]   = down_tx_valid_o[child];
      link_flit[2*child+2]   = down_tx_flit_o[child];
      link_credit[2*child+2] = down_tx_credit_i[child];
      link_send[2*child+3]   = down_rx_valid_i[child];
      link_flit[2*child+3]   = down_rx_flit_i[child];
      link_credit[2*child+3] = down_rx_credit_o[child];
    end
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_link_check
    for (genvar class_index = 0; class_index < SDN_CLASSES; class_index++) begin : g_class
      logic request_class;

      assign request_class = is_request_class(link_flit[link].msg);
      assign link_class_sent[link][class_index] = link_send[link] && (request_class
          ? class_index == SDN_CLASS_REQUEST : class_index == SDN_CLASS_RESPONSE);
      assign credits_d[link][class_index] = credits_q[link][class_index]
          - CREDIT_W'(link_class_sent[link][class_index])
          + CREDIT_W'(link_credit[link][class_index]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credits_q[link][class_index] <= CREDIT_W'(SDN_CREDITS);
        end else begin
          credits_q[link][class_index] <= credits_d[link][class_index];
        end
      end

      // the block is the sender on tx links and returns the credits on rx links
      if (link % 2 == 0) begin : g_tx
        `DKT_ASSERT(SendWithCredit,
                    link_class_sent[link][class_index] |-> credits_q[link][class_index] != '0)
        `DKT_ASSUME(CreditReturned, credits_d[link][class_index] <= CREDIT_W'(SDN_CREDITS))
      end else begin : g_rx
        `DKT_ASSUME(SendWithCredit,
                    link_class_sent[link][class_index] |-> credits_q[link][class_index] != '0)
        `DKT_ASSERT(CreditReturned, credits_d[link][class_index] <= CREDIT_W'(SDN_CREDITS))
      end
    end
    `DKT_ASSERT_KNOWN(LinkValidKnown, link_send[link])
    `DKT_ASSERT_KNOWN(LinkCreditKnown, link_credit[link])
  end
`endif

endmodule
