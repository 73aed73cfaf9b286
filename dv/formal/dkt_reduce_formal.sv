module dkt_reduce_formal #(
  parameter  int WIDTH   = 5,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input logic             clk_i,
  input logic [WIDTH-1:0] in_i
);

  logic [WIDTH-1:0] prefix;
  logic [WIDTH-1:0] grant;
  logic found;
  logic any;
  logic done;
  logic [INDEX_W-1:0] index;
  logic [WIDTH-1:0] expected_prefix;
  logic [WIDTH-1:0] expected_grant;
  logic [INDEX_W-1:0] expected_index;
  logic expected_found;
  logic expected_any;
  logic expected_done;

  dkt_prefix_or #(
    .WIDTH(WIDTH)
  ) u_prefix (
    .in_i (in_i),
    .out_o(prefix)
  );

  dkt_find_first #(
    .WIDTH(WIDTH)
  ) u_first (
    .req_i  (in_i),
    .grant_o(grant),
    .index_o(index),
    .found_o(found)
  );

  dkt_any_match #(
    .WIDTH(WIDTH)
  ) u_any (
    .in_i (in_i),
    .any_o(any)
  );

  dkt_all_done #(
    .WIDTH(WIDTH)
  ) u_done (
    .in_i  (in_i),
    .done_o(done)
  );

  // reference loops
  always_comb begin
    expected_prefix = '0;
    expected_grant  = '0;
    expected_index  = '0;
    expected_found  = 1'b0;
    expected_any    = 1'b0;
    expected_done   = 1'b1;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      expected_any = expected_any | in_i[bit_index];
      expected_done = expected_done & in_i[bit_index];
      expected_prefix[bit_index] = expected_any;
      if (in_i[bit_index] && !expected_found) begin
        expected_found = 1'b1;
        expected_grant[bit_index] = 1'b1;
        expected_index = INDEX_W'(bit_index);
      end
    end
  end

  // sampled on a clock so that they run as concurrent assertions in simulation
  PrefixExact :
  assert property (@(posedge clk_i) prefix == expected_prefix);
  FirstGrantExact :
  assert property (@(posedge clk_i) grant == expected_grant);
  FirstIndexExact :
  assert property (@(posedge clk_i) !expected_found || index == expected_index);
  FirstFoundExact :
  assert property (@(posedge clk_i) found == expected_found);
  AnyExact :
  assert property (@(posedge clk_i) any == expected_any);
  DoneExact :
  assert property (@(posedge clk_i) done == expected_done);

endmodule
