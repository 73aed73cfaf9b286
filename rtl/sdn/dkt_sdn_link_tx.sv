`include "dkt_assert.svh"

module dkt_sdn_link_tx
  import dkt_pkg::*;
#(
  parameter int unsigned CREDITS = SDN_CREDITS
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // response class goes first
  input  logic      rsp_valid_i,
  output logic      rsp_ready_o,
  input  sdn_flit_t rsp_flit_i,
  input  logic      req_valid_i,
  output logic      req_ready_o,
  input  sdn_flit_t req_flit_i,

  // link
  output logic                        tx_valid_o,
  output sdn_flit_t                   tx_flit_o,
  input  logic      [SDN_CLASSES-1:0] tx_credit_i
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic [SDN_CLASSES-1:0][CREDIT_W-1:0] credits_q;
  logic [SDN_CLASSES-1:0][CREDIT_W-1:0] credits_d;
  logic [SDN_CLASSES-1:0] spend;
  logic send_rsp;
  logic send_req;
  logic tx_valid_q;
  sdn_flit_t tx_flit_q;

  assign rsp_ready_o = enable_i && credits_q[SDN_CLASS_RESPONSE] != '0;
  assign req_ready_o = enable_i && credits_q[SDN_CLASS_REQUEST] != '0 && !rsp_valid_i;
  assign send_rsp = rsp_valid_i && rsp_ready_o;
  assign send_req = req_valid_i && req_ready_o;

  // credit counters
  always_comb begin
    spend = '0;
    spend[SDN_CLASS_RESPONSE] = send_rsp;
    spend[SDN_CLASS_REQUEST] = send_req;
    for (int cls = 0; cls < SDN_CLASSES; cls++) begin
      credits_d[cls] = credits_q[cls] - CREDIT_W'(spend[cls]) + CREDIT_W'(tx_credit_i[cls]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q  <= {SDN_CLASSES{CREDIT_W'(CREDITS)}};
      tx_valid_q <= 1'b0;
      tx_flit_q  <= '0;
    end else begin
      credits_q  <= credits_d;
      tx_valid_q <= send_rsp || send_req;
      if (send_rsp || send_req) begin
        tx_flit_q <= send_rsp ? rsp_flit_i : req_flit_i;
      end
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_flit_o  = tx_flit_q;

  for (genvar cls = 0; cls < SDN_CLASSES; cls++) begin : g_check
    `DKT_ASSERT(CreditNoOverflow, !tx_credit_i[cls] || spend[cls] || 32'(credits_q[cls]) < CREDITS)
    `DKT_ASSERT(CreditNoUnderflow, !spend[cls] || credits_q[cls] != '0)
    `DKT_ASSERT(CreditInRange, 32'(credits_q[cls]) <= CREDITS)
  end
  `DKT_ASSERT(RspNotBehindReq, rsp_ready_o == (enable_i && credits_q[SDN_CLASS_RESPONSE] != '0))
  `DKT_ASSERT(RspClass, !rsp_valid_i || !is_request_class(rsp_flit_i.msg))
  `DKT_ASSERT(ReqClass, !req_valid_i || is_request_class(req_flit_i.msg))
  `DKT_ASSERT(IdleLinkSilent, enable_i || (!tx_valid_o && tx_credit_i == '0))
  `DKT_ASSERT_KNOWN(CreditKnown, tx_credit_i)

endmodule
