interface tb_link_if
  import dkt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  localparam int MAX_DELAY = 64;

  // parent to child
  logic                                       down_valid;
  sdn_flit_t                                  down_flit;
  logic      [SDN_CLASSES-1:0]                down_credit_rx;
  logic      [SDN_CLASSES-1:0]                down_credit_tx;

  // child to parent
  logic                                       up_valid;
  sdn_flit_t                                  up_flit;
  logic      [SDN_CLASSES-1:0]                up_credit_rx;
  logic      [SDN_CLASSES-1:0]                up_credit_tx;

  // flits as they reach the receiver
  logic                                       down_valid_rx;
  sdn_flit_t                                  down_flit_rx;
  logic                                       up_valid_rx;
  sdn_flit_t                                  up_flit_rx;

  // credit return delay in cycles, at most MAX_DELAY
  int                                         down_delay;
  int                                         up_delay;

  // flit line of the testbench, in place of the wires while it is on
  bit                                         down_line_on;
  bit                                         up_line_on;
  logic                                       down_line_valid;
  sdn_flit_t                                  down_line_flit;
  logic                                       up_line_valid;
  sdn_flit_t                                  up_line_flit;


  logic      [SDN_CLASSES-1:0][MAX_DELAY-1:0] down_line_q;
  logic      [SDN_CLASSES-1:0][MAX_DELAY-1:0] up_line_q;

  initial begin
    down_delay      = 0;
    up_delay        = 0;
    down_line_on    = 1'b0;
    up_line_on      = 1'b0;
    down_line_valid = 1'b0;
    down_line_flit  = '0;
    up_line_valid   = 1'b0;
    up_line_flit    = '0;
  end

  assign down_valid_rx = down_line_on ? down_line_valid : down_valid;
  assign down_flit_rx  = down_line_on ? down_line_flit : down_flit;
  assign up_valid_rx   = up_line_on ? up_line_valid : up_valid;
  assign up_flit_rx    = up_line_on ? up_line_flit : up_flit;

  // The delay is changed only while no credit is on its way, because a new
  // delay drops or repeats the pulses still in the line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_line_q <= '0;
      up_line_q   <= '0;
    end else begin
      for (int c = 0; c < SDN_CLASSES; c++) begin
        down_line_q[c] <= {down_line_q[c][MAX_DELAY-2:0], down_credit_rx[c]};
        up_line_q[c]   <= {up_line_q[c][MAX_DELAY-2:0], up_credit_rx[c]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < SDN_CLASSES; c++) begin
      down_credit_tx[c] = down_delay == 0 ? down_credit_rx[c] : down_line_q[c][down_delay-1];
      up_credit_tx[c]   = up_delay == 0 ? up_credit_rx[c] : up_line_q[c][up_delay-1];
    end
  end

endinterface
