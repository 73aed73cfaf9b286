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

  localparam int VMID_LOW_W = VMID_IDX_W >> 1;
  localparam int VMID_LOW_N = 1 << VMID_LOW_W;
  localparam int VMID_HIGH_N = VMID_ENTRIES >> VMID_LOW_W;
  localparam int CTX_LOW_W = CTX_IDX_W >> 1;
  localparam int CTX_LOW_N = 1 << CTX_LOW_W;
  localparam int CTX_HIGH_N = CTX_ENTRIES >> CTX_LOW_W;

  ctx_ref_t [NUM_REFS-1:0] refs;
  logic [NUM_REFS-1:0] ref_valid;
  logic [VMID_HIGH_N-1:0][NUM_REFS-1:0] vmid_high;
  logic [VMID_LOW_N-1:0][NUM_REFS-1:0] vmid_low;
  logic [CTX_HIGH_N-1:0][NUM_REFS-1:0] ctx_high;
  logic [CTX_LOW_N-1:0][NUM_REFS-1:0] ctx_low;
  logic [VMID_ENTRIES-1:0] vmid_pinned_q;
  logic [CTX_ENTRIES-1:0] ctx_pinned_q;

  assign refs = {walker_ref_i, pending_ref_i, slot_ref_i, cur_ref_i};

  always_comb begin
    for (int index = 0; index < NUM_REFS; index++) begin
      ref_valid[index] = refs[index].valid;
    end
  end

  // Each index is split in two halves, and every half value gets the vector of references that
  // hold it. An entry is pinned when a reference is in both vectors of its halves. A shift by
  // the whole index maps to a wide barrel shifter per reference.
  for (genvar value = 0; value < VMID_HIGH_N; value++) begin : g_vmid_high
    always_comb begin
      for (int index = 0; index < NUM_REFS; index++) begin
        vmid_high[value][index] = ref_valid[index]
            && refs[index].vmid_idx[VMID_IDX_W-1:VMID_LOW_W] == (VMID_IDX_W - VMID_LOW_W)'(value);
      end
    end
  end

  for (genvar value = 0; value < VMID_LOW_N; value++) begin : g_vmid_low
    always_comb begin
      for (int index = 0; index < NUM_REFS; index++) begin
        vmid_low[value][index] = refs[index].vmid_idx[VMID_LOW_W-1:0] == VMID_LOW_W'(value);
      end
    end
  end

  for (genvar value = 0; value < CTX_HIGH_N; value++) begin : g_ctx_high
    always_comb begin
      for (int index = 0; index < NUM_REFS; index++) begin
        ctx_high[value][index] = ref_valid[index]
            && refs[index].ctx_idx[CTX_IDX_W-1:CTX_LOW_W] == (CTX_IDX_W - CTX_LOW_W)'(value);
      end
    end
  end

  for (genvar value = 0; value < CTX_LOW_N; value++) begin : g_ctx_low
    always_comb begin
      for (int index = 0; index < NUM_REFS; index++) begin
        ctx_low[value][index] = refs[index].ctx_idx[CTX_LOW_W-1:0] == CTX_LOW_W'(value);
      end
    end
  end

  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_entry
    dkt_any_match #(
      .WIDTH(NUM_REFS)
    ) u_any (
      .in_i (vmid_high[entry>>VMID_LOW_W] & vmid_low[entry&(VMID_LOW_N-1)]),
      .any_o(vmid_pinned_now_o[entry])
    );
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_entry
    dkt_any_match #(
      .WIDTH(NUM_REFS)
    ) u_any (
      .in_i (ctx_high[entry>>CTX_LOW_W] & ctx_low[entry&(CTX_LOW_N-1)]),
      .any_o(ctx_pinned_now_o[entry])
    );
  end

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

endmodule
