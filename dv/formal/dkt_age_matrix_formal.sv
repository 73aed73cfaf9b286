module dkt_age_matrix_formal #(
  parameter  int WIDTH   = 4,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] alloc_i,
  input logic [WIDTH-1:0] req_i
);

  logic [WIDTH-1:0] oldest;
  logic found;
  logic [INDEX_W-1:0] index;
  logic [WIDTH-1:0][INDEX_W-1:0] order_d;
  logic [WIDTH-1:0][INDEX_W-1:0] order_q;
  logic expected_found;
  logic [INDEX_W-1:0] expected_index;

  dkt_age_matrix #(
    .WIDTH(WIDTH)
  ) u_matrix (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (alloc_i),
    .req_i   (req_i),
    .oldest_o(oldest),
    .found_o (found),
    .index_o (index)
  );

  // reference order list, oldest first, with new slots appended in index order
  always_comb begin
    int fill;
    fill    = 0;
    order_d = order_q;
    for (int rank = 0; rank < WIDTH; rank++) begin
      if (!alloc_i[order_q[rank]]) begin
        order_d[fill] = order_q[rank];
        fill++;
      end
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (alloc_i[slot]) begin
        order_d[fill] = INDEX_W'(slot);
        fill++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rank = 0; rank < WIDTH; rank++) begin
        order_q[rank] <= INDEX_W'(rank);
      end
    end else begin
      order_q <= order_d;
    end
  end

  // first requester in the list
  always_comb begin
    expected_found = 1'b0;
    expected_index = '0;
    for (int rank = 0; rank < WIDTH; rank++) begin
      if (!expected_found && req_i[order_q[rank]]) begin
        expected_found = 1'b1;
        expected_index = order_q[rank];
      end
    end
  end

  FoundExact :
  assert property (@(posedge clk_i) !rst_ni || found == expected_found);
  OldestExact :
  assert property (@(posedge clk_i) !rst_ni ||
                   oldest == (expected_found ? WIDTH'(1) << expected_index : '0));
  IndexExact :
  assert property (@(posedge clk_i) !rst_ni || !expected_found || index == expected_index);

`ifdef FORMAL
  `include "dkt_formal_start.svh"
`endif

endmodule
