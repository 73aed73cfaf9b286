`include "dkt_assert.svh"

module dkt_sdn_tree
  import dkt_pkg::*;
  import dkt_sdn_pkg::*;
(
  input logic   clk_i,
  input logic   rst_ni,
  input strap_t strap_i,
  input logic   restart_hold_i,

  // broadcast fence granted from a core
  input  logic                       bcast_valid_i,
  input  logic       [   CORE_W-1:0] bcast_core_i,
  input  fence_req_t                 bcast_fence_i,
  output logic                       tag_free_o,
  output logic       [SDN_TAG_W-1:0] tag_o,

  // tree applies waiting for the fence grant
  output logic                          apply_valid_o,
  input  logic                          apply_pop_i,
  output fence_req_t                    apply_fence_o,
  output logic       [TRACK_SLOT_W-1:0] apply_slot_o,

  // local completion
  input logic                    local_done_i,
  input logic [TRACK_SLOT_W-1:0] local_done_slot_i,
  input logic                    own_done_i,
  input logic [   SDN_TAG_W-1:0] own_done_tag_i,

  // broadcast fence done at its origin
  output logic                answer_o,
  output logic [  CORE_W-1:0] answer_core_o,
  output logic [REQ_ID_W-1:0] answer_id_o,

  output logic hold_o,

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

  localparam int unsigned ORDER_SOURCES = NUM_CHILDREN + 1;
  localparam int unsigned OWN_SOURCE = 0;

  // straps
  logic root;
  logic [NUM_CHILDREN-1:0] present;

  // links
  logic up_req_valid;
  logic up_req_pop;
  sdn_flit_t up_req_flit;
  logic up_rsp_valid;
  sdn_flit_t up_rsp_flit;
  logic up_tx_rsp_valid;
  logic up_tx_rsp_ready;
  sdn_flit_t up_tx_rsp_flit;
  logic up_tx_req_valid;
  logic up_tx_req_ready;
  sdn_flit_t up_tx_req_flit;

  logic [NUM_CHILDREN-1:0] down_req_valid;
  logic [NUM_CHILDREN-1:0] down_req_pop;
  sdn_flit_t [NUM_CHILDREN-1:0] down_req_flit;
  logic [NUM_CHILDREN-1:0] down_rsp_valid;
  sdn_flit_t [NUM_CHILDREN-1:0] down_rsp_flit;
  logic [NUM_CHILDREN-1:0] down_tx_rsp_valid;
  logic [NUM_CHILDREN-1:0] down_tx_rsp_ready;
  sdn_flit_t [NUM_CHILDREN-1:0] down_tx_rsp_flit;
  logic [NUM_CHILDREN-1:0] down_tx_req_valid;
  logic [NUM_CHILDREN-1:0] down_tx_req_ready;
  sdn_flit_t [NUM_CHILDREN-1:0] down_tx_req_flit;

  // tags
  logic [SDN_TAGS-1:0] tag_busy_q;
  logic [SDN_TAGS-1:0] own_complete_q;
  tag_owner_t [SDN_TAGS-1:0] tag_owner_q;
  logic [SDN_TAGS-1:0] unused_tag_grant;
  logic track_answer;
  logic [SDN_TAG_W-1:0] track_answer_tag;

  // own requests
  logic own_valid;
  logic own_pop;
  logic own_push_ready;
  sdn_flit_t own_flit;
  logic [$clog2(SDN_TAGS+1)-1:0] unused_own_count;

  // order at the root
  logic [ORDER_SOURCES-1:0] order_valid;
  sdn_flit_t [ORDER_SOURCES-1:0] order_flit;
  logic [ORDER_SOURCES-1:0] order_grant;
  logic [$clog2(ORDER_SOURCES)-1:0] order_index;
  logic order_found;
  logic order_fire;

  // apply stage
  logic source_valid;
  sdn_flit_t source_flit;
  logic source_own;
  logic apply_room;
  logic apply_push_ready;
  logic apply_fire;
  logic track_full;
  logic [TRACK_SLOT_W-1:0] track_slot;
  logic [$clog2(APPLY_DEPTH+1)-1:0] unused_apply_count;
  apply_entry_t apply_entry;
  apply_entry_t apply_push;

  // acks and dones
  logic ack_valid;
  logic ack_ready;
  sdn_flit_t ack_flit;
  logic [NUM_CHILDREN-1:0] done_valid;
  logic [NUM_CHILDREN-1:0] done_ready;
  sdn_flit_t [NUM_CHILDREN-1:0] done_flit;
  logic [NUM_CHILDREN-1:0] child_ack;
  logic parent_done;

  // restart hold
  logic [NUM_CHILDREN-1:0] child_hold_valid;
  logic [NUM_CHILDREN-1:0] child_hold;
  logic hold_up_valid;
  logic hold_up_ready;
  logic hold_up;
  logic [NUM_CHILDREN-1:0] hold_down_valid;
  logic [NUM_CHILDREN-1:0] hold_down_ready;
  logic hold_down;

  assign root = strap_i.root;
  assign present = strap_i.child_present;

  // links
  dkt_sdn_link_rx #(
    .REQ_MSG(SDN_MSG_APPLY),
    .RSP_MSG(SDN_MSG_DONE)
  ) u_up_rx (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (!root),
    .rx_valid_i (up_rx_valid_i),
    .rx_flit_i  (up_rx_flit_i),
    .rx_credit_o(up_rx_credit_o),
    .req_valid_o(up_req_valid),
    .req_pop_i  (up_req_pop),
    .req_flit_o (up_req_flit),
    .rsp_valid_o(up_rsp_valid),
    .rsp_flit_o (up_rsp_flit)
  );

  dkt_sdn_link_tx u_up_tx (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (!root),
    .rsp_valid_i(up_tx_rsp_valid),
    .rsp_ready_o(up_tx_rsp_ready),
    .rsp_flit_i (up_tx_rsp_flit),
    .req_valid_i(up_tx_req_valid),
    .req_ready_o(up_tx_req_ready),
    .req_flit_i (up_tx_req_flit),
    .tx_valid_o (up_tx_valid_o),
    .tx_flit_o  (up_tx_flit_o),
    .tx_credit_i(up_tx_credit_i)
  );

  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_down
    dkt_sdn_link_rx #(
      .REQ_MSG(SDN_MSG_REQUEST),
      .RSP_MSG(SDN_MSG_ACK)
    ) u_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (present[child]),
      .rx_valid_i (down_rx_valid_i[child]),
      .rx_flit_i  (down_rx_flit_i[child]),
      .rx_credit_o(down_rx_credit_o[child]),
      .req_valid_o(down_req_valid[child]),
      .req_pop_i  (down_req_pop[child]),
      .req_flit_o (down_req_flit[child]),
      .rsp_valid_o(down_rsp_valid[child]),
      .rsp_flit_o (down_rsp_flit[child])
    );

    dkt_sdn_link_tx u_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (present[child]),
      .rsp_valid_i(down_tx_rsp_valid[child]),
      .rsp_ready_o(down_tx_rsp_ready[child]),
      .rsp_flit_i (down_tx_rsp_flit[child]),
      .req_valid_i(down_tx_req_valid[child]),
      .req_ready_o(down_tx_req_ready[child]),
      .req_flit_i (down_tx_req_flit[child]),
      .tx_valid_o (down_tx_valid_o[child]),
      .tx_flit_o  (down_tx_flit_o[child]),
      .tx_credit_i(down_tx_credit_i[child])
    );
  end

  // tags of own broadcast fences
  dkt_find_first #(
    .WIDTH(SDN_TAGS)
  ) u_tag_pick (
    .req_i  (~tag_busy_q),
    .grant_o(unused_tag_grant),
    .index_o(tag_o),
    .found_o(tag_free_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q     <= '0;
      own_complete_q <= '0;
      tag_owner_q    <= '0;
    end else begin
      if (bcast_valid_i) begin
        tag_busy_q[tag_o]     <= 1'b1;
        own_complete_q[tag_o] <= 1'b0;
        tag_owner_q[tag_o]    <= '{core: bcast_core_i, id: bcast_fence_i.id};
      end
      if (own_done_i) begin
        own_complete_q[own_done_tag_i] <= 1'b1;
      end
      if (track_answer) begin
        tag_busy_q[track_answer_tag] <= 1'b0;
      end
    end
  end

  assign answer_o = track_answer;
  assign answer_core_o = tag_owner_q[track_answer_tag].core;
  assign answer_id_o = tag_owner_q[track_answer_tag].id;

  // own requests, never more than the tags
  dkt_fifo #(
    .WIDTH($bits(sdn_flit_t)),
    .DEPTH(SDN_TAGS)
  ) u_own (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (bcast_valid_i),
    .in_ready_o (own_push_ready),
    .in_data_i  (request_flit(bcast_fence_i, strap_i.instance_id, tag_o)),
    .out_valid_o(own_valid),
    .out_ready_i(own_pop),
    .out_data_o (own_flit),
    .count_o    (unused_own_count)
  );

  // requests toward the root, or into the order at the root
  always_comb begin
    order_valid[OWN_SOURCE] = own_valid;
    order_flit[OWN_SOURCE]  = own_flit;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      order_valid[child+1] = present[child] && down_req_valid[child];
      order_flit[child+1]  = down_req_flit[child];
    end
  end

  dkt_rr_arb #(
    .WIDTH(ORDER_SOURCES)
  ) u_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (order_valid),
    .advance_i(order_fire),
    .grant_o  (order_grant),
    .index_o  (order_index),
    .found_o  (order_found)
  );

  // apply stage, fed by the order at the root and by the parent elsewhere
  assign source_valid = root ? order_found : up_req_valid;
  assign source_flit = root ? order_flit[order_index] : up_req_flit;
  assign source_own = source_flit.origin == strap_i.instance_id;
  assign apply_room = !track_full && (present & ~down_tx_req_ready) == '0
      && (source_own || apply_push_ready);
  assign apply_fire = source_valid && apply_room;
  assign apply_push = '{fence: apply_fence(source_flit), slot: track_slot};

  assign order_fire = root ? apply_fire : order_found && up_tx_req_ready;
  assign own_pop = order_fire && order_grant[OWN_SOURCE];
  assign down_req_pop = order_fire ? order_grant[NUM_CHILDREN:1] & present : '0;
  assign up_req_pop = !root && apply_fire;

  assign up_tx_req_valid = !root && order_found;
  assign up_tx_req_flit = order_flit[order_index];

  always_comb begin
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      down_tx_req_valid[child] = apply_fire && present[child];
      down_tx_req_flit[child] = source_flit;
      down_tx_req_flit[child].msg = SDN_MSG_APPLY;
    end
  end

  dkt_fifo #(
    .WIDTH($bits(apply_entry_t)),
    .DEPTH(APPLY_DEPTH)
  ) u_apply (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (apply_fire && !source_own),
    .in_ready_o (apply_push_ready),
    .in_data_i  (apply_push),
    .out_valid_o(apply_valid_o),
    .out_ready_i(apply_pop_i),
    .out_data_o (apply_entry),
    .count_o    (unused_apply_count)
  );

  assign apply_fence_o = apply_entry.fence;
  assign apply_slot_o  = apply_entry.slot;

  // ack and done tracking
  assign parent_done   = up_rsp_valid && up_rsp_flit.msg == SDN_MSG_DONE;
  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_ack
    assign child_ack[child] = down_rsp_valid[child] && down_rsp_flit[child].msg == SDN_MSG_ACK;
  end

  dkt_sdn_track #(
    .DEPTH(TRACK_DEPTH)
  ) u_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .root_i            (root),
    .child_present_i   (present),
    .push_i            (apply_fire),
    .push_origin_i     (source_flit.origin),
    .push_tag_i        (source_flit.tag),
    .push_own_i        (source_own),
    .push_slot_o       (track_slot),
    .full_o            (track_full),
    .local_done_i      (local_done_i),
    .local_done_slot_i (local_done_slot_i),
    .own_complete_i    (own_complete_q),
    .child_ack_i       (child_ack),
    .child_ack_flit_i  (down_rsp_flit),
    .parent_done_i     (parent_done),
    .parent_done_flit_i(up_rsp_flit),
    .ack_valid_o       (ack_valid),
    .ack_ready_i       (ack_ready),
    .ack_flit_o        (ack_flit),
    .done_valid_o      (done_valid),
    .done_ready_i      (done_ready),
    .done_flit_o       (done_flit),
    .answer_o          (track_answer),
    .answer_tag_o      (track_answer_tag)
  );

  // restart hold across the tree
  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_hold
    assign child_hold_valid[child] = down_rsp_valid[child]
        && down_rsp_flit[child].msg == SDN_MSG_HOLD;
    assign child_hold[child] = down_rsp_flit[child].hold;
  end

  dkt_sdn_hold u_hold (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .root_i             (root),
    .child_present_i    (present),
    .restart_hold_i     (restart_hold_i),
    .child_hold_valid_i (child_hold_valid),
    .child_hold_i       (child_hold),
    .parent_hold_valid_i(up_rsp_valid && up_rsp_flit.msg == SDN_MSG_HOLD),
    .parent_hold_i      (up_rsp_flit.hold),
    .up_valid_o         (hold_up_valid),
    .up_ready_i         (hold_up_ready),
    .up_hold_o          (hold_up),
    .down_valid_o       (hold_down_valid),
    .down_ready_i       (hold_down_ready),
    .down_hold_o        (hold_down),
    .hold_o             (hold_o)
  );

  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_check
    `DKT_ASSERT(ChildRequestNotOwn,
                !down_req_valid[child] || down_req_flit[child].origin != strap_i.instance_id)
  end

  // response class on each link, hold changes first
  assign up_tx_rsp_valid = hold_up_valid || ack_valid;
  assign up_tx_rsp_flit = hold_up_valid ? hold_flit(strap_i.instance_id, hold_up) : ack_flit;
  assign hold_up_ready = up_tx_rsp_ready;
  assign ack_ready = up_tx_rsp_ready && !hold_up_valid;

  always_comb begin
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      down_tx_rsp_valid[child] = hold_down_valid[child] || done_valid[child];
      down_tx_rsp_flit[child] = hold_down_valid[child] ? hold_flit(strap_i.instance_id, hold_down) :
          done_flit[child];
      hold_down_ready[child] = down_tx_rsp_ready[child];
      done_ready[child] = down_tx_rsp_ready[child] && !hold_down_valid[child];
    end
  end

  `DKT_ASSERT(OwnQueueNeverFull, !bcast_valid_i || own_push_ready)
  `DKT_ASSERT(BroadcastHasTag, !bcast_valid_i || tag_free_o)
  `DKT_ASSERT(OwnDoneBusy,
              !own_done_i || (tag_busy_q[own_done_tag_i] && !own_complete_q[own_done_tag_i]))
  `DKT_ASSERT(AnswerBusy,
              !track_answer || (tag_busy_q[track_answer_tag] && own_complete_q[track_answer_tag]))
  `DKT_ASSERT(OwnApplyOutstanding, !(apply_fire && source_own) || tag_busy_q[source_flit.tag])
  `DKT_ASSERT(RootOwnOnlyFromQueue,
              !(root && apply_fire && !order_grant[OWN_SOURCE]) || !source_own)
  `DKT_ASSERT(RootSilentUp, !root || (!up_rx_valid_i && up_tx_credit_i == '0))
  `DKT_ASSERT(ApplyPopValid, !apply_pop_i || apply_valid_o)
  `DKT_ASSERT_KNOWN(ApplyPopKnown, apply_pop_i)

endmodule
