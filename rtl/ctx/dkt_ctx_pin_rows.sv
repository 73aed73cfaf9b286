module dkt_ctx_pin_rows #(
  parameter int NUM_REFS = 8,
  parameter int INDEX_W  = 6
) (
  input  logic [    NUM_REFS-1:0]              valid_i,
  input  logic [    NUM_REFS-1:0][INDEX_W-1:0] index_i,
  output logic [(1<<INDEX_W)-1:0]              pinned_o
);

  localparam int LOW_W = INDEX_W >> 1;
  localparam int HIGH_W = INDEX_W - LOW_W;
  localparam int LOW_N = 1 << LOW_W;
  localparam int HIGH_N = 1 << HIGH_W;

  logic [HIGH_N-1:0][NUM_REFS-1:0] high;
  logic [ LOW_N-1:0][NUM_REFS-1:0] low;

  // Each index is split in two halves, and every half value gets the vector of references that
  // hold it. An entry is pinned when a reference is in both vectors of its halves. A shift by
  // the whole index maps to a wide barrel shifter per reference.
  always_comb begin
    for (int value = 0; value < HIGH_N; value++) begin
      for (int index = 0; index < NUM_REFS; index++) begin
        high[value][index] = valid_i[index] && index_i[index][INDEX_W-1:LOW_W] == HIGH_W'(value);
      end
    end
    for (int value = 0; value < LOW_N; value++) begin
      for (int index = 0; index < NUM_REFS; index++) begin
        low[value][index] = index_i[index][LOW_W-1:0] == LOW_W'(value);
      end
    end
  end

  for (genvar entry = 0; entry < (1 << INDEX_W); entry++) begin : g_entry
    dkt_any_match #(
      .WIDTH(NUM_REFS)
    ) u_any (
      .in_i (high[entry>>LOW_W] & low[entry&(LOW_N-1)]),
      .any_o(pinned_o[entry])
    );
  end

endmodule
