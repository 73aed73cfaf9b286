`include "dkt_assert.svh"

module dkt_all_done #(
  parameter int WIDTH = 8
) (
  input  logic [WIDTH-1:0] in_i,
  output logic             done_o
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int PADDED = 1 << LEVELS;

  if (WIDTH < 1) begin : g_width_check
    $error("dkt_all_done needs WIDTH >= 1");
  end

  // balanced and tree, padded with ones
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [(PADDED>>level)-1:0] node;

    if (level == 0) begin : g_leaf
      assign node = PADDED'(in_i) | ~PADDED'({WIDTH{1'b1}});
    end else begin : g_node
      always_comb begin
        for (int index = 0; index < (PADDED >> level); index++) begin
          node[index] = g_level[level-1].node[2*index] & g_level[level-1].node[2*index+1];
        end
      end
    end
  end

  assign done_o = g_level[LEVELS].node[0];

  `DKT_ASSERT_COMB(AllOfInput, done_o == (in_i == '1))

endmodule
