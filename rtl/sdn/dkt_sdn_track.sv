`include "dkt_assert.svh"

module dkt_sdn_track
  import dkt_pkg::*;
#(
  parameter int unsigned DEPTH = 32,
  localparam int unsigned TRACK_SLOT_W = $clog2(DEPTH)
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    root_i,
  input logic [NUM_CHILDREN-1:0] child_present_i,

  // apply stage
  input  logic                    push_i,
  input  logic [      INST_W-1:0] push_origin_i,
  input  logic [   SDN_TAG_W-1:0] push_tag_i,
  input  logic                    push_own_i,
  output logic [TRACK_SLOT_W-1:0] push_slot_o,
  output logic                    full_o,

  // local completion
  input logic                    local_done_i,
  input logic [TRACK_SLOT_W-1:0] local_done_slot_i,
  input logic [    SDN_TAGS-1:0] own_complete_i,

  // acks from the children and dones from the parent
  input logic      [NUM_CHILDREN-1:0] child_ack_i,
  input sdn_flit_t [NUM_CHILDREN-1:0] child_ack_flit_i,
  input logic                         parent_done_i,
  // a done is matched to its entry by origin and tag alone
  /* verilator lint_off UNUSEDSIGNAL */
  input sdn_flit_t                    parent_done_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // ack toward the parent
  output logic      ack_valid_o,
  input  logic      ack_ready_i,
  output sdn_flit_t ack_flit_o,

  // dones toward the children
  output logic      [NUM_CHILDREN-1:0] done_valid_o,
  input  logic      [NUM_CHILDREN-1:0] done_ready_i,
  output sdn_flit_t [NUM_CHILDREN-1:0] done_flit_o,

  // own broadcast done
  output logic                 answer_o,
  output logic [SDN_TAG_W-1:0] answer_tag_o
);

  localparam int unsigned PTR_W = TRACK_SLOT_W + 1;

  typedef struct packed {
    logic [INST_W-1:0] origin;
    logic [SDN_TAG_W-1:0] tag;
    logic own;
  } track_entry_t;

  track_entry_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0] local_done_q;
  logic [PTR_W-1:0] write_q;
  logic [PTR_W-1:0] free_q;
  logic [PTR_W-1:0] ack_q;
  logic [PTR_W-1:0] done_q;
  logic [NUM_CHILDREN-1:0][PTR_W-1:0] child_ack_q;
  logic [NUM_CHILDREN-1:0][PTR_W-1:0] child_done_q;
  logic [PTR_W-1:0] done_level;
  track_entry_t head;
  logic head_pending;
  logic [NUM_CHILDREN:0] head_parts;
  logic head_complete;
  logic ack_fire;
  track_entry_t done_entry;
  logic [NUM_CHILDREN-1:0] done_fire;
  logic free_fire;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TRACK_SLOT_W-1:0] slot_of(logic [PTR_W-1:0] pointer);
    return pointer[TRACK_SLOT_W-1:0];
  endfunction

  function automatic sdn_flit_t response(sdn_msg_e msg, track_entry_t entry);
    sdn_flit_t flit;
    flit = '0;
    flit.msg = msg;
    flit.origin = entry.origin;
    flit.tag = entry.tag;
    return flit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_slot_o = slot_of(write_q);
  assign full_o = (write_q ^ free_q) == {1'b1, {TRACK_SLOT_W{1'b0}}};

  // ack head: local apply and every present child
  assign head = entry_q[slot_of(ack_q)];
  assign head_pending = ack_q != write_q;

  always_comb begin
    head_parts[0] = head.own ? own_complete_i[head.tag] : local_done_q[slot_of(ack_q)];
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      head_parts[child+1] = !child_present_i[child] || child_ack_q[child] != ack_q;
    end
  end

  dkt_all_done #(
    .WIDTH(NUM_CHILDREN + 1)
  ) u_head_done (
    .in_i  (head_parts),
    .done_o(head_complete)
  );

  assign ack_valid_o = !root_i && head_pending && head_complete;
  assign ack_flit_o = response(SDN_MSG_ACK, head);
  assign ack_fire = head_pending && head_complete && (root_i || ack_ready_i);

  // at the root a completed head is done at once
  assign done_level = root_i ? ack_q : done_q;

  // origin answer, at the root on completion and elsewhere on the done
  assign done_entry = entry_q[slot_of(done_q)];

  always_comb begin
    answer_o = 1'b0;
    answer_tag_o = '0;
    if (root_i && ack_fire && head.own) begin
      answer_o = 1'b1;
      answer_tag_o = head.tag;
    end else if (!root_i && parent_done_i && done_entry.own) begin
      answer_o = 1'b1;
      answer_tag_o = done_entry.tag;
    end
  end

  // dones toward the children, in apply order
  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_done
    assign done_valid_o[child] = child_present_i[child] && child_done_q[child] != done_level;
    assign done_flit_o[child] = response(SDN_MSG_DONE, entry_q[slot_of(child_done_q[child])]);
    assign done_fire[child] = done_valid_o[child] && done_ready_i[child];
  end

  // an entry leaves once its done has gone to every present child
  always_comb begin
    free_fire = free_q != done_level;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      if (child_present_i[child] && child_done_q[child] == free_q) begin
        free_fire = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      free_q       <= '0;
      ack_q        <= '0;
      done_q       <= '0;
      child_ack_q  <= '0;
      child_done_q <= '0;
      local_done_q <= '0;
      entry_q      <= '0;
    end else begin
      if (push_i) begin
        entry_q[slot_of(write_q)] <= '{origin: push_origin_i, tag: push_tag_i, own: push_own_i};
        local_done_q[slot_of(write_q)] <= 1'b0;
        write_q <= write_q + 1'b1;
      end
      if (local_done_i) begin
        local_done_q[local_done_slot_i] <= 1'b1;
      end
      if (ack_fire) begin
        ack_q <= ack_q + 1'b1;
      end
      if (parent_done_i) begin
        done_q <= done_q + 1'b1;
      end
      for (int child = 0; child < NUM_CHILDREN; child++) begin
        if (child_ack_i[child]) begin
          child_ack_q[child] <= child_ack_q[child] + 1'b1;
        end
        if (done_fire[child]) begin
          child_done_q[child] <= child_done_q[child] + 1'b1;
        end
      end
      if (free_fire) begin
        free_q <= free_q + 1'b1;
      end
    end
  end

  // pointer order from the oldest live entry: done level, ack, write
  logic [PTR_W-1:0] live_count;
  logic [PTR_W-1:0] ack_count;
  logic [PTR_W-1:0] level_count;
  logic done_matches;
  assign live_count = write_q - free_q;
  assign ack_count = ack_q - free_q;
  assign level_count = done_level - free_q;
  assign done_matches = parent_done_flit_i.origin == done_entry.origin &&
      parent_done_flit_i.tag == done_entry.tag;

  `DKT_ASSERT(TableNoOverflow, 32'(live_count) <= DEPTH)
  `DKT_ASSERT(AckBehindWrite, ack_count <= live_count)
  `DKT_ASSERT(DoneBehindAck, level_count <= ack_count)

  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_check
    /* verilator lint_off UNUSEDSIGNAL */
    track_entry_t acked;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PTR_W-1:0] child_ack_count;
    logic [PTR_W-1:0] child_done_count;
    assign acked = entry_q[slot_of(child_ack_q[child])];
    assign child_ack_count = child_ack_q[child] - free_q;
    assign child_done_count = child_done_q[child] - free_q;
    `DKT_ASSERT(
        ChildAckOrder,
        !child_present_i[child] || (ack_count <= child_ack_count && child_ack_count <= live_count))
    `DKT_ASSERT(ChildDoneOrder, !child_present_i[child] || child_done_count <= level_count)
    `DKT_ASSERT(DoneOnlyPresent, child_present_i[child] || !done_valid_o[child])
    `DKT_ASSERT(AckFromPresentChild, !child_ack_i[child] || child_present_i[child])
    `DKT_ASSERT(AckHasApply, !child_ack_i[child] || child_ack_q[child] != write_q)
    `DKT_ASSERT(AckInOrder,
                !child_ack_i[child] || (child_ack_flit_i[child].origin == acked.origin
                            && child_ack_flit_i[child].tag == acked.tag))
  end
  `DKT_ASSERT(DoneNotAtRoot, !(root_i && parent_done_i))
  `DKT_ASSERT(DoneHasAck, !parent_done_i || done_q != ack_q)
  `DKT_ASSERT(DoneInOrder, !parent_done_i || done_matches)
  `DKT_ASSERT(PushNotFull, !push_i || !full_o)
  `DKT_ASSERT(LocalDoneLive, !local_done_i || !local_done_q[local_done_slot_i])

endmodule
