module dkt_sdn_track_formal
  import dkt_pkg::*;
#(
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned INDEX_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    root_i,
  input logic [NUM_CHILDREN-1:0] child_present_i,
  input logic                    push_i,
  input logic [      INST_W-1:0] push_origin_i,
  input logic [   SDN_TAG_W-1:0] push_tag_i,
  input logic                    push_own_i,
  input logic                    local_done_i,
  input logic [     INDEX_W-1:0] local_done_slot_i,
  input logic [    SDN_TAGS-1:0] own_complete_i,
  input logic [NUM_CHILDREN-1:0] child_ack_i,
  input logic                    parent_done_i,
  input logic                    ack_ready_i,
  input logic [NUM_CHILDREN-1:0] done_ready_i
);

  typedef struct packed {
    logic [INST_W-1:0] origin;
    logic [SDN_TAG_W-1:0] tag;
    logic own;
    logic [INDEX_W-1:0] slot;
    logic local_done;
  } entry_t;

  function automatic sdn_flit_t response(sdn_msg_e msg, logic [INST_W-1:0] origin,
                                         logic [SDN_TAG_W-1:0] tag);
    sdn_flit_t flit;
    flit = '0;
    flit.msg = msg;
    flit.origin = origin;
    flit.tag = tag;
    return flit;
  endfunction

  // reference table, oldest live entry in slot 0
  entry_t [DEPTH-1:0] table_d;
  entry_t [DEPTH-1:0] table_q;
  logic [COUNT_W-1:0] live_q;
  logic [COUNT_W-1:0] acked_q;
  logic [COUNT_W-1:0] done_q;
  logic [NUM_CHILDREN-1:0][COUNT_W-1:0] child_acked_q;
  logic [NUM_CHILDREN-1:0][COUNT_W-1:0] child_done_q;

  logic [COUNT_W-1:0] done_level;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t ack_entry;
  entry_t done_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ack_complete;
  logic ack_expected;
  logic ack_fire;
  logic [NUM_CHILDREN-1:0] done_expected;
  entry_t [NUM_CHILDREN-1:0] child_done_entry;
  logic [NUM_CHILDREN-1:0] done_fire;
  logic free;

  assign done_level = root_i ? acked_q : done_q;
  assign ack_entry  = table_q[acked_q[INDEX_W-1:0]];
  assign done_entry = table_q[done_q[INDEX_W-1:0]];

  always_comb begin
    ack_complete = ack_entry.own ? own_complete_i[ack_entry.tag] : ack_entry.local_done;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      if (child_present_i[child] && child_acked_q[child] <= acked_q) begin
        ack_complete = 1'b0;
      end
    end
  end

  assign ack_expected = acked_q < live_q && ack_complete;
  assign ack_fire = ack_expected && (root_i || ack_ready_i);

  always_comb begin
    free = done_level != '0;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      child_done_entry[child] = table_q[child_done_q[child][INDEX_W-1:0]];
      done_expected[child] = child_present_i[child] && child_done_q[child] < done_level;
      done_fire[child] = done_expected[child] && done_ready_i[child];
      if (child_present_i[child] && child_done_q[child] == '0) begin
        free = 1'b0;
      end
    end
  end

  // inputs that the tree can give, everything else dropped
  logic push;
  logic local_done;
  logic [NUM_CHILDREN-1:0] child_ack;
  logic parent_done;
  logic [DEPTH-1:0] local_done_match;
  logic full;
  logic [INDEX_W-1:0] push_slot;
  entry_t [NUM_CHILDREN-1:0] child_ack_entry;
  sdn_flit_t [NUM_CHILDREN-1:0] child_ack_flit;
  logic [NUM_CHILDREN-1:0] child_ack_live;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      local_done_match[index] = index < int'(live_q) && !table_q[index].own
          && !table_q[index].local_done && table_q[index].slot == local_done_slot_i;
    end
  end

  assign push = push_i && !full;
  assign local_done = local_done_i && local_done_match != '0;
  assign child_ack = child_ack_i & child_present_i & child_ack_live;
  assign parent_done = parent_done_i && !root_i && done_q < acked_q;

  always_comb begin
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      child_ack_live[child] = child_acked_q[child] < live_q;
      child_ack_entry[child] = table_q[child_acked_q[child][INDEX_W-1:0]];
      child_ack_flit[child] =
          response(SDN_MSG_ACK, child_ack_entry[child].origin, child_ack_entry[child].tag);
    end
  end

  logic ack_valid;
  sdn_flit_t ack_flit;
  logic [NUM_CHILDREN-1:0] done_valid;
  sdn_flit_t [NUM_CHILDREN-1:0] done_flit;
  logic answer;
  logic [SDN_TAG_W-1:0] answer_tag;

  dkt_sdn_track #(
    .DEPTH(DEPTH)
  ) u_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .root_i            (root_i),
    .child_present_i   (child_present_i),
    .push_i            (push),
    .push_origin_i     (push_origin_i),
    .push_tag_i        (push_tag_i),
    .push_own_i        (push_own_i),
    .push_slot_o       (push_slot),
    .full_o            (full),
    .local_done_i      (local_done),
    .local_done_slot_i (local_done_slot_i),
    .own_complete_i    (own_complete_i),
    .child_ack_i       (child_ack),
    .child_ack_flit_i  (child_ack_flit),
    .parent_done_i     (parent_done),
    .parent_done_flit_i(response(SDN_MSG_DONE, done_entry.origin, done_entry.tag)),
    .ack_valid_o       (ack_valid),
    .ack_ready_i       (ack_ready_i),
    .ack_flit_o        (ack_flit),
    .done_valid_o      (done_valid),
    .done_ready_i      (done_ready_i),
    .done_flit_o       (done_flit),
    .answer_o          (answer),
    .answer_tag_o      (answer_tag)
  );

  // reference update, in the order of the table before the free
  always_comb begin
    table_d = table_q;
    for (int index = 0; index < DEPTH; index++) begin
      if (local_done && local_done_match[index]) begin
        table_d[index].local_done = 1'b1;
      end
    end
    for (int index = 0; index < DEPTH; index++) begin
      if (push && index == int'(live_q)) begin
        table_d[index] = '{
            origin: push_origin_i,
            tag: push_tag_i,
            own: push_own_i,
            slot: push_slot,
            local_done: 1'b0
        };
      end
    end
    if (free) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        table_d[index] = table_d[index+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      acked_q       <= '0;
      done_q        <= '0;
      child_acked_q <= '0;
      child_done_q  <= '0;
    end else begin
      live_q  <= live_q + COUNT_W'(push) - COUNT_W'(free);
      acked_q <= acked_q + COUNT_W'(ack_fire) - COUNT_W'(free);
      done_q  <= done_q + COUNT_W'(parent_done) - COUNT_W'(free && !root_i);
      for (int child = 0; child < NUM_CHILDREN; child++) begin
        child_acked_q[child] <= child_acked_q[child] + COUNT_W'(child_ack[child])
            - COUNT_W'(free && child_present_i[child]);
        child_done_q[child] <= child_done_q[child] + COUNT_W'(done_fire[child])
            - COUNT_W'(free && child_present_i[child]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    table_q <= table_d;
  end

  // unit state against the reference, counted from the oldest live entry
  logic [DEPTH-1:0] table_exact;
  logic [NUM_CHILDREN-1:0] child_pointers_exact;
  logic pointers_exact;
  logic slot_unused;

  always_comb begin
    slot_unused = 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      logic [INDEX_W-1:0] slot;
      slot = INDEX_W'(u_track.free_q) + INDEX_W'(index);
      table_exact[index] = index >= int'(live_q) || (table_q[index].slot == slot
          && u_track.entry_q[slot].origin == table_q[index].origin
          && u_track.entry_q[slot].tag == table_q[index].tag
          && u_track.entry_q[slot].own == table_q[index].own
          && u_track.local_done_q[slot] == table_q[index].local_done);
      if (index < int'(live_q) && table_q[index].slot == push_slot) begin
        slot_unused = 1'b0;
      end
    end
    pointers_exact = COUNT_W'(u_track.write_q - u_track.free_q) == live_q
        && COUNT_W'(u_track.ack_q - u_track.free_q) == acked_q
        && (root_i || COUNT_W'(u_track.done_q - u_track.free_q) == done_q);
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      child_pointers_exact[child] = !child_present_i[child]
          || (COUNT_W'(u_track.child_ack_q[child] - u_track.free_q) == child_acked_q[child]
          && COUNT_W'(u_track.child_done_q[child] - u_track.free_q) == child_done_q[child]);
    end
  end

  TableExact :
  assert property (@(posedge clk_i) !rst_ni || table_exact == '1);
  PointersExact :
  assert property (@(posedge clk_i) !rst_ni || (pointers_exact && child_pointers_exact == '1));
  SlotUnused :
  assert property (@(posedge clk_i) !rst_ni || !push || slot_unused);
  FullExact :
  assert property (@(posedge clk_i) !rst_ni || full == (live_q == COUNT_W'(DEPTH)));

  // acks up, in apply order, once every part is complete
  AckExact :
  assert property (@(posedge clk_i) !rst_ni || ack_valid == (ack_expected && !root_i));
  AckInOrder :
  assert property (@(posedge clk_i) !rst_ni || !ack_valid || ack_flit == response(
      SDN_MSG_ACK, ack_entry.origin, ack_entry.tag
  ));

  // dones down, in apply order, to present children only
  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_child
    DoneExact :
    assert property (@(posedge clk_i) !rst_ni || done_valid[child] == done_expected[child]);
    DoneInOrder :
    assert property (@(posedge clk_i) !rst_ni || !done_valid[child] || done_flit[child] == response(
        SDN_MSG_DONE, child_done_entry[child].origin, child_done_entry[child].tag
    ));
  end

  // answer of an own fence, once, on its done
  AnswerExact :
  assert property (@(posedge clk_i) !rst_ni || answer == (root_i ? ack_fire && ack_entry.own :
                                                           parent_done && done_entry.own));
  AnswerTag :
  assert property (@(posedge clk_i) !rst_ni || !answer ||
                   answer_tag == (root_i ? ack_entry.tag : done_entry.tag));

  // the unit's own pointer order
  PointerOrder :
  assert property (@(posedge clk_i) !rst_ni || (32'(u_track.live_count) <= DEPTH &&
                   u_track.ack_count <= u_track.live_count &&
                   u_track.level_count <= u_track.ack_count));

  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_order
    ChildPointerOrder :
    assert property (@(posedge clk_i) !rst_ni || !child_present_i[child] ||
                     (u_track.ack_count <= u_track.g_check[child].child_ack_count &&
                      u_track.g_check[child].child_ack_count <= u_track.live_count &&
                      u_track.g_check[child].child_done_count <= u_track.level_count));
  end

`ifdef FORMAL
  `include "dkt_formal_start.svh"

  logic root_q = 1'b0;
  logic [NUM_CHILDREN-1:0] present_q = '0;

  always_ff @(posedge clk_i) begin
    root_q    <= root_i;
    present_q <= child_present_i;
  end

  StrapStable :
  assume property (@(posedge clk_i) !started_q || !rst_ni ||
                   (root_i == root_q && child_present_i == present_q));
`endif

endmodule
