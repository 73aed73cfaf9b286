`include "dkt_assert.svh"

module dkt_sdn_relookup
  import dkt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // l2 lookups of the slices, observed at their handshake
  input logic    [NUM_CORES-1:0] l2_req_valid_i,
  input logic    [NUM_CORES-1:0] l2_req_ready_i,
  // the slot and relookup bit only
  /* verilator lint_off UNUSEDSIGNAL */
  input l2_req_t [NUM_CORES-1:0] l2_req_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // miss slots that are not free
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_ref_t [NUM_SLOTS-1:0] slot_ref_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // walk results, and the walkers' own hold, which joins the one raised here
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_bcast_t walk_bcast_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        walk_hold_i,
  output logic        restart_hold_o
);

  localparam int unsigned COUNT_W = $clog2(RESTART_LIMIT + 1);

  logic [NUM_SLOTS-1:0] slot_busy;
  logic [NUM_SLOTS-1:0] sent;
  logic [NUM_SLOTS-1:0] relooked;
  logic [NUM_SLOTS-1:0] counted;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] relookups_d;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] relookups_q;
  logic [NUM_SLOTS-1:0] at_limit;
  logic [NUM_SLOTS-1:0] reached;
  logic [NUM_SLOTS-1:0] held_d;
  logic [NUM_SLOTS-1:0] held_q;
  logic hold_d;
  logic hold_q;

  // lookup handshakes per slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_busy[slot] = slot_ref_i[slot].valid;
    end
    sent     = '0;
    relooked = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (l2_req_valid_i[core] && l2_req_ready_i[core]) begin
        sent[core*L1_SLOTS+int'(l2_req_i[core].slot)]     = 1'b1;
        relooked[core*L1_SLOTS+int'(l2_req_i[core].slot)] = l2_req_i[core].relookup;
      end
    end
  end

  // The slot marks the lookup that follows a discard, the only kind a fence makes necessary. A
  // first lookup, or a forced walk that no discard preceded, is not counted.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign counted[slot] = relooked[slot] && relookups_q[slot] != COUNT_W'(RESTART_LIMIT);

    always_comb begin
      if (!slot_busy[slot]) begin
        relookups_d[slot] = '0;
      end else if (counted[slot]) begin
        relookups_d[slot] = relookups_q[slot] + 1'b1;
      end else begin
        relookups_d[slot] = relookups_q[slot];
      end
    end

    // decoded from the next count, so the hold rises in the cycle after the handshake
    assign at_limit[slot] = relookups_d[slot] == COUNT_W'(RESTART_LIMIT);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        relookups_q[slot] <= '0;
      end else begin
        relookups_q[slot] <= relookups_d[slot];
      end
    end
  end

  // A slot reached by a walk result while a walker is at its limit keeps the hold up until it
  // is answered. The walker hold falls when that walker is freed, and a fence let in then would
  // send the slot back for a new walk whose count starts at zero.
  assign reached = walk_bcast_i.valid && walk_hold_i ? walk_bcast_i.slots : '0;
  assign held_d  = (held_q | reached) & slot_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  dkt_any_match #(
    .WIDTH(NUM_SLOTS)
  ) u_any (
    .in_i (at_limit | held_d),
    .any_o(hold_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign restart_hold_o = walk_hold_i || hold_q;

  `DKT_ASSERT(LookupFromBusySlot, (sent & ~slot_busy) == '0)
  `DKT_ASSERT_KNOWN(HoldKnown, hold_q)

  // hold in the cycle after the lookup that reaches the limit
`ifndef SYNTHESIS
  logic [NUM_SLOTS-1:0] reaching;
  logic [NUM_SLOTS-1:0] limit_reached;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      reaching[slot] = slot_busy[slot] && counted[slot]
                    && relookups_q[slot] == COUNT_W'(RESTART_LIMIT - 1);
      limit_reached[slot] = relookups_q[slot] == COUNT_W'(RESTART_LIMIT);
    end
  end

  `DKT_ASSERT(HoldAfterLimitLookup, reaching != '0 |=> restart_hold_o)
  `DKT_ASSERT(HoldMatchesCounts, hold_q == (limit_reached != '0 || held_q != '0))
`endif

endmodule
