`include "dkt_assert.svh"

module dkt_walk_issue #(
  parameter  int WIDTH   = 8,
  parameter  int DATA_W  = 8,
  localparam int INDEX_W = $clog2(WIDTH)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [WIDTH-1:0]             req_i,
  input  logic [WIDTH-1:0][DATA_W-1:0] data_i,
  output logic [WIDTH-1:0]             taken_o,

  output logic              valid_o,
  input  logic              ready_i,
  output logic [DATA_W-1:0] data_o
);

  logic [WIDTH-1:0] grant;
  logic [INDEX_W-1:0] index;
  logic found;
  logic load;
  logic valid_q;
  logic [DATA_W-1:0] data_q;

  // the output register refills in the cycle it is accepted
  assign load = found && (!valid_q || ready_i);

  dkt_rr_arb #(
    .WIDTH(WIDTH)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(load),
    .grant_o  (grant),
    .index_o  (index),
    .found_o  (found)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (!valid_q || ready_i) begin
      valid_q <= found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      data_q <= data_i[index];
    end
  end

  assign taken_o = load ? grant : '0;
  assign valid_o = valid_q;
  assign data_o  = data_q;

  `DKT_ASSERT(HeldUntilTaken, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `DKT_ASSERT_ONEHOT0(OneTaken, taken_o)
  `DKT_ASSERT(TakenWasRequested, (taken_o & ~req_i) == '0)
  `DKT_ASSERT_KNOWN(ReadyKnown, ready_i)

endmodule
