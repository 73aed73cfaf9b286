`include "dkt_assert.svh"

module dkt_l1_resp
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // hit pipeline
  input  logic       pipe_valid_i,
  input  core_resp_t pipe_resp_i,
  output logic       pipe_taken_o,

  // miss slots
  input  logic       [L1_SLOTS-1:0] slot_valid_i,
  output logic       [L1_SLOTS-1:0] slot_grant_o,
  output logic                      slot_taken_o,
  input  core_resp_t                slot_resp_i,

  // fence completions
  input logic                fence_done_i,
  input logic [REQ_ID_W-1:0] fence_done_id_i,

  // core response
  output logic       core_resp_valid_o,
  input  logic       core_resp_ready_i,
  output core_resp_t core_resp_o,

  // fence drains
  input  logic drain_req_i,
  output logic drain_done_o
);

  localparam int unsigned DRAIN_INDEX_W = $clog2(DRAIN_DEPTH);
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam logic [DRAIN_INDEX_W-1:0] DRAIN_LAST = DRAIN_INDEX_W'(DRAIN_DEPTH - 1);
  localparam int unsigned RESP_GROUPS = 3;

  logic       [         NUM_REQ_IDS-1:0] fence_pending_d;
  logic       [         NUM_REQ_IDS-1:0] fence_pending_q;
  logic       [         NUM_REQ_IDS-1:0] fence_set;
  logic       [         NUM_REQ_IDS-1:0] pick_grant;
  logic       [            REQ_ID_W-1:0] pick_index;
  logic                                  pick_found;
  logic                                  fence_load;
  logic                                  fence_taken;
  logic                                  fence_out_valid_q;
  logic       [            REQ_ID_W-1:0] fence_out_id_q;
  core_resp_t                            fence_resp;

  logic       [        RESP_SOURCES-1:0] request;
  logic       [        RESP_SOURCES-1:0] arb_request;
  logic       [        RESP_SOURCES-1:0] grant;
  logic       [$clog2(RESP_SOURCES)-1:0] grant_index;
  logic       [$clog2(RESP_SOURCES)-1:0] lock_index_q;
  logic                                  lock_q;
  logic                                  found;
  logic                                  taken;
  logic       [         RESP_GROUPS-1:0] group_select;
  core_resp_t [         RESP_GROUPS-1:0] group_resp;

  logic                                  drain_new_q;
  logic                                  drain_held_q;
  logic                                  drain_new_port;
  logic                                  drain_new_pipe;
  logic                                  drain_new_done;
  logic                                  drain_head_port;
  logic                                  drain_head_pipe;
  logic                                  drain_head_done;
  logic                                  drain_push;
  logic       [         DRAIN_DEPTH-1:0] wait_port_q;
  logic       [         DRAIN_DEPTH-1:0] wait_pipe_q;
  logic       [       DRAIN_INDEX_W-1:0] drain_head_q;
  logic       [       DRAIN_INDEX_W-1:0] drain_tail_q;
  logic       [       DRAIN_COUNT_W-1:0] drain_count_q;

  // fence completions wait in a per-id bit vector, the pulse is never refused
  assign fence_set = fence_done_i ? NUM_REQ_IDS'(1) << fence_done_id_i : '0;

  dkt_find_first #(
    .WIDTH(NUM_REQ_IDS)
  ) u_fence_pick (
    .req_i  (fence_pending_q),
    .grant_o(pick_grant),
    .index_o(pick_index),
    .found_o(pick_found)
  );

  assign fence_taken = taken && grant[SOURCE_FENCE];
  assign fence_load = pick_found && (!fence_out_valid_q || fence_taken);
  assign fence_pending_d = (fence_pending_q & ~(fence_load ? pick_grant : '0)) | fence_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_pending_q   <= '0;
      fence_out_valid_q <= 1'b0;
      fence_out_id_q    <= '0;
    end else begin
      fence_pending_q <= fence_pending_d;
      if (fence_load) begin
        fence_out_valid_q <= 1'b1;
        fence_out_id_q    <= pick_index;
      end else if (fence_taken) begin
        fence_out_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    fence_resp = '0;
    fence_resp.id = fence_out_id_q;
    fence_resp.status = RESP_OK;
  end

  // round robin over the sources, held while the core stalls
  assign request = {fence_out_valid_q, slot_valid_i, pipe_valid_i};
  assign arb_request = lock_q ? RESP_SOURCES'(1) << lock_index_q : request;

  dkt_rr_arb #(
    .WIDTH(RESP_SOURCES)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_request),
    .advance_i(taken),
    .grant_o  (grant),
    .index_o  (grant_index),
    .found_o  (found)
  );

  assign taken = found && core_resp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q       <= 1'b0;
      lock_index_q <= '0;
    end else begin
      lock_q       <= found && !core_resp_ready_i;
      lock_index_q <= grant_index;
    end
  end

  assign pipe_taken_o  = taken && grant[SOURCE_PIPE];
  assign slot_grant_o  = grant[SOURCE_SLOT+:L1_SLOTS];
  assign slot_taken_o  = taken;

  // response select
  assign group_select  = {grant[SOURCE_FENCE], slot_grant_o != '0, grant[SOURCE_PIPE]};
  assign group_resp[0] = pipe_resp_i;
  assign group_resp[1] = slot_resp_i;
  assign group_resp[2] = fence_resp;

  dkt_l1_onehot_mux #(
    .data_t(core_resp_t),
    .COUNT (RESP_GROUPS)
  ) u_resp_mux (
    .select_i(group_select),
    .data_i  (group_resp),
    .data_o  (core_resp_o)
  );

  assign core_resp_valid_o = found;

  // fence drains
  // A drain waits for the response held on the port at its edge and for the hit that the second
  // stage holds just after it. Each of the two is the next of its kind to be taken, so one take
  // clears that bit in every queued drain.
  assign drain_new_port = drain_held_q && !taken;
  assign drain_new_pipe = pipe_valid_i && !pipe_taken_o;
  assign drain_head_port = wait_port_q[drain_head_q] && !taken;
  assign drain_head_pipe = wait_pipe_q[drain_head_q] && !pipe_taken_o;
  assign drain_head_done = drain_count_q != '0 && !drain_head_port && !drain_head_pipe;
  assign drain_new_done = drain_count_q == '0 && drain_new_q && !drain_new_port && !drain_new_pipe;
  assign drain_push = drain_new_q && !drain_new_done;
  assign drain_done_o = drain_head_done || drain_new_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_new_q   <= 1'b0;
      drain_held_q  <= 1'b0;
      wait_port_q   <= '0;
      wait_pipe_q   <= '0;
      drain_head_q  <= '0;
      drain_tail_q  <= '0;
      drain_count_q <= '0;
    end else begin
      drain_new_q  <= drain_req_i;
      drain_held_q <= found && !core_resp_ready_i;
      wait_port_q  <= taken ? '0 : wait_port_q;
      wait_pipe_q  <= pipe_taken_o ? '0 : wait_pipe_q;
      if (drain_push) begin
        wait_port_q[drain_tail_q] <= drain_new_port;
        wait_pipe_q[drain_tail_q] <= drain_new_pipe;
        drain_tail_q <= drain_tail_q == DRAIN_LAST ? '0 : drain_tail_q + 1'b1;
      end
      if (drain_head_done) begin
        drain_head_q <= drain_head_q == DRAIN_LAST ? '0 : drain_head_q + 1'b1;
      end
      drain_count_q <= drain_count_q + DRAIN_COUNT_W'(drain_push) - DRAIN_COUNT_W'(drain_head_done);
    end
  end

  `DKT_ASSERT(RespHeld, core_resp_valid_o && !core_resp_ready_i |=> core_resp_valid_o && $stable
                        (core_resp_o))
  `DKT_ASSERT(LockedSourceWaits, lock_q |-> request[lock_index_q])
  `DKT_ASSERT(
      FenceDoneNew,
      fence_done_i |-> !fence_pending_q[fence_done_id_i] && !(fence_out_valid_q && fence_out_id_q == fence_done_id_i))
  `DKT_ASSERT_KNOWN(FenceDoneKnown, fence_done_i)
  `DKT_ASSERT(FenceDoneIdKnown, fence_done_i |-> !$isunknown(fence_done_id_i))
  `DKT_ASSERT_KNOWN(RespValidKnown, core_resp_valid_o)
  `DKT_ASSERT(RespKnown, core_resp_valid_o |-> !$isunknown(core_resp_o))
  `DKT_ASSERT_KNOWN(DrainReqKnown, drain_req_i)
  `DKT_ASSERT_KNOWN(DrainDoneKnown, drain_done_o)
  `DKT_ASSERT(DrainRoom,
              drain_push |-> drain_count_q != DRAIN_COUNT_W'(DRAIN_DEPTH) || drain_head_done)

  // drain requests against their answers
`ifndef SYNTHESIS
  logic [DRAIN_COUNT_W:0] drain_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_open_q <= '0;
    end else begin
      drain_open_q <= drain_open_q + (DRAIN_COUNT_W + 1)'(drain_req_i)
                    - (DRAIN_COUNT_W + 1)'(drain_done_o);
    end
  end

  // The response held on the port at a drain's edge must be accepted before that drain, or a
  // later one, is reported done. Drains are numbered as requested, and they finish in order.
  logic [31:0] drains_requested_q;
  logic [31:0] drains_done_q;
  logic port_held_q;
  logic [31:0] port_held_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drains_requested_q <= '0;
      drains_done_q <= '0;
      port_held_q <= 1'b0;
      port_held_drain_q <= '0;
    end else begin
      drains_requested_q <= drains_requested_q + 32'(drain_req_i);
      drains_done_q <= drains_done_q + 32'(drain_done_o);
      if (core_resp_valid_o && core_resp_ready_i) begin
        port_held_q <= 1'b0;
      end else if (drain_req_i && core_resp_valid_o && !port_held_q) begin
        port_held_q <= 1'b1;
        port_held_drain_q <= drains_requested_q;
      end
    end
  end

  `DKT_ASSERT(
      HeldAcceptedBeforeDrainDone,
      drain_done_o && port_held_q |-> core_resp_ready_i || drains_done_q < port_held_drain_q)
  `DKT_ASSERT(DrainDoneHasRequest, drain_done_o |-> drain_open_q != '0)
  `DKT_ASSERT(DrainDepth, drain_open_q <= (DRAIN_COUNT_W + 1)'(DRAIN_DEPTH))
  `DKT_ASSERT(
      DrainQueueMatches,
      drain_open_q == (DRAIN_COUNT_W + 1)'(drain_count_q) + (DRAIN_COUNT_W + 1)'(drain_new_q))
`endif

endmodule
