`include "dkt_assert.svh"

module dkt_prefix_or #(
  parameter int WIDTH = 8
) (
  input  logic [WIDTH-1:0] in_i,
  output logic [WIDTH-1:0] out_o
);

  localparam int LEVELS = $clog2(WIDTH);

  if (WIDTH < 1) begin : g_width_check
    $error("dkt_prefix_or needs WIDTH >= 1");
  end

  // kogge-stone levels, each one ors in the span 2**(level-1) below
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [WIDTH-1:0] span;

    if (level == 0) begin : g_leaf
      assign span = in_i;
    end else begin : g_node
      assign span = g_level[level-1].span | (g_level[level-1].span << (1 << (level - 1)));
    end
  end

  assign out_o = g_level[LEVELS].span;

  `DKT_ASSERT_COMB(PrefixOfInput, out_o == (in_i | (out_o << 1)))

endmodule
