`include "dkt_assert.svh"

module dkt_sdn
  import dkt_pkg::*;
  import dkt_sdn_pkg::*;
(
  input logic   clk_i,
  input logic   rst_ni,
  input strap_t strap_i,
  input logic   restart_hold_i,

  // fences from the slices
  input  logic       [NUM_CORES-1:0]               fence_valid_i,
  output logic       [NUM_CORES-1:0]               fence_ready_o,
  input  fence_req_t [NUM_CORES-1:0]               fence_i,
  output logic       [NUM_CORES-1:0]               fence_done_o,
  output logic       [NUM_CORES-1:0][REQ_ID_W-1:0] fence_done_id_o,

  // context tables
  output logic       cmd_valid_o,
  output fence_cmd_t cmd_o,
  input  logic       cmd_status_valid_i,
  input  logic       cmd_blocked_i,
  input  logic       evict_pending_i,
  input  logic       va_probe_valid_i,
  input  logic       gpa_probe_valid_i,

  // probe progress of the sram arrays
  input logic l2_probe_ready_i,
  input logic l2_probe_done_i,
  input logic gtlb_probe_ready_i,
  input logic gtlb_probe_done_i,

  // responses formed before each applied fence
  output logic                 drain_req_o,
  input  logic [NUM_CORES-1:0] drain_done_i,

  // tree link toward the parent
  output logic                        up_tx_valid_o,
  output sdn_flit_t                   up_tx_flit_o,
  input  logic      [SDN_CLASSES-1:0] up_tx_credit_i,
  input  logic                        up_rx_valid_i,
  input  sdn_flit_t                   up_rx_flit_i,
  output logic      [SDN_CLASSES-1:0] up_rx_credit_o,

  // tree links toward the children
  output logic      [NUM_CHILDREN-1:0]                  down_tx_valid_o,
  output sdn_flit_t [NUM_CHILDREN-1:0]                  down_tx_flit_o,
  input  logic      [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_tx_credit_i,
  input  logic      [NUM_CHILDREN-1:0]                  down_rx_valid_i,
  input  sdn_flit_t [NUM_CHILDREN-1:0]                  down_rx_flit_i,
  output logic      [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit_o
);

  localparam int unsigned SOURCE_W = $clog2(FENCE_SOURCES);
  localparam int unsigned RETRY_GAP_W = $clog2(RETRY_GAP);
  localparam int unsigned DRAIN_INDEX_W = $clog2(DRAIN_DEPTH);
  localparam int unsigned ENTRY_W = $bits(fence_entry_t);
  localparam int unsigned OWNER_W = $bits(fence_owner_t);

  // parked fences, blocked on an epoch floor
  logic park_push;
  logic park_push_ready;
  fence_entry_t park_push_entry;
  logic park_valid;
  logic park_pop;
  fence_entry_t park_entry;
  logic [$clog2(PARK_DEPTH+1)-1:0] park_count;

  // fences waiting for their sram probes
  logic l2_wait_push;
  logic l2_wait_push_ready;
  logic l2_wait_valid;
  logic [DRAIN_INDEX_W-1:0] l2_wait_owner;
  logic [$clog2(WAIT_DEPTH+1)-1:0] l2_wait_count;
  logic g_wait_push;
  logic g_wait_push_ready;
  logic g_wait_valid;
  logic [DRAIN_INDEX_W-1:0] g_wait_owner;
  logic [$clog2(WAIT_DEPTH+1)-1:0] g_wait_count;

  // fence pipeline
  logic stage1_valid_q;
  fence_entry_t stage1_entry_q;
  fence_cmd_t stage1_cmd_q;
  logic stage2_valid_q;
  fence_entry_t stage2_entry_q;
  logic [1:0] in_flight;
  logic apply;
  logic [RETRY_GAP_W-1:0] retry_wait_d;
  logic [RETRY_GAP_W-1:0] retry_wait_q;

  // completion
  logic [DRAIN_INDEX_W-1:0] drain_index;
  logic [$clog2(DRAIN_DEPTH+1)-1:0] drain_count;
  logic [DRAIN_DEPTH-1:0] probe_mark;
  logic report;
  fence_owner_t report_owner;
  logic local_report;
  logic tree_report;
  logic own_report;

  // eligibility and grant
  logic [FENCE_SOURCES-1:0] source_valid;
  fence_req_t [FENCE_SOURCES-1:0] source_fence;
  logic [FENCE_SOURCES-1:0] eligible;
  logic [FENCE_SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_index;
  logic grant_found;
  logic park_room;
  logic l2_room;
  logic g_room;
  logic drain_room;
  fence_owner_t [FENCE_SOURCES-1:0] source_owner;

  // tree side
  logic hold;
  logic tag_free;
  logic [SDN_TAG_W-1:0] tag;
  logic tree_valid;
  fence_req_t tree_fence;
  logic [TRACK_SLOT_W-1:0] tree_slot;
  logic bcast_grant;
  logic tree_pop;
  logic answer;
  logic [CORE_W-1:0] answer_core;
  logic [REQ_ID_W-1:0] answer_id;

  // fence responses
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_pending_d;
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_pending_q;
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_grant;
  logic [NUM_CORES-1:0][REQ_ID_W-1:0] done_index;
  logic [NUM_CORES-1:0] done_found;

  // the two fences in flight may both end up parked
  assign in_flight = {1'b0, stage1_valid_q} + {1'b0, stage2_valid_q};
  assign park_room = 32'(park_count) + 32'(in_flight) < PARK_DEPTH;
  assign drain_room = 32'(drain_count) + 32'(in_flight) < DRAIN_DEPTH;
  assign l2_room = l2_probe_ready_i && 32'(l2_wait_count) + 32'(in_flight) < WAIT_DEPTH;
  assign g_room = gtlb_probe_ready_i && 32'(g_wait_count) + 32'(in_flight) < WAIT_DEPTH;

  // new core fences wait while a walk is at its restart limit anywhere in the tree
  always_comb begin
    for (int source = 0; source < NUM_CORES; source++) begin
      source_valid[source] = fence_valid_i[source] && !hold
          && (!fence_i[source].broadcast || tag_free);
      source_fence[source] = fence_i[source];
      source_owner[source] = '{
          kind: fence_i[source].broadcast ? OWNER_OWN : OWNER_LOCAL,
          core: CORE_W'(source),
          id: fence_i[source].id,
          slot: fence_i[source].broadcast ? TRACK_SLOT_W'(tag) : '0
      };
    end
    source_valid[RETRY_SOURCE] = park_valid && retry_wait_q == '0;
    source_fence[RETRY_SOURCE] = park_entry.fence;
    source_owner[RETRY_SOURCE] = park_entry.owner;
    source_valid[TREE_SOURCE]  = tree_valid;
    source_fence[TREE_SOURCE]  = tree_fence;
    source_owner[TREE_SOURCE]  = '{kind: OWNER_TREE, core: '0, id: '0, slot: tree_slot};

    for (int source = 0; source < FENCE_SOURCES; source++) begin
      eligible[source] = source_valid[source]
          && (source == RETRY_SOURCE || park_room)
          && drain_room && !evict_pending_i
          && (!needs_l2_probe(source_fence[source]) || l2_room) &&
          (!needs_g_probe(source_fence[source]) || g_room);
    end
  end

  dkt_rr_arb #(
    .WIDTH(FENCE_SOURCES)
  ) u_grant (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (eligible),
    .advance_i(grant_found),
    .grant_o  (grant),
    .index_o  (grant_index),
    .found_o  (grant_found)
  );

  assign fence_ready_o = grant[NUM_CORES-1:0];
  assign park_pop = grant[RETRY_SOURCE];
  assign bcast_grant = (grant[NUM_CORES-1:0] & broadcast_bits(fence_i)) != '0;
  assign tree_pop = grant[TREE_SOURCE];

  // stage 1: decode, cams searched in dkt_ctx
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_entry_q <= '0;
      stage1_cmd_q   <= '0;
      stage2_valid_q <= 1'b0;
      stage2_entry_q <= '0;
    end else begin
      stage1_valid_q <= grant_found;
      if (grant_found) begin
        stage1_entry_q.fence <= source_fence[grant_index];
        stage1_entry_q.owner <= source_owner[grant_index];
        stage1_cmd_q         <= decode(source_fence[grant_index]);
      end
      stage2_valid_q <= stage1_valid_q;
      if (stage1_valid_q) begin
        stage2_entry_q <= stage1_entry_q;
      end
    end
  end

  assign cmd_valid_o = stage1_valid_q;
  assign cmd_o = stage1_cmd_q;

  // stage 2: applied, parked, or waiting for probes
  assign apply = stage2_valid_q && !cmd_blocked_i;
  assign drain_req_o = apply;
  assign park_push = stage2_valid_q && cmd_blocked_i;
  assign park_push_entry = stage2_entry_q;
  assign l2_wait_push = apply && va_probe_valid_i;
  assign g_wait_push = apply && gpa_probe_valid_i;

  dkt_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(PARK_DEPTH)
  ) u_park (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (park_push),
    .in_ready_o (park_push_ready),
    .in_data_i  (park_push_entry),
    .out_valid_o(park_valid),
    .out_ready_i(park_pop),
    .out_data_o (park_entry),
    .count_o    (park_count)
  );

  dkt_fifo #(
    .WIDTH(DRAIN_INDEX_W),
    .DEPTH(WAIT_DEPTH)
  ) u_l2_wait (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (l2_wait_push),
    .in_ready_o (l2_wait_push_ready),
    .in_data_i  (drain_index),
    .out_valid_o(l2_wait_valid),
    .out_ready_i(l2_probe_done_i),
    .out_data_o (l2_wait_owner),
    .count_o    (l2_wait_count)
  );

  dkt_fifo #(
    .WIDTH(DRAIN_INDEX_W),
    .DEPTH(WAIT_DEPTH)
  ) u_g_wait (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (g_wait_push),
    .in_ready_o (g_wait_push_ready),
    .in_data_i  (drain_index),
    .out_valid_o(g_wait_valid),
    .out_ready_i(gtlb_probe_done_i),
    .out_data_o (g_wait_owner),
    .count_o    (g_wait_count)
  );

  // retry pacing
  always_comb begin
    retry_wait_d = retry_wait_q;
    if (park_push) begin
      retry_wait_d = RETRY_GAP_W'(RETRY_GAP - 1);
    end else if (retry_wait_q != '0) begin
      retry_wait_d = retry_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wait_q <= '0;
    end else begin
      retry_wait_q <= retry_wait_d;
    end
  end

  // probe completion, in order per array
  always_comb begin
    probe_mark = '0;
    if (l2_probe_done_i && l2_wait_valid) begin
      probe_mark[l2_wait_owner] = 1'b1;
    end
    if (gtlb_probe_done_i && g_wait_valid) begin
      probe_mark[g_wait_owner] = 1'b1;
    end
  end

  // an applied fence completes once every slice has drained it and its probes are done
  dkt_sdn_drain #(
    .OWNER_W(OWNER_W)
  ) u_drain (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (apply),
    .alloc_owner_i (stage2_entry_q.owner),
    .alloc_probe_i (va_probe_valid_i || gpa_probe_valid_i),
    .alloc_index_o (drain_index),
    .count_o       (drain_count),
    .probe_done_i  (probe_mark),
    .drain_done_i  (drain_done_i),
    .report_o      (report),
    .report_owner_o(report_owner)
  );

  assign local_report = report && report_owner.kind == OWNER_LOCAL;
  assign tree_report  = report && report_owner.kind == OWNER_TREE;
  assign own_report   = report && report_owner.kind == OWNER_OWN;

  // tree protocol
  dkt_sdn_tree u_tree (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .strap_i          (strap_i),
    .restart_hold_i   (restart_hold_i),
    .bcast_valid_i    (bcast_grant),
    .bcast_core_i     (grant_index[CORE_W-1:0]),
    .bcast_fence_i    (source_fence[grant_index]),
    .tag_free_o       (tag_free),
    .tag_o            (tag),
    .apply_valid_o    (tree_valid),
    .apply_pop_i      (tree_pop),
    .apply_fence_o    (tree_fence),
    .apply_slot_o     (tree_slot),
    .local_done_i     (tree_report),
    .local_done_slot_i(report_owner.slot),
    .own_done_i       (own_report),
    .own_done_tag_i   (report_owner.slot[SDN_TAG_W-1:0]),
    .answer_o         (answer),
    .answer_core_o    (answer_core),
    .answer_id_o      (answer_id),
    .hold_o           (hold),
    .up_tx_valid_o    (up_tx_valid_o),
    .up_tx_flit_o     (up_tx_flit_o),
    .up_tx_credit_i   (up_tx_credit_i),
    .up_rx_valid_i    (up_rx_valid_i),
    .up_rx_flit_i     (up_rx_flit_i),
    .up_rx_credit_o   (up_rx_credit_o),
    .down_tx_valid_o  (down_tx_valid_o),
    .down_tx_flit_o   (down_tx_flit_o),
    .down_tx_credit_i (down_tx_credit_i),
    .down_rx_valid_i  (down_rx_valid_i),
    .down_rx_flit_i   (down_rx_flit_i),
    .down_rx_credit_o (down_rx_credit_o)
  );

  // fence responses, one per core and cycle
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_done
    dkt_find_first #(
      .WIDTH(NUM_REQ_IDS)
    ) u_done_pick (
      .req_i  (done_pending_q[core]),
      .grant_o(done_grant[core]),
      .index_o(done_index[core]),
      .found_o(done_found[core])
    );
  end

  always_comb begin
    done_pending_d = done_pending_q;
    for (int core = 0; core < NUM_CORES; core++) begin
      done_pending_d[core] = done_pending_d[core] & ~done_grant[core];
    end
    if (local_report) begin
      done_pending_d[report_owner.core][report_owner.id] = 1'b1;
    end
    if (answer) begin
      done_pending_d[answer_core][answer_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pending_q <= '0;
    end else begin
      done_pending_q <= done_pending_d;
    end
  end

  assign fence_done_o = done_found;
  assign fence_done_id_o = done_index;

  `DKT_ASSERT(StatusWithStage2, stage2_valid_q == cmd_status_valid_i)
  `DKT_ASSERT(ParkNeverOverflows, !park_push || park_push_ready)
  `DKT_ASSERT(L2WaitNeverOverflows, !l2_wait_push || l2_wait_push_ready)
  `DKT_ASSERT(GWaitNeverOverflows, !g_wait_push || g_wait_push_ready)
  `DKT_ASSERT(L2DoneHasOwner, !l2_probe_done_i || l2_wait_valid)
  `DKT_ASSERT(GDoneHasOwner, !gtlb_probe_done_i || g_wait_valid)
  `DKT_ASSERT(OneProbeKind, !(va_probe_valid_i && gpa_probe_valid_i))
  `DKT_ASSERT(OneGrant, $onehot0(grant))
  `DKT_ASSERT(HeldCoresNotGranted, !hold || grant[NUM_CORES-1:0] == '0)
  `DKT_ASSERT(NoGrantForEviction, !evict_pending_i || !grant_found)
  `DKT_ASSERT(LocalDoneNotPending,
              !local_report || !done_pending_q[report_owner.core][report_owner.id])
  `DKT_ASSERT(AnswerNotPending, !answer || !done_pending_q[answer_core][answer_id])
  `DKT_ASSERT(
      AnswerAndLocalDiffer,
      !(answer && local_report && report_owner.core == answer_core && report_owner.id == answer_id))
  `DKT_ASSERT_KNOWN(DoneKnown, fence_done_o)
  `DKT_ASSERT_KNOWN(ReadyKnown, fence_ready_o)

endmodule
