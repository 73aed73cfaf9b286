`include "dkt_assert.svh"

module dkt_gtlb_arb
  import dkt_pkg::*;
  import dkt_gtlb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic alive_i,

  // requesters of the ram
  input logic probe_read_i,
  input logic fill_request_i,
  input logic fill_write_i,
  input logic slot_lookup_i,
  input logic new_lookup_i,
  input logic new_request_i,

  input  logic scrub_valid_i,
  output logic scrub_ready_o,
  input  logic scrub_urgent_i,

  output gtlb_op_e op_o
);

  localparam int unsigned AGE_W = $clog2(SCRUB_WAIT_LIMIT + 2);

  logic [AGE_W-1:0] fill_age_q;
  logic [AGE_W-1:0] lookup_age_q;
  logic [AGE_W-1:0] scrub_age_q;
  logic fill_aged;
  logic lookup_aged;
  logic scrub_aged;
  logic scrub_guarded;
  logic guard_used_q;
  logic guard_open;
  logic fill_granted;
  gtlb_op_e op;

  // A fill, urgent scrub or lookup that has waited AGE_LIMIT cycles takes the next ram cycle
  // ahead of probes, in that order. The guard then stays shut for a cycle, so probes keep at
  // least half the ram and a stream of address fences cannot starve the walkers or the sweep.
  assign guard_open = !guard_used_q;
  assign fill_aged = fill_request_i && fill_age_q >= AGE_W'(AGE_LIMIT);
  assign lookup_aged = slot_lookup_i && lookup_age_q >= AGE_W'(AGE_LIMIT);
  assign scrub_aged = scrub_valid_i && scrub_urgent_i && scrub_age_q >= AGE_W'(AGE_LIMIT);
  assign scrub_guarded = guard_open && scrub_aged && !fill_aged;

  // an idle cycle is one that no lookup wants, a new request included
  assign scrub_ready_o = alive_i && (scrub_guarded
                      || !(guard_open && (fill_aged || lookup_aged)) && !probe_read_i
                      && !fill_request_i && (scrub_urgent_i || !slot_lookup_i && !new_request_i));

  always_comb begin
    op = OP_IDLE;
    if (guard_open && fill_aged) begin
      op = fill_write_i ? OP_FILL_WRITE : OP_FILL_READ;
    end else if (scrub_guarded) begin
      op = OP_SCRUB;
    end else if (guard_open && lookup_aged) begin
      op = OP_LOOKUP;
    end else if (probe_read_i) begin
      op = OP_PROBE;
    end else if (fill_request_i) begin
      op = fill_write_i ? OP_FILL_WRITE : OP_FILL_READ;
    end else if (scrub_valid_i && scrub_ready_o) begin
      op = OP_SCRUB;
    end else if (slot_lookup_i || new_lookup_i) begin
      op = OP_LOOKUP;
    end
  end

  assign op_o = op;
  assign fill_granted = op == OP_FILL_READ || op == OP_FILL_WRITE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_age_q   <= '0;
      lookup_age_q <= '0;
      scrub_age_q  <= '0;
      guard_used_q <= 1'b0;
    end else begin
      guard_used_q <= guard_open && (fill_aged || lookup_aged || scrub_aged);
      if (!fill_request_i || fill_granted) begin
        fill_age_q <= '0;
      end else if (fill_age_q != '1) begin
        fill_age_q <= fill_age_q + 1'b1;
      end
      if (!slot_lookup_i || op == OP_LOOKUP) begin
        lookup_age_q <= '0;
      end else if (lookup_age_q != '1) begin
        lookup_age_q <= lookup_age_q + 1'b1;
      end
      if (!scrub_valid_i || !scrub_urgent_i || op == OP_SCRUB) begin
        scrub_age_q <= '0;
      end else if (scrub_age_q != '1) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end
  end

  `DKT_ASSERT(ScrubTakenWhenGranted, (scrub_valid_i && scrub_ready_o) == (op == OP_SCRUB))
  `DKT_ASSERT(UrgentScrubBounded,
              !(scrub_valid_i && scrub_urgent_i) || scrub_age_q <= AGE_W'(SCRUB_WAIT_LIMIT))
  `DKT_ASSERT(GuardAlternates, !guard_used_q || !$past(guard_used_q))
  `DKT_ASSERT(FillGrantedOnlyWhenAsked, !fill_granted || fill_request_i)
  `DKT_ASSERT_KNOWN(RequestsKnown, {probe_read_i, fill_request_i, slot_lookup_i, new_lookup_i})

endmodule
