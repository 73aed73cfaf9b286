`include "dkt_assert.svh"

module dkt_scrub
  import dkt_pkg::*;
  import dkt_scrub_pkg::*;
  import dkt_l2_pkg::l2_set_t;
  import dkt_gtlb_pkg::gtlb_set_t;
(
  input logic clk_i,
  input logic rst_ni,

  // context tables
  input  logic urgent_i,
  output logic sweep_start_o,
  output logic sweep_done_o,

  // l2 banks
  output logic    [L2_BANKS-1:0] l2_valid_o,
  input  logic    [L2_BANKS-1:0] l2_ready_i,
  output l2_set_t [L2_BANKS-1:0] l2_set_o,

  // g-stage tlb
  output logic      gtlb_valid_o,
  input  logic      gtlb_ready_i,
  output gtlb_set_t gtlb_set_o,

  output logic urgent_o
);

  localparam int unsigned L2_SET_W = $clog2(L2_SETS);
  localparam int unsigned GTLB_SET_W = $clog2(GTLB_SETS);
  localparam int unsigned DRAIN_W = $clog2(SCRUB_LATENCY + 1);
  localparam logic [L2_SET_W-1:0] L2_LAST = L2_SET_W'(L2_SETS - 1);
  localparam logic [GTLB_SET_W-1:0] GTLB_LAST = GTLB_SET_W'(GTLB_SETS - 1);

  sweep_state_e state_d;
  sweep_state_e state_q;
  logic [L2_BANKS-1:0] l2_pending_d;
  logic [L2_BANKS-1:0] l2_pending_q;
  logic [L2_BANKS-1:0][L2_SET_W-1:0] l2_set_d;
  logic [L2_BANKS-1:0][L2_SET_W-1:0] l2_set_q;
  logic gtlb_pending_d;
  logic gtlb_pending_q;
  logic [GTLB_SET_W-1:0] gtlb_set_d;
  logic [GTLB_SET_W-1:0] gtlb_set_q;
  logic [DRAIN_W-1:0] drain_d;
  logic [DRAIN_W-1:0] drain_q;
  logic urgent_q;

  if (SCRUB_LATENCY < 1) begin : g_latency_check
    $error("dkt_scrub needs SCRUB_LATENCY >= 1");
  end

  // set offers
  assign l2_valid_o = state_q == SWEEP_SCAN ? l2_pending_q : '0;
  assign l2_set_o = l2_set_q;
  assign gtlb_valid_o = state_q == SWEEP_SCAN && gtlb_pending_q;
  assign gtlb_set_o = gtlb_set_q;

  always_comb begin
    l2_pending_d = l2_pending_q;
    l2_set_d = l2_set_q;
    gtlb_pending_d = gtlb_pending_q;
    gtlb_set_d = gtlb_set_q;

    if (state_q == SWEEP_START) begin
      l2_pending_d = '1;
      l2_set_d = '0;
      gtlb_pending_d = 1'b1;
      gtlb_set_d = '0;
    end

    for (int bank = 0; bank < L2_BANKS; bank++) begin
      if (l2_valid_o[bank] && l2_ready_i[bank]) begin
        l2_set_d[bank] = l2_set_q[bank] + L2_SET_W'(1);
        l2_pending_d[bank] = l2_set_q[bank] != L2_LAST;
      end
    end

    if (gtlb_valid_o && gtlb_ready_i) begin
      gtlb_set_d = gtlb_set_q + GTLB_SET_W'(1);
      gtlb_pending_d = gtlb_set_q != GTLB_LAST;
    end
  end

  // sweep sequence
  always_comb begin
    state_d = state_q;
    drain_d = drain_q;

    unique case (state_q)
      SWEEP_IDLE:  state_d = SWEEP_START;
      SWEEP_START: state_d = SWEEP_SCAN;
      SWEEP_SCAN: begin
        if (l2_pending_d == '0 && !gtlb_pending_d) begin
          state_d = SWEEP_DRAIN;
          drain_d = DRAIN_W'(SCRUB_LATENCY - 1);
        end
      end
      SWEEP_DRAIN: begin
        if (drain_q == '0) begin
          state_d = SWEEP_START;
        end else begin
          drain_d = drain_q - DRAIN_W'(1);
        end
      end
    endcase
  end

  assign sweep_start_o = state_q == SWEEP_START;
  assign sweep_done_o  = state_q == SWEEP_DRAIN && drain_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SWEEP_IDLE;
      l2_pending_q <= '0;
      l2_set_q <= '0;
      gtlb_pending_q <= 1'b0;
      gtlb_set_q <= '0;
      drain_q <= '0;
      urgent_q <= 1'b0;
    end else begin
      state_q <= state_d;
      l2_pending_q <= l2_pending_d;
      l2_set_q <= l2_set_d;
      gtlb_pending_q <= gtlb_pending_d;
      gtlb_set_q <= gtlb_set_d;
      drain_q <= drain_d;
      urgent_q <= urgent_i;
    end
  end

  assign urgent_o = urgent_q;

  `DKT_ASSERT(ScanOnlyOffers, state_q == SWEEP_SCAN || (l2_valid_o == '0 && !gtlb_valid_o))
  `DKT_ASSERT(DoneAfterScan, !sweep_done_o || (l2_pending_q == '0 && !gtlb_pending_q))
  `DKT_ASSERT(L2OfferHeld, ($past(l2_valid_o) & ~$past(l2_ready_i) & ~l2_valid_o) == '0)
  `DKT_ASSERT(GtlbOfferHeld, !($past(gtlb_valid_o) && !$past(gtlb_ready_i)) || gtlb_valid_o)
  `DKT_ASSERT_KNOWN(ReadyKnown, {l2_ready_i, gtlb_ready_i})

endmodule
