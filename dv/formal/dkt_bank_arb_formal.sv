module dkt_bank_arb_formal #(
  parameter  int AGE_LIMIT = 8,
  localparam int AGE_W     = $clog2(AGE_LIMIT + 5),
  localparam int WAIT_W    = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic alive_i,
  input logic probe_valid_i,
  input logic fill_valid_i,
  input logic scrub_valid_i,
  input logic scrub_urgent_i,
  input logic lookup_valid_i,
  input logic lookup_aged_i,
  input logic lookup_pending_i
);

  localparam logic [AGE_W-1:0] FILL_AGE_LIMIT = AGE_W'(AGE_LIMIT + 1);
  localparam logic [AGE_W-1:0] SCRUB_AGE_LIMIT = AGE_W'(AGE_LIMIT + 3);
  localparam logic [WAIT_W-1:0] AGED_WAIT_LIMIT = WAIT_W'(5);

  logic unused_fill_grant;
  logic unused_probe_grant;
  logic unused_scrub_grant;
  logic lookup_grant;
  logic unused_scrub_ready;
  logic [WAIT_W-1:0] aged_wait_q;

  dkt_bank_arb #(
    .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alive_i         (alive_i),
    .probe_valid_i   (probe_valid_i),
    .fill_valid_i    (fill_valid_i),
    .scrub_valid_i   (scrub_valid_i),
    .scrub_urgent_i  (scrub_urgent_i),
    .lookup_valid_i  (lookup_valid_i),
    .lookup_aged_i   (lookup_aged_i),
    .lookup_pending_i(lookup_pending_i),
    .fill_grant_o    (unused_fill_grant),
    .probe_grant_o   (unused_probe_grant),
    .scrub_grant_o   (unused_scrub_grant),
    .lookup_grant_o  (lookup_grant),
    .scrub_ready_o   (unused_scrub_ready)
  );

  // aged lookup cycles without a grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_wait_q <= '0;
    end else if (!lookup_aged_i || lookup_grant) begin
      aged_wait_q <= '0;
    end else if (aged_wait_q != '1) begin
      aged_wait_q <= aged_wait_q + 1'b1;
    end
  end

  // ages stay below saturation
  FillAgeBounded :
  assert property (@(posedge clk_i) !rst_ni || u_arb.fill_age_q <= FILL_AGE_LIMIT);
  ScrubAgeBounded :
  assert property (@(posedge clk_i) !rst_ni || u_arb.scrub_age_q <= SCRUB_AGE_LIMIT);
  AgedWaitBounded :
  assert property (@(posedge clk_i) !rst_ni || aged_wait_q <= AGED_WAIT_LIMIT);

  // what the L2 bank and the G-TLB guarantee
  AgedIsValid :
  assume property (@(posedge clk_i) !rst_ni || !lookup_aged_i || lookup_valid_i);
  ValidIsPending :
  assume property (@(posedge clk_i) !rst_ni || !lookup_valid_i || lookup_pending_i);

`ifdef FORMAL
  `include "dkt_formal_start.svh"
`endif

endmodule
