module dkt_l1_onehot_mux #(
  parameter type data_t = logic,
  parameter int  COUNT  = 8
) (
  input  logic  [COUNT-1:0] select_i,
  input  data_t [COUNT-1:0] data_i,
  output data_t             data_o
);

  localparam int WIDTH = $bits(data_t);

  logic [WIDTH-1:0] selected;

  // and-or per bit, reduced as a balanced tree
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    logic [COUNT-1:0] column;

    for (genvar input_index = 0; input_index < COUNT; input_index++) begin : g_input
      assign column[input_index] = select_i[input_index] && data_i[input_index][bit_index];
    end

    dkt_any_match #(
      .WIDTH(COUNT)
    ) u_any (
      .in_i (column),
      .any_o(selected[bit_index])
    );
  end

  assign data_o = data_t'(selected);

endmodule
