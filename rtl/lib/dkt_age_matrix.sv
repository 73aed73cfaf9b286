`include "dkt_assert.svh"

module dkt_age_matrix #(
  parameter  int WIDTH   = 8,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [  WIDTH-1:0] alloc_i,
  input  logic [  WIDTH-1:0] req_i,
  output logic [  WIDTH-1:0] oldest_o,
  output logic               found_o,
  output logic [INDEX_W-1:0] index_o
);

  localparam int PAIRS = WIDTH * (WIDTH - 1) / 2;

  // bit of pair (row, column) with row < column, set when row is older
  function automatic int pair(int row, int column);
    return row * WIDTH - row * (row + 1) / 2 + column - row - 1;
  endfunction

  logic [PAIRS-1:0] older_d;
  logic [PAIRS-1:0] older_q;
  logic [WIDTH-1:0][WIDTH-1:0] beats;
  logic [INDEX_W-1:0][WIDTH-1:0] select;

  if (WIDTH < 2) begin : g_width_check
    $error("dkt_age_matrix needs WIDTH >= 2");
  end

  // a new slot is younger than every other, and a tie goes to the lower index
  always_comb begin
    for (int row = 0; row < WIDTH; row++) begin
      for (int column = row + 1; column < WIDTH; column++) begin
        older_d[pair(row, column)] = alloc_i[column] ? 1'b1 :
            alloc_i[row] ? 1'b0 : older_q[pair(row, column)];
      end
    end
  end

  // reset order has the lower index older
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '1;
    end else begin
      older_q <= older_d;
    end
  end

  // a slot wins when every other requester is younger
  always_comb begin
    for (int row = 0; row < WIDTH; row++) begin
      for (int column = 0; column < WIDTH; column++) begin
        if (column == row) begin
          beats[row][column] = req_i[row];
        end else if (row < column) begin
          beats[row][column] = !req_i[column] || older_q[pair(row, column)];
        end else begin
          beats[row][column] = !req_i[column] || !older_q[pair(column, row)];
        end
      end
    end
  end

  for (genvar row = 0; row < WIDTH; row++) begin : g_row
    dkt_all_done #(
      .WIDTH(WIDTH)
    ) u_row (
      .in_i  (beats[row]),
      .done_o(oldest_o[row])
    );
  end

  dkt_any_match #(
    .WIDTH(WIDTH)
  ) u_found (
    .in_i (req_i),
    .any_o(found_o)
  );

  // one-hot to binary
  always_comb begin
    for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        select[bit_index][slot] = oldest_o[slot] & slot[bit_index];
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

  `DKT_ASSERT_ONEHOT0(OldestOneHot, oldest_o)
  `DKT_ASSERT(OldestIsRequested, (oldest_o & ~req_i) == '0)
  `DKT_ASSERT(FoundHasOldest, found_o == (oldest_o != '0))

endmodule
