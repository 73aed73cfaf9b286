module dkt_wsched_formal
  import dkt_pkg::*;
  import dkt_wsched_pkg::*;
#(
  parameter  int WALKERS         = 2,
  parameter  int PENDING_ENTRIES = 2,
  parameter  int LANES           = 2,
  parameter  int SLOTS           = 4,
  localparam int NUMBER_W        = $clog2(SLOTS),
  localparam int WALKER_BITS     = $clog2(WALKERS)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic     [LANES-1:0]               miss_valid_i,
  input logic     [LANES-1:0][NUMBER_W-1:0] miss_number_i,
  input logic     [LANES-1:0]               miss_vpn_i,
  input logic     [LANES-1:0]               miss_ctx_i,
  input logic     [LANES-1:0]               miss_force_i,
  input vs_need_t [SLOTS-1:0]               slot_need_i,

  input logic                   start_ready_i,
  input logic [    WALKERS-1:0] attach_ok_i,
  input logic [    WALKERS-1:0] release_i,
  input logic                   done_valid_i,
  input logic [WALKER_BITS-1:0] done_walker_i
);

  typedef struct packed {
    logic [NUMBER_W-1:0] number;
    logic vpn;
    logic ctx;
    logic force_walk;
  } lane_miss_t;

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  lane_miss_t [LANES-1:0] lane_miss;
  miss_req_t [LANES-1:0] lane_req;
  logic [LANES-1:0] held_q;
  lane_miss_t [LANES-1:0] held_miss_q;

  logic start_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  walk_start_t start;
  walk_bcast_t bcast;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_fire;
  logic [WALKERS-1:0] walker_free;
  logic [WALKERS-1:0] walker_attach_ok;
  logic [WALKERS-1:0] walk_busy_q;
  logic [WALKERS-1:0] walk_answered_q;
  logic done_valid;
  logic done_ready;
  walk_done_t done;
  logic [SLOTS-1:0] released;

  logic [SLOTS-1:0] accepted;
  logic [SLOTS-1:0] owned_q;
  logic [SLOTS-1:0][1:0] slot_key_q;
  logic [SLOTS-1:0] key_matches;
  logic [LANES-1:0] forced_pending;
  vs_need_t [WALKERS-1:0] walker_need;
  vs_need_t [WALKERS-1:0] need_expected_q;

  // a lane holds its miss until taken, and offers only a slot that is neither owned nor offered
  always_comb begin
    logic [SLOTS-1:0] offered;

    offered = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (held_q[lane]) begin
        offered[held_miss_q[lane].number] = 1'b1;
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      lane_miss[lane] = held_q[lane] ? held_miss_q[lane] : '{
          number: miss_number_i[lane],
          vpn: miss_vpn_i[lane],
          ctx: miss_ctx_i[lane],
          force_walk: miss_force_i[lane]
      };
      lane_valid[lane] = held_q[lane]
                      || (miss_valid_i[lane] && !offered[miss_number_i[lane]]
                          && !u_sched.owned_q[miss_number_i[lane]]);
      if (lane_valid[lane] && !held_q[lane]) begin
        offered[lane_miss[lane].number] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= lane_valid & ~lane_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    held_miss_q <= lane_miss;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [CORE_W+SLOT_W-1:0] number;

    assign number = (CORE_W + SLOT_W)'(lane_miss[lane].number);
    assign lane_req[lane] = '{
            core: number[CORE_W+SLOT_W-1:SLOT_W],
            slot: number[SLOT_W-1:0],
            vpn: VPN_W'(lane_miss[lane].vpn),
            vmid_idx: '0,
            ctx_idx: CTX_IDX_W'(lane_miss[lane].ctx),
            force_walk: lane_miss[lane].force_walk
        };

    assign forced_pending[lane] = !(lane_valid[lane] && lane_ready[lane]
                                    && lane_miss[lane].force_walk)
                               || u_sched.lane_owner[lane].pending;

  end

  // walker side, which frees a walker some time after its result
  assign start_fire = start_valid && start_ready_i;
  assign walker_free = ~walk_busy_q;
  assign walker_attach_ok = attach_ok_i & walk_busy_q;
  assign done_valid = done_valid_i && int'(done_walker_i) < WALKERS
                    && walk_busy_q[done_walker_i] && !walk_answered_q[done_walker_i];
  assign done = '{walker: WALKER_W'(done_walker_i), result: '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q     <= '0;
      walk_answered_q <= '0;
    end else begin
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (start_fire && start.walker == WALKER_W'(walker)) begin
          walk_busy_q[walker]     <= 1'b1;
          walk_answered_q[walker] <= 1'b0;
        end else if (walk_answered_q[walker] && release_i[walker]) begin
          walk_busy_q[walker]     <= 1'b0;
          walk_answered_q[walker] <= 1'b0;
        end else if (done_valid && done_ready && done_walker_i == WALKER_BITS'(walker)) begin
          walk_answered_q[walker] <= 1'b1;
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dkt_wsched #(
    .WALKERS        (WALKERS),
    .PENDING_ENTRIES(PENDING_ENTRIES),
    .LANES          (LANES),
    .SLOTS          (SLOTS)
  ) u_sched (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .miss_valid_i      (lane_valid),
    .miss_ready_o      (lane_ready),
    .miss_i            (lane_req),
    .start_valid_o     (start_valid),
    .start_ready_i     (start_ready_i),
    .start_o           (start),
    .walker_free_i     (walker_free),
    .walker_attach_ok_i(walker_attach_ok),
    .slot_need_i       (slot_need_i),
    .walker_need_o     (walker_need),
    .done_valid_i      (done_valid),
    .done_ready_o      (done_ready),
    .done_i            (done),
    .bcast_o           (bcast),
    .pending_ref_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reference slot set with the key of each miss
  assign released = SLOTS'(bcast.slots);

  always_comb begin
    accepted = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane] && lane_ready[lane]) begin
        accepted[lane_miss[lane].number] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~released) | accepted;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane] && lane_ready[lane]) begin
        slot_key_q[lane_miss[lane].number] <= {lane_miss[lane].vpn, lane_miss[lane].ctx};
      end
    end
  end

  // an owned slot sits with a record of its own key
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    slot_owner_t owner;
    miss_key_t   key;

    assign owner = u_sched.owner_q[slot];
    assign key = owner.pending ? u_sched.pending_key_q[owner.index[$clog2(
        PENDING_ENTRIES
    )-1:0]] : u_sched.walker_key_q[owner.index[WALKER_BITS-1:0]];
    assign key_matches[slot] = !owned_q[slot]
                            || (key.vpn == VPN_W'(slot_key_q[slot][1])
                                && key.ctx_idx == CTX_IDX_W'(slot_key_q[slot][0]));
  end

  // classes of the slots each walker holds, one cycle late
  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker_need
    vs_need_t need_d;

    always_comb begin
      need_d = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (owned_q[slot] && !u_sched.owner_q[slot].pending
            && u_sched.owner_q[slot].index == RECORD_W'(walker)) begin
          need_d |= slot_need_i[slot];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        need_expected_q[walker] <= '0;
      end else begin
        need_expected_q[walker] <= need_d;
      end
    end
  end

  // environment as the unit expects it
  EnvDoneFromBusy :
  assert property (@(posedge clk_i) !rst_ni || !done_valid || u_sched.walker_busy_q[done_walker_i]);
  EnvFreeWalkerIdle :
  assert property (@(posedge clk_i) !rst_ni || (walker_free & u_sched.walker_busy_q) == '0);
  EnvAttachUnowned :
  assert property (@(posedge clk_i) !rst_ni || (u_sched.attach_any & u_sched.owned_q) == '0);

  // unit checks
  OwnerIsLive :
  assert property (@(posedge clk_i) !rst_ni || u_sched.owner_live == '1);
  PendingHoldsSlot :
  assert property (@(posedge clk_i) !rst_ni || u_sched.pending_holds == '1);
  WalkerHoldsSlot :
  assert property (@(posedge clk_i) !rst_ni || u_sched.walker_holds == '1);
  FreedUnreferenced :
  assert property (@(posedge clk_i) !rst_ni
                   || (u_sched.walker_referenced & ~u_sched.walker_busy_q) == '0);
  PendingKeyUnique :
  assert property (@(posedge clk_i) !rst_ni || u_sched.pending_unique == '1);
  StartOnFreeWalker :
  assert property (@(posedge clk_i) !rst_ni || u_sched.start_on_free);
  StartFromPending :
  assert property (@(posedge clk_i) !rst_ni || u_sched.start_from_pending);

  // against the reference
  // OwnedExact and OwnerKeyMatches are also in the unit, behind SYNTHESIS, which this proof defines
  OwnedExact :
  assert property (@(posedge clk_i) !rst_ni || u_sched.owned_q == owned_q);
  ReleaseOwned :
  assert property (@(posedge clk_i) !rst_ni || (released & ~owned_q) == '0);
  OwnerKeyMatches :
  assert property (@(posedge clk_i) !rst_ni || key_matches == '1);
  WalkerNeedFromSlots :
  assert property (@(posedge clk_i) !rst_ni || walker_need == need_expected_q);
  ForcedOwnerPending :
  assert property (@(posedge clk_i) !rst_ni || forced_pending == '1);

`ifdef FORMAL
  logic [LANES-1:0] forced_beside_walker;

  // a forced lane taken while a walker of its key could take it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_forced_cover
    always_comb begin
      forced_beside_walker[lane] = 1'b0;
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (u_sched.walker_attachable[walker]
            && u_sched.walker_key_q[walker].vpn == lane_req[lane].vpn
            && u_sched.walker_key_q[walker].ctx_idx == lane_req[lane].ctx_idx) begin
          forced_beside_walker[lane] = lane_valid[lane] && lane_ready[lane]
                                    && lane_miss[lane].force_walk;
        end
      end
    end
  end

  ReleaseTwo :
  cover property (@(posedge clk_i) rst_ni && $countones(released) == 2);
  AttachWhileMoving :
  cover property (@(posedge clk_i) rst_ni && start_fire && u_sched.lane_to_start != '0);
  AttachOnDone :
  cover property (@(posedge clk_i) rst_ni && done_valid && u_sched.lane_to_walker != '0);
  ForcedBesideWalker :
  cover property (@(posedge clk_i) rst_ni && forced_beside_walker != '0);
  AllBusy :
  cover property (@(posedge clk_i) rst_ni && u_sched.pending_valid_q == '1
                  && u_sched.walker_busy_q == '1);

  `include "dkt_formal_start.svh"
`endif

endmodule
