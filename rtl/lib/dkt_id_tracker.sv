`include "dkt_assert.svh"

module dkt_id_tracker #(
  parameter  int ID_W = 4,
  localparam int IDS  = 1 << ID_W
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            req_valid_i,
  input logic            req_ready_i,
  input logic [ID_W-1:0] req_id_i,
  input logic            resp_valid_i,
  input logic            resp_ready_i,
  input logic [ID_W-1:0] resp_id_i
);

  logic [IDS-1:0] open_q;
  logic [IDS-1:0] open_set;
  logic [IDS-1:0] open_clear;

  assign open_set   = req_valid_i && req_ready_i ? IDS'(1) << req_id_i : '0;
  assign open_clear = resp_valid_i && resp_ready_i ? IDS'(1) << resp_id_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~open_clear) | open_set;
    end
  end

  `DKT_ASSUME(RequestIdFree, (open_set & open_q & ~open_clear) == '0)
  `DKT_ASSERT(ResponseHasRequest, resp_valid_i |-> open_q[resp_id_i])

endmodule
