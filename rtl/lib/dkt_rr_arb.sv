`include "dkt_assert.svh"

module dkt_rr_arb #(
  parameter  int WIDTH   = 8,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [  WIDTH-1:0] req_i,
  input  logic               advance_i,
  output logic [  WIDTH-1:0] grant_o,
  output logic [INDEX_W-1:0] index_o,
  output logic               found_o
);

  logic [WIDTH-1:0] above_d;
  logic [WIDTH-1:0] above_q;
  logic [WIDTH-1:0] masked_req;
  logic [WIDTH-1:0] masked_grant;
  logic [INDEX_W-1:0] masked_index;
  logic masked_found;
  logic [WIDTH-1:0] plain_grant;
  logic [INDEX_W-1:0] plain_index;
  logic [WIDTH-2:0] winner_prefix;

  // requests above the last winner go first
  assign masked_req = req_i & above_q;

  dkt_find_first #(
    .WIDTH(WIDTH)
  ) u_masked (
    .req_i  (masked_req),
    .grant_o(masked_grant),
    .index_o(masked_index),
    .found_o(masked_found)
  );

  dkt_find_first #(
    .WIDTH(WIDTH)
  ) u_plain (
    .req_i  (req_i),
    .grant_o(plain_grant),
    .index_o(plain_index),
    .found_o(found_o)
  );

  assign grant_o = masked_found ? masked_grant : plain_grant;
  assign index_o = masked_found ? masked_index : plain_index;

  // pointer update
  dkt_prefix_or #(
    .WIDTH(WIDTH - 1)
  ) u_winner_prefix (
    .in_i (grant_o[WIDTH-2:0]),
    .out_o(winner_prefix)
  );

  assign above_d = {winner_prefix, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (advance_i && found_o) begin
      above_q <= above_d;
    end
  end

  `DKT_ASSERT_ONEHOT0(GrantOneHot, grant_o)
  `DKT_ASSERT(GrantIsRequested, (grant_o & ~req_i) == '0)
  `DKT_ASSERT(FoundMatchesReq, found_o == (req_i != '0))
  `DKT_ASSERT_KNOWN(AdvanceKnown, advance_i)

endmodule
