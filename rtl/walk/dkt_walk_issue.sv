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
  output logic [DATA_W-1:0] data_o,

  input logic               answer_valid_i,
  input logic [INDEX_W-1:0] answer_index_i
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

  // requests sent and not yet answered, one per requester
`ifdef DKT_ASSERT_LOGIC
  logic [INDEX_W-1:0] index_q;
  logic [WIDTH-1:0] held;
  logic [WIDTH-1:0] open_d;
  logic [WIDTH-1:0] open_q;
  logic [WIDTH-1:0] answered;
  logic sent;
  logic sent_once;
  logic taken_once;
  logic answer_open;

  always_ff @(posedge clk_i) begin
    if (load) begin
      index_q <= index;
    end
  end

  assign sent = valid_q && ready_i;
  assign held = valid_q ? WIDTH'(1) << index_q : '0;
  assign answered = answer_valid_i ? WIDTH'(1) << answer_index_i : '0;
  assign open_d = (open_q & ~answered) | (sent ? held : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
    end
  end

  assign sent_once   = !sent || !open_q[index_q];
  assign taken_once  = (taken_o & (open_q | held)) == '0;
  assign answer_open = (answered & ~open_q) == '0;

  `DKT_ASSERT(OneOpenPerRequester, sent_once)
  `DKT_ASSERT(TakenOnlyWhenClosed, taken_once)
  `DKT_ASSUME(AnswerOnlyOpen, answer_open)
`endif

  `DKT_ASSERT(HeldUntilTaken, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `DKT_ASSERT_ONEHOT0(OneTaken, taken_o)
  `DKT_ASSERT(TakenWasRequested, (taken_o & ~req_i) == '0)
  `DKT_ASSERT_KNOWN(ReadyKnown, ready_i)

  // requests open at the port, by the requester that taken_o named
`ifndef SYNTHESIS
  logic port_sent;
  logic [WIDTH-1:0] port_holder_q;
  logic [WIDTH-1:0] port_open_q;

  assign port_sent = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_holder_q <= '0;
      port_open_q   <= '0;
    end else begin
      if (taken_o != '0) begin
        port_holder_q <= taken_o;
      end
      port_open_q <= (port_open_q & ~answered) | (port_sent ? port_holder_q : '0);
    end
  end

  `DKT_ASSERT(OneReadPerId, !port_sent || (port_holder_q & port_open_q) == '0)
`endif

endmodule
