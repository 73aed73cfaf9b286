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

  localparam int LEVELS = $clog2(NUM_REFS);
  localparam int PADDED = 1 << LEVELS;
  localparam int VMID_LOW_W = VMID_IDX_W >> 1;
  localparam int VMID_LOW_N = 1 << VMID_LOW_W;
  localparam int VMID_HIGH_N = VMID_ENTRIES >> VMID_LOW_W;
  localparam int CTX_LOW_W = CTX_IDX_W >> 1;
  localparam int CTX_LOW_N = 1 << CTX_LOW_W;
  localparam int CTX_HIGH_N = CTX_ENTRIES >> CTX_LOW_W;

  ctx_ref_t [NUM_REFS-1:0] refs;
  logic [NUM_REFS-1:0] ref_valid;
  logic [NUM_REFS-1:0][VMID_ENTRIES-1:0] vmid_decoded;
  logic [NUM_REFS-1:0][CTX_ENTRIES-1:0] ctx_decoded;
  logic [VMID_ENTRIES-1:0] vmid_pinned_q;
  logic [CTX_ENTRIES-1:0] ctx_pinned_q;

  assign refs = {walker_ref_i, pending_ref_i, slot_ref_i, cur_ref_i};

  // Each index is decoded as two halves and every row is the and of one line from each half.
  // A single shift by the whole index maps to a wide barrel shifter per reference.
  always_comb begin
    for (int index = 0; index < NUM_REFS; index++) begin
      logic [VMID_HIGH_N-1:0] vmid_high;
      logic [ VMID_LOW_N-1:0] vmid_low;
      logic [ CTX_HIGH_N-1:0] ctx_high;
      logic [  CTX_LOW_N-1:0] ctx_low;

      ref_valid[index] = refs[index].valid;
      vmid_high = VMID_HIGH_N'(ref_valid[index]) << refs[index].vmid_idx[VMID_IDX_W-1:VMID_LOW_W];
      vmid_low = VMID_LOW_N'(1) << refs[index].vmid_idx[VMID_LOW_W-1:0];
      ctx_high = CTX_HIGH_N'(ref_valid[index]) << refs[index].ctx_idx[CTX_IDX_W-1:CTX_LOW_W];
      ctx_low = CTX_LOW_N'(1) << refs[index].ctx_idx[CTX_LOW_W-1:0];

      for (int high = 0; high < VMID_HIGH_N; high++) begin
        vmid_decoded[index][high*VMID_LOW_N+:VMID_LOW_N] = vmid_high[high] ? vmid_low : '0;
      end
      for (int high = 0; high < CTX_HIGH_N; high++) begin
        ctx_decoded[index][high*CTX_LOW_N+:CTX_LOW_N] = ctx_high[high] ? ctx_low : '0;
      end
    end
  end

  // balanced or tree over the decoded rows
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    logic [(PADDED>>level)-1:0][VMID_ENTRIES-1:0] vmid_row;
    logic [(PADDED>>level)-1:0][ CTX_ENTRIES-1:0] ctx_row;

    for (genvar index = 0; index < (PADDED >> level); index++) begin : g_node
      if (level > 0) begin : g_or
        assign vmid_row[index] = g_level[level-1].vmid_row[2*index]
                               | g_level[level-1].vmid_row[2*index+1];
        assign ctx_row[index] = g_level[level-1].ctx_row[2*index]
                              | g_level[level-1].ctx_row[2*index+1];
      end else if (index < NUM_REFS) begin : g_leaf
        assign vmid_row[index] = vmid_decoded[index];
        assign ctx_row[index]  = ctx_decoded[index];
      end else begin : g_pad
        assign vmid_row[index] = '0;
        assign ctx_row[index]  = '0;
      end
    end
  end

  assign vmid_pinned_now_o = g_level[LEVELS].vmid_row[0];
  assign ctx_pinned_now_o  = g_level[LEVELS].ctx_row[0];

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
