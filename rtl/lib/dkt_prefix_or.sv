module dkt_prefix_or #(
  parameter int WIDTH = 8
) (
  input  logic [WIDTH-1:0] in_i,
  output logic [WIDTH-1:0] out_o
);

  localparam int LEVELS = $clog2(WIDTH);

  // kogge-stone levels
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [WIDTH-1:0] span;

    if (level == 0) begin : g_leaf
      assign span = in_i;
    end else begin : g_node
      localparam int DISTANCE = 1 << (level - 1);

      for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
        if (bit_index >= DISTANCE) begin : g_merge
          assign span[bit_index] = g_level[level-1].span[bit_index]
                                 | g_level[level-1].span[bit_index-DISTANCE];
        end else begin : g_pass
          assign span[bit_index] = g_level[level-1].span[bit_index];
        end
      end
    end
  end

  assign out_o = g_level[LEVELS].span;

endmodule
