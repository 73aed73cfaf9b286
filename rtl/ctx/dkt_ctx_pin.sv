`include "dkt_assert.svh"

module dkt_ctx_pin
  import dkt_pkg::*;
  import dkt_ctx_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input ctx_ref_t [ NUM_CUR_REFS-1:0] cur_ref_i,
  input ctx_ref_t [    NUM_SLOTS-1:0] slot_ref_i,
  input ctx_ref_t [PENDING_DEPTH-1:0] pending_ref_i,
  input ctx_ref_t [  NUM_WALKERS-1:0] walker_ref_i,

  output logic [VMID_ENTRIES-1:0] vmid_pinned_o,
  output logic [ CTX_ENTRIES-1:0] ctx_pinned_o,
  output logic [VMID_ENTRIES-1:0] vmid_pinned_now_o,
  output logic [ CTX_ENTRIES-1:0] ctx_pinned_now_o
);

  ctx_ref_t [NUM_REFS-1:0] refs;
  logic [NUM_REFS-1:0] ref_valid;
  logic [NUM_REFS-1:0][VMID_IDX_W-1:0] vmid_index;
  logic [NUM_REFS-1:0][CTX_IDX_W-1:0] ctx_index;
  logic [VMID_ENTRIES-1:0] vmid_pinned_q;
  logic [CTX_ENTRIES-1:0] ctx_pinned_q;

  assign refs = {walker_ref_i, pending_ref_i, slot_ref_i, cur_ref_i};

  always_comb begin
    for (int index = 0; index < NUM_REFS; index++) begin
      ref_valid[index]  = refs[index].valid;
      vmid_index[index] = refs[index].vmid_idx;
      ctx_index[index]  = refs[index].ctx_idx;
    end
  end

  dkt_ctx_pin_rows #(
    .NUM_REFS(NUM_REFS),
    .INDEX_W (VMID_IDX_W)
  ) u_vmid_rows (
    .valid_i (ref_valid),
    .index_i (vmid_index),
    .pinned_o(vmid_pinned_now_o)
  );

  dkt_ctx_pin_rows #(
    .NUM_REFS(NUM_REFS),
    .INDEX_W (CTX_IDX_W)
  ) u_ctx_rows (
    .valid_i (ref_valid),
    .index_i (ctx_index),
    .pinned_o(ctx_pinned_now_o)
  );

  // A new reference is always copied from one that is still held in the
  // following cycle, or comes from a bind that the resolve logic covers, so
  // registering the pins loses nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmid_pinned_q <= '0;
      ctx_pinned_q  <= '0;
    end else begin
      vmid_pinned_q <= vmid_pinned_now_o;
      ctx_pinned_q  <= ctx_pinned_now_o;
    end
  end

  assign vmid_pinned_o = vmid_pinned_q;
  assign ctx_pinned_o  = ctx_pinned_q;

  `DKT_ASSERT_KNOWN(RefValidKnown, ref_valid)

`ifndef SYNTHESIS
  logic [VMID_ENTRIES-1:0] vmid_pinned_plain;
  logic [ CTX_ENTRIES-1:0] ctx_pinned_plain;

  // plain decode of every reference
  always_comb begin
    vmid_pinned_plain = '0;
    ctx_pinned_plain  = '0;

    for (int index = 0; index < NUM_REFS; index++) begin
      if (ref_valid[index]) begin
        vmid_pinned_plain[vmid_index[index]] = 1'b1;
        ctx_pinned_plain[ctx_index[index]]   = 1'b1;
      end
    end
  end

  `DKT_ASSERT(VmidRowsExact, vmid_pinned_now_o == vmid_pinned_plain)
  `DKT_ASSERT(CtxRowsExact, ctx_pinned_now_o == ctx_pinned_plain)
`endif

endmodule
