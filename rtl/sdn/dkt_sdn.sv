`include "dkt_assert.svh"

module dkt_sdn
  import dkt_pkg::*;
(
  input logic   clk_i,
  input logic   rst_ni,
  input strap_t strap_i,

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
  input  logic       va_probe_valid_i,
  input  logic       gpa_probe_valid_i,

  // probe progress of the sram arrays
  input logic l2_probe_ready_i,
  input logic l2_probe_done_i,
  input logic gtlb_probe_ready_i,
  input logic gtlb_probe_done_i,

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

  localparam int unsigned SOURCES = NUM_CORES + 1;
  localparam int unsigned RETRY_SOURCE = NUM_CORES;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned PARK_DEPTH = 4;
  localparam int unsigned WAIT_DEPTH = 8;
  localparam int unsigned RETRY_GAP = 16;
  localparam int unsigned RETRY_GAP_W = $clog2(RETRY_GAP);

  typedef struct packed {
    logic [CORE_W-1:0] core;
    fence_req_t fence;
  } fence_entry_t;

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [REQ_ID_W-1:0] id;
  } fence_owner_t;

  localparam int unsigned ENTRY_W = $bits(fence_entry_t);
  localparam int unsigned OWNER_W = $bits(fence_owner_t);

  // the id, the broadcast bit and the rs1 bits above the page are not part of the command
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fence_cmd_t decode(fence_req_t fence);
    fence_cmd_t cmd;
    cmd = '0;
    if (fence.op == OP_HFENCE_GVMA) begin
      cmd.virt = 1'b1;
      cmd.all_vmid = fence.rs2_x0;
      cmd.vmid = fence.rs2[VMID_W-1:0];
      cmd.all_asid = 1'b1;
      cmd.kind = fence.rs1_x0 ? FENCE_VS_G_EPOCH : FENCE_GPA_PROBE;
      cmd.page = fence.rs1[GPPN_W+PAGE_OFFSET_W-3:PAGE_OFFSET_W-2];
    end else begin
      // sfence.vma with V clear fences the host's own contexts
      cmd.virt = fence.op == OP_HFENCE_VVMA || fence.virt;
      cmd.vmid = cmd.virt ? fence.vmid : '0;
      cmd.all_asid = fence.rs2_x0;
      cmd.asid = fence.rs2;
      cmd.page = fence.rs1[VPN_W+PAGE_OFFSET_W-1:PAGE_OFFSET_W];
      if (!fence.rs1_x0) begin
        cmd.kind = FENCE_VA_PROBE;
      end else if (fence.rs2_x0) begin
        cmd.kind = FENCE_VS_EPOCH;
      end else begin
        cmd.kind = FENCE_CTX_EPOCH;
      end
    end
    return cmd;
  endfunction

  function automatic logic needs_l2_probe(fence_req_t fence);
    return fence.op != OP_HFENCE_GVMA && !fence.rs1_x0;
  endfunction

  function automatic logic needs_g_probe(fence_req_t fence);
    return fence.op == OP_HFENCE_GVMA && !fence.rs1_x0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  fence_owner_t l2_wait_owner;
  logic [$clog2(WAIT_DEPTH+1)-1:0] l2_wait_count;
  logic g_wait_push;
  logic g_wait_push_ready;
  logic g_wait_valid;
  fence_owner_t g_wait_owner;
  logic [$clog2(WAIT_DEPTH+1)-1:0] g_wait_count;

  // fence pipeline
  logic stage1_valid_q;
  fence_entry_t stage1_entry_q;
  fence_cmd_t stage1_cmd_q;
  logic stage2_valid_q;
  fence_entry_t stage2_entry_q;

  logic [RETRY_GAP_W-1:0] retry_wait_q;
  logic [RETRY_GAP_W-1:0] retry_wait_d;

  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_pending_q;
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_pending_d;

  // eligibility and grant
  logic [SOURCES-1:0] source_valid;
  fence_req_t [SOURCES-1:0] source_fence;
  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_index;
  logic grant_found;
  logic park_room;
  logic l2_room;
  logic g_room;

  // the two fences in flight may both end up parked
  logic [1:0] in_flight;
  assign in_flight = {1'b0, stage1_valid_q} + {1'b0, stage2_valid_q};
  assign park_room = 32'(park_count) + 32'(in_flight) < PARK_DEPTH;
  assign l2_room = l2_probe_ready_i && 32'(l2_wait_count) + 32'(in_flight) < WAIT_DEPTH;
  assign g_room = gtlb_probe_ready_i && 32'(g_wait_count) + 32'(in_flight) < WAIT_DEPTH;

  always_comb begin
    for (int source = 0; source < NUM_CORES; source++) begin
      source_valid[source] = fence_valid_i[source];
      source_fence[source] = fence_i[source];
    end
    source_valid[RETRY_SOURCE] = park_valid && retry_wait_q == '0;
    source_fence[RETRY_SOURCE] = park_entry.fence;

    for (int source = 0; source < SOURCES; source++) begin
      eligible[source] = source_valid[source]
          && (source == RETRY_SOURCE || park_room)
          && (!needs_l2_probe(source_fence[source]) || l2_room)
          && (!needs_g_probe(source_fence[source]) || g_room);
    end
  end

  dkt_rr_arb #(
    .WIDTH(SOURCES)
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
        stage1_entry_q.core  <= grant_index == SOURCE_W'(RETRY_SOURCE) ?
            park_entry.core : grant_index[CORE_W-1:0];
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
  assign park_push = stage2_valid_q && cmd_blocked_i;
  assign park_push_entry = stage2_entry_q;
  assign l2_wait_push = stage2_valid_q && !cmd_blocked_i && va_probe_valid_i;
  assign g_wait_push = stage2_valid_q && !cmd_blocked_i && gpa_probe_valid_i;

  dkt_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(PARK_DEPTH)
  ) u_park (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (park_push),
    .in_ready_o (park_push_ready),
    .in_data_i  (park_push_entry),
    .out_valid_o(park_valid),
    .out_ready_i(park_pop),
    .out_data_o (park_entry),
    .count_o    (park_count)
  );

  dkt_fifo #(
    .WIDTH(OWNER_W),
    .DEPTH(WAIT_DEPTH)
  ) u_l2_wait (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (l2_wait_push),
    .in_ready_o (l2_wait_push_ready),
    .in_data_i  ({stage2_entry_q.core, stage2_entry_q.fence.id}),
    .out_valid_o(l2_wait_valid),
    .out_ready_i(l2_probe_done_i),
    .out_data_o (l2_wait_owner),
    .count_o    (l2_wait_count)
  );

  dkt_fifo #(
    .WIDTH(OWNER_W),
    .DEPTH(WAIT_DEPTH)
  ) u_g_wait (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (g_wait_push),
    .in_ready_o (g_wait_push_ready),
    .in_data_i  ({stage2_entry_q.core, stage2_entry_q.fence.id}),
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

  // completion, one response per core and cycle
  logic [NUM_CORES-1:0][NUM_REQ_IDS-1:0] done_grant;
  logic [NUM_CORES-1:0][REQ_ID_W-1:0] done_index;
  logic [NUM_CORES-1:0] done_found;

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
    if (stage2_valid_q && !cmd_blocked_i && !va_probe_valid_i && !gpa_probe_valid_i) begin
      done_pending_d[stage2_entry_q.core][stage2_entry_q.fence.id] = 1'b1;
    end
    if (l2_probe_done_i && l2_wait_valid) begin
      done_pending_d[l2_wait_owner.core][l2_wait_owner.id] = 1'b1;
    end
    if (gtlb_probe_done_i && g_wait_valid) begin
      done_pending_d[g_wait_owner.core][g_wait_owner.id] = 1'b1;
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

  // tree links stay idle until the tree protocol is built
  assign up_tx_valid_o = 1'b0;
  assign up_tx_flit_o = '0;
  assign up_rx_credit_o = '0;
  assign down_tx_valid_o = '0;
  assign down_tx_flit_o = '0;
  assign down_rx_credit_o = '0;

  logic unused_tree;
  assign unused_tree = ^{strap_i, up_tx_credit_i, up_rx_valid_i, up_rx_flit_i, down_tx_credit_i,
                         down_rx_valid_i, down_rx_flit_i, cmd_status_valid_i};

  `DKT_ASSERT(StatusWithStage2, stage2_valid_q == cmd_status_valid_i)
  `DKT_ASSERT(ParkNeverOverflows, !park_push || park_push_ready)
  `DKT_ASSERT(L2WaitNeverOverflows, !l2_wait_push || l2_wait_push_ready)
  `DKT_ASSERT(GWaitNeverOverflows, !g_wait_push || g_wait_push_ready)
  `DKT_ASSERT(L2DoneHasOwner, !l2_probe_done_i || l2_wait_valid)
  `DKT_ASSERT(GDoneHasOwner, !gtlb_probe_done_i || g_wait_valid)
  `DKT_ASSERT(OneProbeKind, !(va_probe_valid_i && gpa_probe_valid_i))
  `DKT_ASSERT(OneGrant, $onehot0(grant))
  `DKT_ASSERT_KNOWN(DoneKnown, fence_done_o)
  `DKT_ASSERT_KNOWN(ReadyKnown, fence_ready_o)

endmodule
