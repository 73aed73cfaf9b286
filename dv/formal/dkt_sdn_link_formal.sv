module dkt_sdn_link_formal
  import dkt_pkg::*;
#(
  parameter  int unsigned CREDITS = 2,
  parameter  int unsigned LATENCY = 0,
  localparam int unsigned COUNT_W = $clog2(CREDITS + 2),
  localparam int unsigned DATA_W  = 2,
  localparam int unsigned WAIT_W  = 4
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              enable_i,
  input logic              rsp_valid_i,
  input logic              rsp_hold_i,
  input logic [DATA_W-1:0] rsp_data_i,
  input logic              req_valid_i,
  input logic [DATA_W-1:0] req_data_i,
  input logic              req_pop_i
);

  // a response waits only for the credits of earlier responses, whose round trip is 2 * LATENCY + 3
  localparam int ROUND_TRIP = 2 * LATENCY + 3;
  localparam int RSP_WAIT_LIMIT = ROUND_TRIP > int'(CREDITS) ? ROUND_TRIP - int'(CREDITS) : 0;
  localparam int unsigned REQ = SDN_CLASS_REQUEST;
  localparam int unsigned RSP = SDN_CLASS_RESPONSE;

  sdn_flit_t rsp_flit;
  sdn_flit_t req_flit;
  logic rsp_ready;
  logic req_ready;
  logic tx_valid;
  sdn_flit_t tx_flit;
  logic [SDN_CLASSES-1:0] tx_credit;
  logic rx_valid;
  sdn_flit_t rx_flit;
  logic [SDN_CLASSES-1:0] rx_credit;
  logic rx_req_valid;
  logic rx_req_pop;
  logic rx_rsp_valid;
  sdn_flit_t rx_req_flit;
  sdn_flit_t rx_rsp_flit;
  logic [SDN_CLASSES-1:0][COUNT_W-1:0] wire_credits;

  // flits of the expected kinds, with a few free bits as their data
  function automatic sdn_flit_t class_flit(int cls, logic [DATA_W:0] data);
    sdn_flit_t flit;
    flit = '0;
    flit.tag = SDN_TAG_W'(data[DATA_W-1:0]);
    if (cls == int'(REQ)) begin
      flit.msg = SDN_MSG_APPLY;
    end else begin
      flit.msg  = data[DATA_W] ? SDN_MSG_HOLD : SDN_MSG_DONE;
      flit.hold = data[DATA_W];
    end
    return flit;
  endfunction

  // compare only the fields that carry data, since the zero bits only slow the proof
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_W+3:0] view(sdn_flit_t flit);
    return {flit.msg, flit.hold, flit.tag[DATA_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_flit = class_flit(RSP, {rsp_hold_i, rsp_data_i});
  assign req_flit = class_flit(REQ, {1'b0, req_data_i});

  dkt_sdn_link_tx #(
    .CREDITS(CREDITS)
  ) u_tx (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (enable_i),
    .rsp_valid_i(rsp_valid_i),
    .rsp_ready_o(rsp_ready),
    .rsp_flit_i (rsp_flit),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready),
    .req_flit_i (req_flit),
    .tx_valid_o (tx_valid),
    .tx_flit_o  (tx_flit),
    .tx_credit_i(tx_credit)
  );

  // wire delay in both directions, cleared by the common reset
  if (LATENCY == 0) begin : g_direct
    assign rx_valid = tx_valid;
    assign rx_flit = tx_flit;
    assign tx_credit = rx_credit;
    assign wire_credits = '0;
  end else begin : g_delay
    logic [LATENCY-1:0] valid_q;
    sdn_flit_t [LATENCY-1:0] flit_q;
    logic [LATENCY-1:0][SDN_CLASSES-1:0] credit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q  <= '0;
        flit_q   <= '0;
        credit_q <= '0;
      end else begin
        valid_q[0]  <= tx_valid;
        flit_q[0]   <= tx_flit;
        credit_q[0] <= rx_credit;
        for (int stage = 1; stage < LATENCY; stage++) begin
          valid_q[stage]  <= valid_q[stage-1];
          flit_q[stage]   <= flit_q[stage-1];
          credit_q[stage] <= credit_q[stage-1];
        end
      end
    end

    assign rx_valid  = valid_q[LATENCY-1];
    assign rx_flit   = flit_q[LATENCY-1];
    assign tx_credit = credit_q[LATENCY-1];

    always_comb begin
      wire_credits = '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        for (int cls = 0; cls < SDN_CLASSES; cls++) begin
          wire_credits[cls] += COUNT_W'(credit_q[stage][cls]);
        end
      end
    end
  end

  dkt_sdn_link_rx #(
    .REQ_MSG(SDN_MSG_APPLY),
    .RSP_MSG(SDN_MSG_DONE),
    .CREDITS(CREDITS)
  ) u_rx (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (enable_i),
    .rx_valid_i (rx_valid),
    .rx_flit_i  (rx_flit),
    .rx_credit_o(rx_credit),
    .req_valid_o(rx_req_valid),
    .req_pop_i  (rx_req_pop),
    .req_flit_o (rx_req_flit),
    .rsp_valid_o(rx_rsp_valid),
    .rsp_flit_o (rx_rsp_flit)
  );

  assign rx_req_pop = req_pop_i && rx_req_valid;

  // reference counts per class
  logic [SDN_CLASSES-1:0] sent;
  logic [SDN_CLASSES-1:0] arrived;
  logic [SDN_CLASSES-1:0] consumed;
  logic [SDN_CLASSES-1:0] consumed_q;
  logic [SDN_CLASSES-1:0][COUNT_W-1:0] held_q;
  logic [SDN_CLASSES-1:0][COUNT_W-1:0] outstanding_q;
  logic [COUNT_W-1:0] buffered_q;
  logic [WAIT_W-1:0] rsp_wait_q;

  assign sent[REQ] = req_valid_i && req_ready;
  assign sent[RSP] = rsp_valid_i && rsp_ready;
  assign arrived[REQ] = rx_valid && is_request_class(rx_flit.msg);
  assign arrived[RSP] = rx_valid && !is_request_class(rx_flit.msg);
  assign consumed[REQ] = rx_req_pop;
  assign consumed[RSP] = rx_rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= {SDN_CLASSES{COUNT_W'(CREDITS)}};
      outstanding_q <= '0;
      consumed_q    <= '0;
      buffered_q    <= '0;
      rsp_wait_q    <= '0;
    end else begin
      for (int cls = 0; cls < SDN_CLASSES; cls++) begin
        held_q[cls] <= held_q[cls] - COUNT_W'(sent[cls]) + COUNT_W'(tx_credit[cls]);
        outstanding_q[cls] <= outstanding_q[cls] + COUNT_W'(sent[cls]) - COUNT_W'(consumed[cls]);
      end
      consumed_q <= consumed;
      buffered_q <= buffered_q + COUNT_W'(arrived[REQ]) - COUNT_W'(consumed[REQ]);
      if (rsp_valid_i && !rsp_ready && enable_i) begin
        if (rsp_wait_q != '1) begin
          rsp_wait_q <= rsp_wait_q + 1'b1;
        end
      end else begin
        rsp_wait_q <= '0;
      end
    end
  end

  // reference queues of the flits sent and not yet consumed, head in slot 0
  logic [SDN_CLASSES-1:0][CREDITS-1:0][DATA_W:0] queue_d;
  logic [SDN_CLASSES-1:0][CREDITS-1:0][DATA_W:0] queue_q;
  logic [SDN_CLASSES-1:0][DATA_W:0] sent_data;

  assign sent_data[REQ] = {1'b0, req_data_i};
  assign sent_data[RSP] = {rsp_hold_i, rsp_data_i};

  always_comb begin
    queue_d = queue_q;
    for (int cls = 0; cls < SDN_CLASSES; cls++) begin
      if (consumed[cls]) begin
        for (int slot = 0; slot < CREDITS - 1; slot++) begin
          queue_d[cls][slot] = queue_q[cls][slot+1];
        end
      end
      for (int slot = 0; slot < CREDITS; slot++) begin
        if (sent[cls] && slot == int'(outstanding_q[cls]) - int'(consumed[cls])) begin
          queue_d[cls][slot] = sent_data[cls];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // credit pulses on their way back
  logic [SDN_CLASSES-1:0][COUNT_W-1:0] returning;

  always_comb begin
    for (int cls = 0; cls < SDN_CLASSES; cls++) begin
      returning[cls] = wire_credits[cls] + COUNT_W'(rx_credit[cls]);
    end
  end

  for (genvar cls = 0; cls < SDN_CLASSES; cls++) begin : g_class
    SendHasCredit :
    assert property (@(posedge clk_i) !rst_ni || !sent[cls] || held_q[cls] != '0);
    CreditNoOverflow :
    assert property (@(posedge clk_i) !rst_ni || held_q[cls] <= COUNT_W'(CREDITS));
    CounterExact :
    assert property (@(posedge clk_i) !rst_ni || COUNT_W'(u_tx.credits_q[cls]) == held_q[cls]);
    ConsumedWasSent :
    assert property (@(posedge clk_i) !rst_ni || !consumed[cls] || outstanding_q[cls] != '0);
    CreditOncePerFlit :
    assert property (@(posedge clk_i) !rst_ni || rx_credit[cls] == consumed_q[cls]);
    CreditsConserved :
    assert property (@(posedge clk_i) !rst_ni ||
                     32'(held_q[cls]) + 32'(outstanding_q[cls]) + 32'(returning[cls]) == CREDITS);
  end

  // readiness from the credits alone, responses ahead of requests
  RspReadyExact :
  assert property (@(posedge clk_i) !rst_ni || rsp_ready == (enable_i && held_q[RSP] != '0));
  ReqReadyExact :
  assert property (@(posedge clk_i) !rst_ni ||
                   req_ready == (enable_i && held_q[REQ] != '0 && !rsp_valid_i));
  RspWaitBounded :
  assert property (@(posedge clk_i) !rst_ni || int'(rsp_wait_q) <= RSP_WAIT_LIMIT);

  // receiver buffer and order
  BufferRoom :
  assert property (@(posedge clk_i) !rst_ni || !arrived[REQ] || buffered_q != COUNT_W'(CREDITS));
  BufferExact :
  assert property (@(posedge clk_i) !rst_ni || rx_req_valid == (buffered_q != '0));
  ReqInOrder :
  assert property (@(posedge clk_i) !rst_ni || !rx_req_valid || view(
      rx_req_flit
  ) == view(
      class_flit(REQ, queue_q[REQ][0])
  ));
  RspInOrder :
  assert property (@(posedge clk_i) !rst_ni || !rx_rsp_valid || view(
      rx_rsp_flit
  ) == view(
      class_flit(RSP, queue_q[RSP][0])
  ));

`ifdef FORMAL
  `include "dkt_formal_start.svh"

  logic enable_q = 1'b0;

  always_ff @(posedge clk_i) begin
    enable_q <= enable_i;
  end

  StrapStable :
  assume property (@(posedge clk_i) !started_q || !rst_ni || enable_i == enable_q);
`endif

endmodule
