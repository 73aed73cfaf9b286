`include "dkt_assert.svh"

module dkt_find_first #(
  parameter  int WIDTH   = 8,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input  logic [  WIDTH-1:0] req_i,
  output logic [  WIDTH-1:0] grant_o,
  output logic [INDEX_W-1:0] index_o,
  output logic               found_o
);

  logic [WIDTH-1:0] covered;
  logic [INDEX_W-1:0][WIDTH-1:0] select;

  if (WIDTH < 2) begin : g_width_check
    $error("dkt_find_first needs WIDTH >= 2");
  end

  dkt_prefix_or #(
    .WIDTH(WIDTH)
  ) u_prefix (
    .in_i (req_i),
    .out_o(covered)
  );

  assign grant_o = req_i & ~{covered[WIDTH-2:0], 1'b0};
  assign found_o = covered[WIDTH-1];

  // one-hot to binary
  always_comb begin
    for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        select[bit_index][slot] = grant_o[slot] & slot[bit_index];
      end
    end
  end

  for (genvar bit_index = 0; bit_index < INDEX_W; bit_index++) begin : g_index
    dkt_any_match #(
      .WIDTH(WIDTH)
    ) u_any (
      .in_i (select[bit_index]),
      .any_o(index_o[bit_index])
    );
  end

  `DKT_ASSERT_COMB(GrantIsLowest, grant_o == (req_i & ~(req_i - 1'b1)))
  `DKT_ASSERT_COMB(FoundIsAny, found_o == (req_i != '0))
  `DKT_ASSERT_COMB(IndexOfGrant, !found_o || grant_o == WIDTH'(1) << index_o)

endmodule
