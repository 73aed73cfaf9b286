`include "dkt_assert.svh"

module dkt_sdn_link_rx
  import dkt_pkg::*;
#(
  parameter sdn_msg_e REQ_MSG = SDN_MSG_APPLY,
  parameter sdn_msg_e RSP_MSG = SDN_MSG_DONE,
  parameter int unsigned CREDITS = SDN_CREDITS
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // link
  input  logic                        rx_valid_i,
  input  sdn_flit_t                   rx_flit_i,
  output logic      [SDN_CLASSES-1:0] rx_credit_o,

  // request class, buffered
  output logic      req_valid_o,
  input  logic      req_pop_i,
  output sdn_flit_t req_flit_o,

  // response class, consumed on arrival
  output logic      rsp_valid_o,
  output sdn_flit_t rsp_flit_o
);

  logic req_push;
  logic req_push_ready;
  logic req_consumed;
  logic [$clog2(CREDITS+1)-1:0] unused_req_count;
  logic [SDN_CLASSES-1:0] credit_q;
  logic [SDN_CLASSES-1:0] credit_d;

  assign req_push = enable_i && rx_valid_i && is_request_class(rx_flit_i.msg);
  assign rsp_valid_o = enable_i && rx_valid_i && !is_request_class(rx_flit_i.msg);
  assign rsp_flit_o = rx_flit_i;

  dkt_fifo #(
    .WIDTH($bits(sdn_flit_t)),
    .DEPTH(CREDITS)
  ) u_req (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_push),
    .in_ready_o (req_push_ready),
    .in_data_i  (rx_flit_i),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_pop_i),
    .out_data_o (req_flit_o),
    .count_o    (unused_req_count)
  );

  // credit pulses, registered so that they stay low in reset
  assign req_consumed = req_pop_i && req_valid_o;

  always_comb begin
    credit_d = '0;
    credit_d[SDN_CLASS_REQUEST] = req_consumed;
    credit_d[SDN_CLASS_RESPONSE] = rsp_valid_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign rx_credit_o = credit_q;

  `DKT_ASSERT(ReqBufferNoOverflow, !req_push || req_push_ready)
  `DKT_ASSERT(ReqPopHasEntry, !req_pop_i || req_valid_o)
  `DKT_ASSERT(ReqCreditPerPop, !$past(rst_ni) || rx_credit_o[SDN_CLASS_REQUEST] == $past
              (req_consumed))
  `DKT_ASSERT(RspCreditPerArrival, !$past(rst_ni) || rx_credit_o[SDN_CLASS_RESPONSE] == $past
              (rsp_valid_o))
  `DKT_ASSERT(ExpectedRequest, !req_push || rx_flit_i.msg == REQ_MSG)
  `DKT_ASSERT(ExpectedResponse, !rsp_valid_o || rx_flit_i.msg inside {RSP_MSG, SDN_MSG_HOLD})
  `DKT_ASSERT(AbsentLinkSilent, enable_i || !rx_valid_i)
  `DKT_ASSERT(ReservedZero, !rx_valid_i || rx_flit_i.reserved == '0)
  `DKT_ASSERT_KNOWN(ValidKnown, rx_valid_i)

endmodule
