`include "dkt_assert.svh"

module dkt_ram_sp_model #(
  parameter  int DATA_W = 32,
  parameter  int DEPTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [DATA_W-1:0] wdata_i,
  output logic [DATA_W-1:0] rdata_o
);

  logic [DATA_W-1:0] memory_q[DEPTH];
  logic [DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // the ram has no reset, so its assertions are armed from time zero
  logic rst_ni;
  assign rst_ni = 1'b1;

  `DKT_ASSERT(AddressInRange, en_i |-> int'(addr_i) < DEPTH)
`endif

endmodule
