`include "dkt_assert.svh"

module dkt_pte
  import dkt_pkg::*;
  import dkt_pte_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic               valid_i,
  input pte_t               pte_i,
  input logic               bus_error_i,
  input logic [LEVEL_W-1:0] level_i,
  input logic               g_stage_i,
  input logic [  PPN_W-1:0] page_i,

  output logic        valid_o,
  output pte_result_t result_o
);

  pte_result_t result_d;
  pte_result_t result_q;
  logic        valid_q;

  // classification
  always_comb begin
    result_d.leaf  = pte_i.r || pte_i.x;
    result_d.size  = pte_size(pte_i, level_i);
    result_d.fault = bus_error_i || pte_malformed(pte_i, level_i, g_stage_i);
    if (bus_error_i) begin
      result_d.fault_class = FAULT_ACCESS;
    end else if (g_stage_i) begin
      result_d.fault_class = FAULT_GUEST_PAGE;
    end else begin
      result_d.fault_class = FAULT_PAGE;
    end
    result_d.page = result_d.leaf ? leaf_page(pte_i.ppn, page_i, result_d.size) : pte_i.ppn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      result_q <= result_d;
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  `DKT_ASSERT_KNOWN(InputKnown, valid_i)
  `DKT_ASSERT(InputDataKnown, valid_i |-> !$isunknown({pte_i, bus_error_i, level_i, g_stage_i}))
  `DKT_ASSERT(
      NapotOnlyAtLevelZero,
      valid_i && !result_d.fault && result_d.leaf && result_d.size == SIZE_64K |-> level_i == '0)
  `DKT_ASSERT(PointerAboveLevelZero, valid_i && !result_d.fault && !result_d.leaf |-> level_i != '0)
  `DKT_ASSERT(AccessFaultOnError,
              valid_i && bus_error_i |-> result_d.fault && result_d.fault_class == FAULT_ACCESS)

endmodule
