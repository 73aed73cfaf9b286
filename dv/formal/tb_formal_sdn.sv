module tb_formal_sdn
  import dkt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  localparam int LINKS = 3;
  localparam int TRACKS = 4;
  localparam int LINK_CREDITS[LINKS] = '{2, 3, SDN_CREDITS};
  localparam int LINK_LATENCY[LINKS] = '{0, 1, 2};
  localparam int TRACK_DEPTH[TRACKS] = '{2, 4, 4, 32};
  localparam logic TRACK_ROOT[TRACKS] = '{1'b1, 1'b0, 1'b0, 1'b0};
  localparam logic [NUM_CHILDREN-1:0] TRACK_PRESENT[TRACKS] = '{2'b11, 2'b01, 2'b00, 2'b11};

  logic [LINKS-1:0] rsp_valid;
  logic [LINKS-1:0] rsp_hold;
  logic [LINKS-1:0][1:0] rsp_data;
  logic [LINKS-1:0] req_valid;
  logic [LINKS-1:0][1:0] req_data;
  logic [LINKS-1:0] req_pop;

  logic [TRACKS-1:0] push;
  logic [TRACKS-1:0][INST_W-1:0] push_origin;
  logic [TRACKS-1:0][SDN_TAG_W-1:0] push_tag;
  logic [TRACKS-1:0] push_own;
  logic [TRACKS-1:0] local_done;
  logic [TRACKS-1:0][4:0] local_done_slot;
  logic [SDN_TAGS-1:0] own_complete;
  logic [TRACKS-1:0][NUM_CHILDREN-1:0] child_ack;
  logic [TRACKS-1:0] parent_done;
  logic [TRACKS-1:0] ack_ready;
  logic [TRACKS-1:0][NUM_CHILDREN-1:0] done_ready;

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    dkt_sdn_link_formal #(
      .CREDITS(LINK_CREDITS[link]),
      .LATENCY(LINK_LATENCY[link])
    ) u_link (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (1'b1),
      .rsp_valid_i(rsp_valid[link]),
      .rsp_hold_i (rsp_hold[link]),
      .rsp_data_i (rsp_data[link]),
      .req_valid_i(req_valid[link]),
      .req_data_i (req_data[link]),
      .req_pop_i  (req_pop[link])
    );
  end

  for (genvar track = 0; track < TRACKS; track++) begin : g_track
    dkt_sdn_track_formal #(
      .DEPTH(TRACK_DEPTH[track])
    ) u_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .root_i           (TRACK_ROOT[track]),
      .child_present_i  (TRACK_PRESENT[track]),
      .push_i           (push[track]),
      .push_origin_i    (push_origin[track]),
      .push_tag_i       (push_tag[track]),
      .push_own_i       (push_own[track]),
      .local_done_i     (local_done[track]),
      .local_done_slot_i(local_done_slot[track][$clog2(TRACK_DEPTH[track])-1:0]),
      .own_complete_i   (own_complete),
      .child_ack_i      (child_ack[track]),
      .parent_done_i    (parent_done[track]),
      .ack_ready_i      (ack_ready[track]),
      .done_ready_i     (done_ready[track])
    );
  end

  // links: bursts of both classes, the request consumer often stalled
  always @(negedge clk_i) begin
    for (int link = 0; link < LINKS; link++) begin
      rsp_valid[link] <= $urandom_range(2) != 0;
      rsp_hold[link]  <= $urandom_range(3) == 0;
      rsp_data[link]  <= 2'($urandom());
      req_valid[link] <= $urandom_range(3) != 0;
      req_data[link]  <= 2'($urandom());
      req_pop[link]   <= $urandom_range(3) == 0;
    end
  end

  // tracks: own completions stay set for a while, as the tag stays busy
  always @(negedge clk_i) begin
    own_complete <= ($urandom_range(
        15
    ) == 0) ? '0 : own_complete | (SDN_TAGS'($urandom()) & SDN_TAGS'($urandom()));
    for (int track = 0; track < TRACKS; track++) begin
      push[track]            <= $urandom_range(2) != 0;
      push_origin[track]     <= INST_W'($urandom());
      push_tag[track]        <= SDN_TAG_W'($urandom());
      push_own[track]        <= $urandom_range(3) == 0;
      local_done[track]      <= $urandom_range(1) != 0;
      local_done_slot[track] <= 5'($urandom());
      child_ack[track]       <= NUM_CHILDREN'($urandom());
      parent_done[track]     <= $urandom_range(2) == 0;
      ack_ready[track]       <= $urandom_range(3) != 0;
      done_ready[track]      <= NUM_CHILDREN'($urandom());
    end
  end

endmodule
