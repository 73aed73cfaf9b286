`include "dkt_assert.svh"

module dkt_wsched_merge
  import dkt_pkg::*;
  import dkt_wsched_pkg::*;
#(
  parameter  int WALKERS         = NUM_WALKERS,
  parameter  int PENDING_ENTRIES = PENDING_DEPTH,
  parameter  int LANES           = MISS_LANES,
  localparam int WALKER_BITS     = $clog2(WALKERS),
  localparam int PENDING_BITS    = $clog2(PENDING_ENTRIES),
  localparam int LANE_BITS       = $clog2(LANES),
  localparam int COUNT_W         = $clog2(LANES + 1),
  localparam int COUNT_LEVELS    = $clog2(PENDING_ENTRIES)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  // lanes
  input  logic      [LANES-1:0] miss_valid_i,
  output logic      [LANES-1:0] miss_ready_o,
  input  miss_req_t [LANES-1:0] miss_i,

  // records
  input logic      [        WALKERS-1:0] walker_attachable_i,
  input miss_key_t [        WALKERS-1:0] walker_key_i,
  input logic      [PENDING_ENTRIES-1:0] pending_valid_i,
  input miss_key_t [PENDING_ENTRIES-1:0] pending_key_i,

  // placement of every accepted lane
  output slot_owner_t [LANES-1:0]                      owner_o,
  output logic        [LANES-1:0][PENDING_ENTRIES-1:0] alloc_o
);

  miss_key_t [LANES-1:0] lane_key;
  logic [LANES-1:0] walker_found;
  logic [LANES-1:0][WALKER_BITS-1:0] walker_index;
  logic [LANES-1:0] pending_found;
  logic [LANES-1:0][PENDING_BITS-1:0] pending_index;
  logic [LANES-1:0] peer_found;
  logic [LANES-1:0][LANE_BITS-1:0] peer_index;
  logic [LANES-1:0] record_hit;
  logic [LANES-1:0] leader;
  logic [LANES-1:0][LANE_BITS-1:0] place;
  logic [LANES-1:0] leader_ok;
  logic [LANES-1:0] follower_ok;
  logic [LANES-1:0][PENDING_BITS-1:0] alloc_index;
  logic [LANES-1:0][PENDING_ENTRIES-1:0] alloc_grant;
  logic [PENDING_ENTRIES-1:0] free_entry;
  logic [PENDING_ENTRIES-1:0][COUNT_W-1:0] free_below;
  logic [LANES-1:0][PENDING_ENTRIES-1:0] free_grant;
  logic [LANES-1:0][PENDING_BITS-1:0] free_index;
  logic [LANES-1:0] free_found;
  logic [LANES-1:0][LANE_BITS-1:0] position;
  logic [LANES-1:0] refused;
  logic [LANES-1:0] refused_in_order;
  logic [LANES-1:0] unused_refused_grant;
  logic [LANE_BITS-1:0] refused_index;
  logic refused_found;
  logic [LANE_BITS-1:0] first_lane_d;
  logic [LANE_BITS-1:0] first_lane_q;

  // the rotating order wraps lane numbers
  if ((LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("dkt_wsched_merge needs a power-of-two LANES");
  end

  // key compare against walkers, pending entries and lower lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [WALKERS-1:0] walker_busy_key;
    logic [WALKERS-1:0] walker_match;
    logic [PENDING_ENTRIES-1:0] pending_match;
    logic [LANES-1:0] peer_match;
    logic [WALKERS-1:0] unused_walker_grant;
    logic [PENDING_ENTRIES-1:0] unused_pending_grant;
    logic [LANES-1:0] unused_peer_grant;

    assign lane_key[lane] = '{ctx_idx: miss_i[lane].ctx_idx, vpn: miss_i[lane].vpn};

    // A forced miss joins only a walk that has not begun, whose classes count its own
    // before any vs leaf is read, so its walk cannot end at the vs leaf while its check passes.
    for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker
      assign walker_busy_key[walker] = walker_attachable_i[walker]
                                     && walker_key_i[walker] == lane_key[lane];
      assign walker_match[walker] = walker_busy_key[walker] && !miss_i[lane].force_walk;
    end

    for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry
      assign pending_match[entry] = pending_valid_i[entry]
                                  && pending_key_i[entry] == lane_key[lane];
    end

    for (genvar peer = 0; peer < LANES; peer++) begin : g_peer
      // A forced lane follows an unforced peer only while no busy walker holds the key, because
      // the peer then leads a new entry, and two leaders would put the key in two entries.
      if (peer < lane) begin : g_lower
        assign peer_match[peer] = miss_valid_i[peer] && lane_key[peer] == lane_key[lane]
                                && (miss_i[peer].force_walk || !miss_i[lane].force_walk
                                    || walker_busy_key == '0);
      end else begin : g_upper
        assign peer_match[peer] = 1'b0;
      end
    end

    dkt_find_first #(
      .WIDTH(WALKERS)
    ) u_walker_first (
      .req_i  (walker_match),
      .grant_o(unused_walker_grant),
      .index_o(walker_index[lane]),
      .found_o(walker_found[lane])
    );

    dkt_find_first #(
      .WIDTH(PENDING_ENTRIES)
    ) u_pending_first (
      .req_i  (pending_match),
      .grant_o(unused_pending_grant),
      .index_o(pending_index[lane]),
      .found_o(pending_found[lane])
    );

    // a lower lane with the same key leads, the lowest one creates the entry
    dkt_find_first #(
      .WIDTH(LANES)
    ) u_peer_first (
      .req_i  (peer_match),
      .grant_o(unused_peer_grant),
      .index_o(peer_index[lane]),
      .found_o(peer_found[lane])
    );

    assign record_hit[lane] = walker_found[lane] || pending_found[lane];
    assign leader[lane] = miss_valid_i[lane] && !record_hit[lane] && !peer_found[lane];
  end

  // free entries in index order, one per possible leader
  assign free_entry = ~pending_valid_i;

  // Count the free entries below each entry in Kogge-Stone levels. The count saturates at LANES,
  // which no order reaches, and the n-th free entry is the free one whose count is n.
  for (genvar level = 0; level <= COUNT_LEVELS; level++) begin : g_count
    logic [PENDING_ENTRIES-1:0][COUNT_W-1:0] span;

    if (level == 0) begin : g_leaf
      for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry
        if (entry == 0) begin : g_none
          assign span[entry] = '0;
        end else begin : g_below
          assign span[entry] = COUNT_W'(free_entry[entry-1]);
        end
      end
    end else begin : g_node
      localparam int STRIDE = 1 << (level - 1);

      for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry
        if (entry < STRIDE) begin : g_pass
          assign span[entry] = g_count[level-1].span[entry];
        end else begin : g_add
          logic [COUNT_W:0] sum;

          assign sum = {1'b0, g_count[level-1].span[entry]}
                     + {1'b0, g_count[level-1].span[entry-STRIDE]};
          assign span[entry] = sum > (COUNT_W + 1)'(LANES) ? COUNT_W'(LANES) : sum[COUNT_W-1:0];
        end
      end
    end
  end

  assign free_below = g_count[COUNT_LEVELS].span;

  for (genvar order = 0; order < LANES; order++) begin : g_free
    logic [PENDING_ENTRIES-1:0] unused_index_grant;

    for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry
      assign free_grant[order][entry] = free_entry[entry] && free_below[entry] == COUNT_W'(order);
    end

    // the grant is one-hot already, so the search only encodes it
    dkt_find_first #(
      .WIDTH(PENDING_ENTRIES)
    ) u_index (
      .req_i  (free_grant[order]),
      .grant_o(unused_index_grant),
      .index_o(free_index[order]),
      .found_o(free_found[order])
    );
  end

  // lanes are served in a rotating order, and the n-th valid lane in that
  // order may take the n-th free entry. Counting valid lanes rather than
  // leaders keeps the key compare out of the entry select.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_position
    assign position[lane] = LANE_BITS'(lane) - first_lane_q;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      place[lane] = '0;
      for (int peer = 0; peer < LANES; peer++) begin
        if (peer != lane && position[peer] < position[lane]) begin
          place[lane] = place[lane] + LANE_BITS'(miss_valid_i[peer]);
        end
      end
    end
  end

  // the first leader refused an entry goes first in the next cycle, so a
  // waiting miss is passed by at most LANES-1 others
  assign refused = leader & ~leader_ok;

  always_comb begin
    refused_in_order = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      refused_in_order[position[lane]] = refused[lane];
    end
  end

  dkt_find_first #(
    .WIDTH(LANES)
  ) u_refused_first (
    .req_i  (refused_in_order),
    .grant_o(unused_refused_grant),
    .index_o(refused_index),
    .found_o(refused_found)
  );

  assign first_lane_d = refused_found ? first_lane_q + refused_index : first_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_lane_q <= '0;
    end else begin
      first_lane_q <= first_lane_d;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_place
    assign leader_ok[lane] = free_found[place[lane]];
    assign alloc_index[lane] = free_index[place[lane]];
    assign alloc_grant[lane] = free_grant[place[lane]];
    assign follower_ok[lane] = leader_ok[peer_index[lane]];

    assign miss_ready_o[lane] = active_i && miss_valid_i[lane]
                              && (record_hit[lane]
                                  || (peer_found[lane] ? follower_ok[lane] : leader_ok[lane]));

    assign alloc_o[lane] = miss_ready_o[lane] && leader[lane] ? alloc_grant[lane] : '0;

    always_comb begin
      if (walker_found[lane]) begin
        owner_o[lane] = slot_owner_t'{pending: 1'b0, index: RECORD_W'(walker_index[lane])};
      end else if (pending_found[lane]) begin
        owner_o[lane] = slot_owner_t'{pending: 1'b1, index: RECORD_W'(pending_index[lane])};
      end else if (peer_found[lane]) begin
        owner_o[lane] = slot_owner_t'{
            pending: 1'b1,
            index: RECORD_W'(alloc_index[peer_index[lane]])
        };
      end else begin
        owner_o[lane] = slot_owner_t'{pending: 1'b1, index: RECORD_W'(alloc_index[lane])};
      end
    end
  end

  // invariants
  for (genvar order = 0; order < LANES; order++) begin : g_free_check
    `DKT_ASSERT(FreeFoundByCount, free_found[order] == ($countones(free_entry) > order))
    `DKT_ASSERT_ONEHOT0(FreeGrantOneHot, free_grant[order])
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `DKT_ASSERT(FollowerLeads,
                miss_ready_o[lane] && peer_found[lane] && !record_hit[lane]
                |-> leader[peer_index[lane]] && miss_ready_o[peer_index[lane]])
    `DKT_ASSERT(ForcedJoinsNoWalker,
                miss_ready_o[lane] && miss_i[lane].force_walk |-> owner_o[lane].pending)
    `DKT_ASSERT(AllocIntoFree, (alloc_o[lane] & pending_valid_i) == '0)
    `DKT_ASSERT_ONEHOT0(AllocOneHot, alloc_o[lane])

    for (genvar other = lane + 1; other < LANES; other++) begin : g_pair
      `DKT_ASSERT(AllocDistinct, (alloc_o[lane] & alloc_o[other]) == '0)
    end
  end

endmodule
