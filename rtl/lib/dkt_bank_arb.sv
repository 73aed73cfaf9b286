`include "dkt_assert.svh"

module dkt_bank_arb #(
  parameter  int unsigned AGE_LIMIT        = 8,
  // An urgent scrub ages like a fill and takes a guard cycle after an aged fill at worst,
  // so it waits one closed guard cycle, the fill and a second closed cycle past AGE_LIMIT.
  localparam int unsigned SCRUB_WAIT_LIMIT = AGE_LIMIT + 3,
  localparam int unsigned AGE_W            = $clog2(SCRUB_WAIT_LIMIT + 2)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic alive_i,

  // requests
  input logic probe_valid_i,
  input logic fill_valid_i,
  input logic scrub_valid_i,
  input logic scrub_urgent_i,
  input logic lookup_valid_i,
  input logic lookup_aged_i,
  input logic lookup_pending_i,

  // owner of the bank cycle
  output logic fill_grant_o,
  output logic probe_grant_o,
  output logic scrub_grant_o,
  output logic lookup_grant_o,
  output logic scrub_ready_o
);

  logic [AGE_W-1:0] fill_age_q;
  logic [AGE_W-1:0] scrub_age_q;
  logic guard_used_d;
  logic guard_used_q;
  logic guard_open;
  logic fill_aged;
  logic scrub_aged;
  logic fill_guarded;
  logic scrub_guarded;
  logic lookup_guarded;
  logic lookup_first;

  // A fill, urgent scrub or lookup that has waited AGE_LIMIT cycles takes the next bank cycle
  // ahead of probes, in that order. The guard then stays shut for a cycle, so probes keep at
  // least half of the bank.
  assign guard_open = !guard_used_q;
  assign fill_aged = fill_valid_i && fill_age_q >= AGE_W'(AGE_LIMIT);
  assign scrub_aged = scrub_valid_i && scrub_urgent_i && scrub_age_q >= AGE_W'(AGE_LIMIT);
  assign fill_guarded = guard_open && fill_aged;
  assign scrub_guarded = guard_open && scrub_aged && !fill_aged;
  assign lookup_guarded = guard_open && lookup_aged_i;
  assign guard_used_d = guard_open && (fill_aged || scrub_aged || lookup_aged_i);

  // a scrub that is not urgent takes only a cycle that no lookup wants
  assign scrub_ready_o = alive_i && (scrub_guarded ||
      !(guard_open && (fill_aged || lookup_aged_i)) && !probe_valid_i && !fill_valid_i &&
      (scrub_urgent_i || !lookup_pending_i));

  // Each grant is decoded on its own, so that lookup_valid_i is the only late term of the
  // lookup grant and reaches no other.
  assign fill_grant_o = fill_guarded ||
      !scrub_guarded && !lookup_guarded && !probe_valid_i && fill_valid_i;
  assign scrub_grant_o = scrub_guarded || scrub_valid_i && scrub_ready_o;
  assign lookup_first = !fill_guarded && !scrub_guarded &&
      (lookup_guarded || !probe_valid_i && !fill_valid_i &&
       !(scrub_valid_i && alive_i && scrub_urgent_i));
  assign lookup_grant_o = lookup_valid_i && lookup_first;
  assign probe_grant_o = !fill_guarded && !scrub_guarded && !lookup_guarded && probe_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_age_q   <= '0;
      scrub_age_q  <= '0;
      guard_used_q <= 1'b0;
    end else begin
      guard_used_q <= guard_used_d;
      if (!fill_valid_i || fill_grant_o) begin
        fill_age_q <= '0;
      end else if (fill_age_q != '1) begin
        fill_age_q <= fill_age_q + 1'b1;
      end
      if (!scrub_valid_i || !scrub_urgent_i || scrub_grant_o) begin
        scrub_age_q <= '0;
      end else if (scrub_age_q != '1) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic order_fill;
  logic order_probe;
  logic order_scrub;
  logic order_lookup;

  // the same order as one priority chain
  always_comb begin
    order_fill   = 1'b0;
    order_probe  = 1'b0;
    order_scrub  = 1'b0;
    order_lookup = 1'b0;
    if (fill_guarded) begin
      order_fill = 1'b1;
    end else if (scrub_guarded) begin
      order_scrub = 1'b1;
    end else if (lookup_guarded) begin
      order_lookup = 1'b1;
    end else if (probe_valid_i) begin
      order_probe = 1'b1;
    end else if (fill_valid_i) begin
      order_fill = 1'b1;
    end else if (scrub_valid_i && scrub_ready_o) begin
      order_scrub = 1'b1;
    end else if (lookup_valid_i) begin
      order_lookup = 1'b1;
    end
  end

  `DKT_ASSERT(FillInOrder, fill_grant_o == order_fill)
  `DKT_ASSERT(ProbeInOrder, probe_grant_o == order_probe)
  `DKT_ASSERT(ScrubInOrder, scrub_grant_o == order_scrub)
  `DKT_ASSERT(LookupInOrder, lookup_grant_o == order_lookup)
`endif

  `DKT_ASSERT(AgedLookupWaits, lookup_aged_i |-> lookup_valid_i)
  `DKT_ASSERT(LookupPending, lookup_valid_i |-> lookup_pending_i)
  `DKT_ASSERT(ScrubOwnsBank, scrub_valid_i && scrub_ready_o |-> scrub_grant_o)
  `DKT_ASSERT(UrgentScrubBounded,
              scrub_valid_i && scrub_urgent_i |-> scrub_age_q <= AGE_W'(SCRUB_WAIT_LIMIT))
  `DKT_ASSERT(GuardAlternates, guard_used_q |-> !guard_used_d)
  `DKT_ASSERT_ONEHOT0(OneOwner, {fill_grant_o, probe_grant_o, scrub_grant_o, lookup_grant_o})
  `DKT_ASSERT_KNOWN(GrantKnown, {fill_grant_o, probe_grant_o, scrub_grant_o, lookup_grant_o,
                                 scrub_ready_o})

endmodule
