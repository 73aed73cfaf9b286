`include "dkt_assert.svh"

module dkt_ctx_sizes
  import dkt_pkg::*;
  import dkt_ctx_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // fill notes, whose epochs the epoch registers check
  /* verilator lint_off UNUSEDSIGNAL */
  input l2_fill_note_t l2_fill_note_i,
  input g_fill_note_t  g_fill_note_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic          vs_note_current_i,
  input logic          ctx_note_current_i,
  input logic          g_note_current_i,

  // split notes
  input logic        split_valid_i,
  input split_note_t split_i,

  // table writes rebind an entry, their keys are stored in dkt_ctx
  /* verilator lint_off UNUSEDSIGNAL */
  input vmid_write_t vmid_write_i,
  input ctx_write_t  ctx_write_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // epoch advances
  input logic [VMID_ENTRIES-1:0] vs_advance_i,
  input logic [VMID_ENTRIES-1:0] g_advance_i,
  input logic [ CTX_ENTRIES-1:0] ctx_advance_i,

  // size-present bits
  output l2_sizes_t [VMID_ENTRIES-1:0] vmid_sizes_o,
  output g_sizes_t  [VMID_ENTRIES-1:0] g_sizes_o,
  output l2_sizes_t [ CTX_ENTRIES-1:0] ctx_sizes_o,

  // split bits, as registered and with this cycle's note
  output logic [VMID_ENTRIES-1:0] vs_split_o,
  output logic [VMID_ENTRIES-1:0] g_split_o,
  output logic [ CTX_ENTRIES-1:0] ctx_split_o,
  output logic [VMID_ENTRIES-1:0] vs_split_now_o,
  output logic [VMID_ENTRIES-1:0] g_split_now_o,
  output logic [ CTX_ENTRIES-1:0] ctx_split_now_o
);

  l2_sizes_t [VMID_ENTRIES-1:0] vmid_sizes_q;
  g_sizes_t [VMID_ENTRIES-1:0] g_sizes_q;
  l2_sizes_t [CTX_ENTRIES-1:0] ctx_sizes_q;
  logic [VMID_ENTRIES-1:0] vs_split_q;
  logic [VMID_ENTRIES-1:0] g_split_q;
  logic [CTX_ENTRIES-1:0] ctx_split_q;
  l2_sizes_t note_l2_size;
  g_sizes_t note_g_size;
  logic [VMID_ENTRIES-1:0] vmid_rebind;
  logic [CTX_ENTRIES-1:0] ctx_rebind;

  // split bits including this cycle's note
  for (genvar entry = 0; entry < VMID_ENTRIES; entry++) begin : g_vmid_split
    logic note_here;

    assign note_here = split_valid_i && split_i.vmid_idx == VMID_IDX_W'(entry);
    assign vs_split_now_o[entry] = vs_split_q[entry]
                                || (note_here && split_i.vs_split && split_i.global_map);
    assign g_split_now_o[entry] = g_split_q[entry] || (note_here && split_i.g_split);
  end

  for (genvar entry = 0; entry < CTX_ENTRIES; entry++) begin : g_ctx_split
    assign ctx_split_now_o[entry] = ctx_split_q[entry]
                                 || (split_valid_i && split_i.vs_split && !split_i.global_map
                                     && split_i.ctx_idx == CTX_IDX_W'(entry));
  end

  // size of the noted fill
  always_comb begin
    note_l2_size = '0;
    note_g_size  = '0;

    if (l2_fill_note_i.size inside {SIZE_4K, SIZE_64K, SIZE_2M}) begin
      note_l2_size[l2_fill_note_i.size[1:0]] = 1'b1;
    end

    if (g_fill_note_i.size inside {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G}) begin
      note_g_size[g_fill_note_i.size[1:0]] = 1'b1;
    end else begin
      // a 512G leaf is held split to 1G
      note_g_size[2'(SIZE_1G)] = 1'b1;
    end
  end

  always_comb begin
    for (int entry = 0; entry < VMID_ENTRIES; entry++) begin
      vmid_rebind[entry] = vmid_write_i.valid && vmid_write_i.idx == VMID_IDX_W'(entry);
    end

    for (int entry = 0; entry < CTX_ENTRIES; entry++) begin
      ctx_rebind[entry] = ctx_write_i.valid && ctx_write_i.idx == CTX_IDX_W'(entry);
    end
  end

  // Rebinding an entry or advancing its epoch clears its size and split
  // bits, and that wins over a note in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmid_sizes_q <= '0;
      g_sizes_q    <= '0;
      ctx_sizes_q  <= '0;
      vs_split_q   <= '0;
      g_split_q    <= '0;
      ctx_split_q  <= '0;
    end else begin
      for (int entry = 0; entry < VMID_ENTRIES; entry++) begin
        if (vmid_rebind[entry] || vs_advance_i[entry]) begin
          vmid_sizes_q[entry] <= '0;
          vs_split_q[entry]   <= 1'b0;
        end else begin
          vs_split_q[entry] <= vs_split_now_o[entry];

          if (vs_note_current_i && l2_fill_note_i.global_map
              && l2_fill_note_i.vmid_idx == VMID_IDX_W'(entry)) begin
            vmid_sizes_q[entry] <= vmid_sizes_q[entry] | note_l2_size;
          end
        end

        if (vmid_rebind[entry] || g_advance_i[entry]) begin
          g_sizes_q[entry] <= '0;
          g_split_q[entry] <= 1'b0;
        end else begin
          g_split_q[entry] <= g_split_now_o[entry];

          if (g_note_current_i && g_fill_note_i.vmid_idx == VMID_IDX_W'(entry)) begin
            g_sizes_q[entry] <= g_sizes_q[entry] | note_g_size;
          end
        end
      end

      for (int entry = 0; entry < CTX_ENTRIES; entry++) begin
        if (ctx_rebind[entry] || ctx_advance_i[entry]) begin
          ctx_sizes_q[entry] <= '0;
          ctx_split_q[entry] <= 1'b0;
        end else begin
          ctx_split_q[entry] <= ctx_split_now_o[entry];

          if (vs_note_current_i && ctx_note_current_i
              && l2_fill_note_i.ctx_idx == CTX_IDX_W'(entry)) begin
            ctx_sizes_q[entry] <= ctx_sizes_q[entry] | note_l2_size;
          end
        end
      end
    end
  end

  assign vmid_sizes_o = vmid_sizes_q;
  assign g_sizes_o    = g_sizes_q;
  assign ctx_sizes_o  = ctx_sizes_q;
  assign vs_split_o   = vs_split_q;
  assign g_split_o    = g_split_q;
  assign ctx_split_o  = ctx_split_q;

  `DKT_ASSERT(VsAdvanceClearsSplit, ($past(vs_advance_i) & vs_split_q) == '0)
  `DKT_ASSERT(GAdvanceClearsSplit, ($past(g_advance_i) & g_split_q) == '0)
  `DKT_ASSERT(CtxAdvanceClearsSplit, ($past(ctx_advance_i) & ctx_split_q) == '0)
  `DKT_ASSERT_KNOWN(SplitValidKnown, split_valid_i)

endmodule
