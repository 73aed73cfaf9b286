`include "dkt_assert.svh"

module dkt_wsched
  import dkt_pkg::*;
  import dkt_wsched_pkg::*;
#(
  parameter  int WALKERS         = NUM_WALKERS,
  parameter  int PENDING_ENTRIES = PENDING_DEPTH,
  parameter  int LANES           = MISS_LANES,
  parameter  int SLOTS           = NUM_SLOTS,
  localparam int WALKER_BITS     = $clog2(WALKERS),
  localparam int PENDING_BITS    = $clog2(PENDING_ENTRIES)
) (
  input logic clk_i,
  input logic rst_ni,

  // misses from the l2 banks
  input  logic      [LANES-1:0] miss_valid_i,
  output logic      [LANES-1:0] miss_ready_o,
  input  miss_req_t [LANES-1:0] miss_i,

  // walker allocation
  output logic                      start_valid_o,
  input  logic                      start_ready_i,
  output walk_start_t               start_o,
  input  logic        [WALKERS-1:0] walker_free_i,
  input  logic        [WALKERS-1:0] walker_attach_ok_i,

  // vs permission classes of the miss slots and of the walks that serve them
  input  vs_need_t [  SLOTS-1:0] slot_need_i,
  output vs_need_t [WALKERS-1:0] walker_need_o,

  // walk results
  input  logic        done_valid_i,
  output logic        done_ready_o,
  input  walk_done_t  done_i,
  output walk_bcast_t bcast_o,

  // pinning references
  output ctx_ref_t [PENDING_ENTRIES-1:0] pending_ref_o
);

  logic active_q;

  // pending queue
  logic [PENDING_ENTRIES-1:0] pending_valid_d;
  logic [PENDING_ENTRIES-1:0] pending_valid_q;
  logic [PENDING_ENTRIES-1:0] pending_alloc;
  logic [PENDING_ENTRIES-1:0] pending_taken;
  miss_key_t [PENDING_ENTRIES-1:0] pending_key_q;
  logic [PENDING_ENTRIES-1:0][VMID_IDX_W-1:0] pending_vmid_q;

  // walker records
  logic [WALKERS-1:0] walker_busy_d;
  logic [WALKERS-1:0] walker_busy_q;
  logic [WALKERS-1:0] walker_attachable;
  logic [WALKERS-1:0] walker_started;
  logic [WALKERS-1:0] walker_done;
  miss_key_t [WALKERS-1:0] walker_key_q;
  vs_need_t [WALKERS-1:0] walker_need_q;

  // lane placement
  logic [LANES-1:0] lane_accept;
  slot_owner_t [LANES-1:0] lane_owner;
  logic [LANES-1:0][PENDING_ENTRIES-1:0] lane_alloc;
  logic [LANES-1:0][SLOTS-1:0] lane_slot;
  logic [LANES-1:0] lane_to_walker;
  logic [LANES-1:0] lane_to_start;

  // slot owners
  logic [SLOTS-1:0] owned_d;
  logic [SLOTS-1:0] owned_q;
  slot_owner_t [SLOTS-1:0] owner_d;
  slot_owner_t [SLOTS-1:0] owner_q;
  logic [SLOTS-1:0] attach_any;
  slot_owner_t [SLOTS-1:0] attach_owner;
  logic [SLOTS-1:0] released;
  slot_owner_t done_owner;
  slot_owner_t start_entry_owner;
  slot_owner_t start_walker_owner;

  // start stage
  logic start_fire;
  logic start_load;
  logic start_valid_d;
  logic start_valid_q;
  walk_start_t start_d;
  walk_start_t start_q;
  logic [PENDING_BITS-1:0] start_entry_d;
  logic [PENDING_BITS-1:0] start_entry_q;
  logic [PENDING_ENTRIES-1:0] oldest_grant;
  logic [PENDING_BITS-1:0] oldest_index;
  miss_key_t oldest_key;
  logic [VMID_IDX_W-1:0] oldest_vmid;
  logic oldest_found;
  logic [WALKERS-1:0] free_walkers;
  logic [WALKERS-1:0] unused_free_grant;
  logic [WALKER_BITS-1:0] free_index;
  logic free_found;

  logic done_fire;

  // records and broadcast masks are sized by the package
  if (WALKERS > NUM_WALKERS || PENDING_ENTRIES > PENDING_DEPTH || SLOTS > NUM_SLOTS)
  begin : g_size_check
    $error("dkt_wsched sizes must not exceed those of dkt_pkg");
  end

  // ports come up one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign start_fire = start_valid_q && start_ready_i;
  assign done_ready_o = active_q;
  assign done_fire = done_valid_i && active_q;

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker_event
    assign walker_started[walker] = start_fire && start_q.walker == WALKER_W'(walker);
    assign walker_done[walker] = done_fire && done_i.walker == WALKER_W'(walker);
  end

  for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry_event
    assign pending_taken[entry] = start_valid_q && start_entry_q == PENDING_BITS'(entry);
  end

  // A walker takes no miss in the cycle its result is accepted, which keeps
  // the lane compare out of the broadcast mask. Such a miss queues a new walk.
  assign walker_attachable = walker_busy_q & walker_attach_ok_i & ~walker_done;

  // merge and allocation
  dkt_wsched_merge #(
    .WALKERS        (WALKERS),
    .PENDING_ENTRIES(PENDING_ENTRIES),
    .LANES          (LANES)
  ) u_merge (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .active_i           (active_q),
    .miss_valid_i       (miss_valid_i),
    .miss_ready_o       (miss_ready_o),
    .miss_i             (miss_i),
    .walker_attachable_i(walker_attachable),
    .walker_key_i       (walker_key_q),
    .pending_valid_i    (pending_valid_q),
    .pending_key_i      (pending_key_q),
    .owner_o            (lane_owner),
    .alloc_o            (lane_alloc)
  );

  assign lane_accept = miss_valid_i & miss_ready_o;

  always_comb begin
    pending_alloc = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      pending_alloc |= lane_alloc[lane];
    end
  end

  // pending entries
  assign pending_valid_d = (pending_valid_q & ~(pending_taken & {PENDING_ENTRIES{start_fire}}))
                         | pending_alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q <= pending_valid_d;
    end
  end

  for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_pending
    miss_key_t key_d;
    logic [VMID_IDX_W-1:0] vmid_d;

    always_comb begin
      key_d  = '0;
      vmid_d = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_alloc[lane][entry]) begin
          key_d |= miss_key_t'{ctx_idx: miss_i[lane].ctx_idx, vpn: miss_i[lane].vpn};
          vmid_d |= miss_i[lane].vmid_idx;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_alloc[entry]) begin
        pending_key_q[entry]  <= key_d;
        pending_vmid_q[entry] <= vmid_d;
      end
    end

    always_comb begin
      pending_ref_o[entry] = '0;
      if (pending_valid_q[entry]) begin
        pending_ref_o[entry].valid    = 1'b1;
        pending_ref_o[entry].vmid_idx = pending_vmid_q[entry];
        pending_ref_o[entry].ctx_idx  = pending_key_q[entry].ctx_idx;
      end
    end
  end

  // walker records
  assign walker_busy_d = (walker_busy_q & ~walker_done) | walker_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_busy_q <= '0;
    end else begin
      walker_busy_q <= walker_busy_d;
    end
  end

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker
    always_ff @(posedge clk_i) begin
      if (walker_started[walker]) begin
        walker_key_q[walker] <= '{ctx_idx: start_q.ctx_idx, vpn: start_q.vpn};
      end
    end
  end

  // attach decode per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_slot
    logic [CORE_W+SLOT_W-1:0] number;

    assign number = {miss_i[lane].core, miss_i[lane].slot};
    assign lane_slot[lane] = lane_accept[lane] ? SLOTS'(1) << number : '0;
    assign lane_to_walker[lane] = lane_accept[lane] && !lane_owner[lane].pending;
    assign lane_to_start[lane] = lane_accept[lane] && lane_owner[lane] == start_entry_owner;
  end

  // slot owners
  assign done_owner = '{pending: 1'b0, index: RECORD_W'(done_i.walker)};
  assign start_entry_owner = '{pending: 1'b1, index: RECORD_W'(start_entry_q)};
  assign start_walker_owner = '{pending: 1'b0, index: RECORD_W'(start_q.walker)};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    slot_owner_t owner_next;
    logic moved;

    always_comb begin
      attach_any[slot]   = 1'b0;
      attach_owner[slot] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_slot[lane][slot]) begin
          attach_any[slot] = 1'b1;
          attach_owner[slot] |= lane_owner[lane];
        end
      end
    end

    assign released[slot] = done_fire && owned_q[slot] && owner_q[slot] == done_owner;

    assign owner_next = attach_any[slot] ? attach_owner[slot] : owner_q[slot];
    assign moved = start_fire && owner_next == start_entry_owner;
    assign owned_d[slot] = (owned_q[slot] || attach_any[slot]) && !released[slot];
    assign owner_d[slot] = moved ? start_walker_owner : owner_next;

    always_ff @(posedge clk_i) begin
      owner_q[slot] <= owner_d[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_d;
    end
  end

  // The classes of a walk are those of the slots that it holds, so a follower that joins a slot
  // in its slice while the walk runs is counted too. The owners are read as registered, a cycle
  // after an attach, which is long before a new walk reaches its vs leaf.
  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker_need
    vs_need_t need_d;

    always_comb begin
      need_d = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (owned_q[slot] && owner_q[slot] == slot_owner_t'{pending: 1'b0,
                                                             index: RECORD_W'(walker)}) begin
          need_d |= slot_need_i[slot];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walker_need_q[walker] <= '0;
      end else begin
        walker_need_q[walker] <= need_d;
      end
    end
  end

  assign walker_need_o = walker_need_q;

  // result broadcast
  assign bcast_o = '{valid: done_fire, slots: NUM_SLOTS'(released), result: done_i.result};

  // oldest pending entry on the lowest free walker
  dkt_age_matrix #(
    .WIDTH(PENDING_ENTRIES)
  ) u_age (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (pending_alloc),
    .req_i   (pending_valid_q & ~pending_taken),
    .oldest_o(oldest_grant),
    .found_o (oldest_found),
    .index_o (oldest_index)
  );

  assign free_walkers = walker_free_i & ~walker_busy_q
                      & ~({WALKERS{start_valid_q}} & (WALKERS'(1) << start_q.walker));

  dkt_find_first #(
    .WIDTH(WALKERS)
  ) u_free_walker (
    .req_i  (free_walkers),
    .grant_o(unused_free_grant),
    .index_o(free_index),
    .found_o(free_found)
  );

  always_comb begin
    oldest_key  = '0;
    oldest_vmid = '0;
    for (int entry = 0; entry < PENDING_ENTRIES; entry++) begin
      if (oldest_grant[entry]) begin
        oldest_key |= pending_key_q[entry];
        oldest_vmid |= pending_vmid_q[entry];
      end
    end
  end

  // the start is registered so that its fields are stable under backpressure
  assign start_load = !start_valid_q || start_ready_i;

  always_comb begin
    start_valid_d = start_valid_q;
    start_d       = start_q;
    start_entry_d = start_entry_q;
    if (start_load) begin
      start_valid_d = oldest_found && free_found;
      if (oldest_found && free_found) begin
        start_entry_d = oldest_index;
        start_d = '{
            walker: WALKER_W'(free_index),
            vpn: oldest_key.vpn,
            vmid_idx: oldest_vmid,
            ctx_idx: oldest_key.ctx_idx
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      start_q       <= '0;
      start_entry_q <= '0;
    end else begin
      start_valid_q <= start_valid_d;
      start_q       <= start_d;
      start_entry_q <= start_entry_d;
    end
  end

  assign start_valid_o = start_valid_q;
  assign start_o = start_q;

  // input protocol
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    `DKT_ASSUME(
        LaneStable,
        miss_valid_i[lane] && !miss_ready_o[lane] |=> miss_valid_i[lane] && $stable(miss_i[lane]))
    `DKT_ASSERT(AttachOnlyAttachable,
                lane_to_walker[lane] |-> walker_attachable[lane_owner[lane].index[WALKER_BITS-1:0]])
    `DKT_ASSERT(NoAttachOnDone,
                lane_to_walker[lane] && done_fire |-> lane_owner[lane] != done_owner)

    for (genvar other = lane + 1; other < LANES; other++) begin : g_pair
      `DKT_ASSUME(LaneSlotsDistinct, (lane_slot[lane] & lane_slot[other]) == '0)
    end
  end

  `DKT_ASSUME(DoneFromBusy, done_valid_i |-> walker_busy_q[done_i.walker[WALKER_BITS-1:0]])
  `DKT_ASSUME(DoneStable, done_valid_i && !done_ready_o |=> done_valid_i && $stable(done_i))
  `DKT_ASSUME(FreeWalkerIdle, (walker_free_i & walker_busy_q) == '0)

  // every attached slot sits in exactly one record
  `DKT_ASSUME(AttachUnownedSlot, (attach_any & owned_q) == '0)

  // ownership checks, also read by name in the proof
`ifdef DKT_ASSERT_LOGIC
  logic [SLOTS-1:0] owner_live;
  logic [PENDING_ENTRIES-1:0] pending_holds;
  logic [PENDING_ENTRIES-1:0] pending_unique;
  logic [WALKERS-1:0] walker_holds;
  logic [WALKERS-1:0] walker_referenced;
  logic start_key_held;
  logic [WALKER_BITS-1:0] start_walker;
  logic start_on_free;
  logic start_from_pending;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    logic live;

    assign live = owner_q[slot].pending ? pending_valid_q[owner_q[slot].index[PENDING_BITS-1:0]]
                                        : walker_busy_q[owner_q[slot].index[WALKER_BITS-1:0]];
    assign owner_live[slot] = !owned_q[slot] || live;
  end

  for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry_check
    logic [SLOTS-1:0] holds;
    logic [PENDING_ENTRIES-1:0] same_key;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_hold
      assign holds[slot] = owned_q[slot] && owner_q[slot].pending
                        && owner_q[slot].index == RECORD_W'(entry);
    end

    for (genvar other = 0; other < PENDING_ENTRIES; other++) begin : g_other
      if (other > entry) begin : g_higher
        assign same_key[other] = pending_valid_q[other]
                              && pending_key_q[other] == pending_key_q[entry];
      end else begin : g_lower
        assign same_key[other] = 1'b0;
      end
    end

    assign pending_holds[entry]  = !pending_valid_q[entry] || holds != '0;
    assign pending_unique[entry] = !pending_valid_q[entry] || same_key == '0;
  end

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker_check
    logic [SLOTS-1:0] holds;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_hold
      assign holds[slot] = owned_q[slot] && !owner_q[slot].pending
                        && owner_q[slot].index == RECORD_W'(walker);
    end

    assign walker_holds[walker] = !walker_busy_q[walker] || holds != '0;
    assign walker_referenced[walker] = holds != '0;
  end

  assign start_key_held = pending_key_q[start_entry_q].ctx_idx == start_o.ctx_idx
                        && pending_key_q[start_entry_q].vpn == start_o.vpn;
  assign start_walker = start_o.walker[WALKER_BITS-1:0];
  assign start_on_free = !start_valid_o
                      || (walker_free_i[start_walker] && !walker_busy_q[start_walker]);
  assign start_from_pending = !start_valid_o || (pending_valid_q[start_entry_q] && start_key_held);

  `DKT_ASSERT(OwnerIsLive, owner_live == '1)
  `DKT_ASSERT(PendingHoldsSlot, pending_holds == '1)
  `DKT_ASSERT(WalkerHoldsSlot, walker_holds == '1)
  `DKT_ASSERT(FreedUnreferenced, (walker_referenced & ~walker_busy_q) == '0)
  `DKT_ASSERT(PendingKeyUnique, pending_unique == '1)
  `DKT_ASSERT(StartOnFreeWalker, start_on_free)
  `DKT_ASSERT(StartFromPending, start_from_pending)
`endif

  // slot owners and keys rebuilt from the ports
`ifndef SYNTHESIS
  logic [SLOTS-1:0] port_accepted;
  logic [SLOTS-1:0] port_released;
  logic [SLOTS-1:0] port_owned_q;
  miss_key_t [SLOTS-1:0] port_key_q;
  logic [SLOTS-1:0] owner_key_matches;

  always_comb begin
    port_accepted = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (miss_valid_i[lane] && miss_ready_o[lane]) begin
        port_accepted |= SLOTS'(1) << {miss_i[lane].core, miss_i[lane].slot};
      end
    end
  end

  assign port_released = bcast_o.valid ? SLOTS'(bcast_o.slots) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_owned_q <= '0;
    end else begin
      port_owned_q <= (port_owned_q & ~port_released) | port_accepted;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_port_slot
    miss_key_t key_d;
    miss_key_t owner_key;

    always_comb begin
      key_d = port_key_q[slot];
      for (int lane = 0; lane < LANES; lane++) begin
        if (miss_valid_i[lane] && miss_ready_o[lane]
            && {miss_i[lane].core, miss_i[lane].slot} == (CORE_W + SLOT_W)'(slot)) begin
          key_d = '{ctx_idx: miss_i[lane].ctx_idx, vpn: miss_i[lane].vpn};
        end
      end
    end

    always_ff @(posedge clk_i) begin
      port_key_q[slot] <= key_d;
    end

    assign owner_key = owner_q[slot].pending ? pending_key_q[owner_q[slot].index[PENDING_BITS-1:0]]
                                             : walker_key_q[owner_q[slot].index[WALKER_BITS-1:0]];
    assign owner_key_matches[slot] = !port_owned_q[slot] || owner_key == port_key_q[slot];
  end

  `DKT_ASSERT(OwnedExact, owned_q == port_owned_q)
  `DKT_ASSERT(OwnerKeyMatches, owner_key_matches == '1)
`endif

  // start and broadcast
  `DKT_ASSERT(StartStable, start_valid_o && !start_ready_i |=> start_valid_o && $stable(start_o))
  `DKT_ASSERT(BroadcastHasSlots, bcast_o.valid |-> bcast_o.slots != '0)
  `DKT_ASSERT(BroadcastOnlyOnDone, !bcast_o.valid |-> bcast_o.slots == '0)

  // outputs known
  `DKT_ASSERT_KNOWN(MissReadyKnown, miss_ready_o)
  `DKT_ASSERT_KNOWN(StartValidKnown, start_valid_o)
  `DKT_ASSERT(StartKnown, start_valid_o |-> !$isunknown(start_o))
  `DKT_ASSERT_KNOWN(DoneReadyKnown, done_ready_o)
  `DKT_ASSERT_KNOWN(BroadcastValidKnown, bcast_o.valid)
  `DKT_ASSERT_KNOWN(BroadcastSlotsKnown, bcast_o.slots)
  `DKT_ASSERT(BroadcastResultKnown, bcast_o.valid |-> !$isunknown(bcast_o.result))
  `DKT_ASSERT_KNOWN(PendingRefKnown, pending_ref_o)
  `DKT_ASSERT_KNOWN(WalkerNeedKnown, walker_need_o)

  // coverage
  `DKT_COVER(FourLaneMerge, lane_accept == '1 && pending_alloc != '0 && $onehot(pending_alloc))
  `DKT_COVER(QueueFullBackpressure,
             pending_valid_q == '1 && miss_valid_i != '0 && (miss_valid_i & ~miss_ready_o) != '0)
  `DKT_COVER(AttachOnBroadcast, done_fire && lane_to_walker != '0)
  `DKT_COVER(AttachWhileMoving, start_fire && lane_to_start != '0)

endmodule
