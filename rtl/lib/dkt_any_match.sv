module dkt_any_match #(
  parameter int WIDTH = 8
) (
  input  logic [WIDTH-1:0] in_i,
  output logic             any_o
);

  localparam int LEVELS = $clog2(WIDTH);
  localparam int PADDED = 1 << LEVELS;

  if (WIDTH < 1) begin : g_width_check
    $error("dkt_any_match needs WIDTH >= 1");
  end

  // Balanced or tree, padded with zeros. The output has no runtime check, because dkt_top holds
  // about 12,000 instances (most in the L1 result select), and the dkt_reduce proof covers it.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [(PADDED>>level)-1:0] node;

    if (level == 0) begin : g_leaf
      assign node = PADDED'(in_i);
    end else begin : g_node
      always_comb begin
        for (int index = 0; index < (PADDED >> level); index++) begin
          node[index] = g_level[level-1].node[2*index] | g_level[level-1].node[2*index+1];
        end
      end
    end
  end

  assign any_o = g_level[LEVELS].node[0];

endmodule
