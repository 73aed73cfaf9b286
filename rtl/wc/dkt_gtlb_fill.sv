`include "dkt_assert.svh"

module dkt_gtlb_fill
  import dkt_pkg::*;
  import dkt_gtlb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic alive_i,

  input  logic         fill_valid_i,
  output logic         fill_ready_o,
  input  gtlb_fill_t   fill_i,
  output logic         fill_note_valid_o,
  output g_fill_note_t fill_note_o,

  input logic       [VMID_ENTRIES-1:0][EPOCH_W-1:0] g_epoch_i,
  // only a g-stage kill reaches the g-tlb
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_kill_t                                  kill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input gpa_probe_t                                 gpa_probe_i,
  input logic                                       covered_i,

  // ram side
  input  gtlb_op_e    op_i,
  input  gtlb_way_t   victim_i,
  output logic        request_o,
  output logic        write_o,
  output logic        write_ok_o,
  output gtlb_entry_t entry_o,
  output gtlb_set_t   set_o,
  output gtlb_way_t   way_o
);

  fill_state_e state_d;
  fill_state_e state_q;
  gtlb_entry_t entry_q;
  gtlb_set_t set_q;
  gtlb_way_t way_q;
  logic port_doomed_q;

  gtlb_entry_t arriving;
  logic take;
  logic accept;
  logic port_fenced;
  logic probe_covers;
  logic fenced;

  assign fill_ready_o = alive_i && state_q == FILL_IDLE;
  assign take = fill_valid_i && fill_ready_o;
  assign fill_note_valid_o = take;
  assign fill_note_o = '{vmid_idx: fill_i.vmid_idx, size: fill_i.size, g_epoch: fill_i.g_epoch};

  assign port_fenced = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[fill_i.vmid_idx]
                    || covered_i;
  assign accept = take && !port_fenced && !port_doomed_q
               && fill_i.g_epoch == g_epoch_i[fill_i.vmid_idx];

  always_comb begin
    arriving.vmid_idx = fill_i.vmid_idx;
    arriving.g_epoch = fill_i.g_epoch;
    arriving.size = fill_i.size[1:0];
    arriving.gppn = fill_i.gppn & g_size_mask(fill_i.size[1:0]);
    arriving.ppn = fill_i.ppn;
    arriving.perm = fill_i.perm;
    arriving.pbmt = fill_i.pbmt;
  end

  // a kill or arriving probe dooms a fill at any stage, the write included
  assign probe_covers = g_leaf_contains(entry_q.gppn, entry_q.size, gpa_probe_i.gppn);
  assign fenced = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[entry_q.vmid_idx]
               || gpa_probe_i.valid && gpa_probe_i.vmid_mask[entry_q.vmid_idx] && probe_covers;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FILL_IDLE: begin
        if (accept) begin
          state_d = FILL_READ;
        end
      end
      FILL_READ: begin
        if (fenced) begin
          state_d = FILL_IDLE;
        end else if (op_i == OP_FILL_READ) begin
          state_d = FILL_CHECK;
        end
      end
      FILL_CHECK: begin
        state_d = fenced ? FILL_IDLE : FILL_WRITE;
      end
      // write
      default: begin
        if (fenced || op_i == OP_FILL_WRITE) begin
          state_d = FILL_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FILL_IDLE;
      port_doomed_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      port_doomed_q <= fill_valid_i && !take && (port_doomed_q || port_fenced);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_q <= arriving;
      set_q   <= gtlb_set_of(arriving.gppn, arriving.size);
    end
    if (state_q == FILL_CHECK) begin
      way_q <= victim_i;
    end
  end

  assign request_o = state_q == FILL_READ || state_q == FILL_WRITE;
  assign write_o = state_q == FILL_WRITE;
  assign write_ok_o = !fenced && entry_q.g_epoch == g_epoch_i[entry_q.vmid_idx];
  assign entry_o = entry_q;
  assign set_o = set_q;
  assign way_o = way_q;

  `DKT_ASSERT(CheckAfterRead, state_q != FILL_CHECK || $past(op_i) == OP_FILL_READ)
  `DKT_ASSERT(FillSizeNative,
              !fill_valid_i || fill_i.size inside {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G})
  // The walker withdraws a waiting fill when its walk is poisoned, so only the payload of a
  // fill that is still offered has to hold.
  `DKT_ASSERT(FillHeld, !($past(fill_valid_i && !fill_ready_o) && fill_valid_i) || $stable(fill_i))
  `DKT_ASSERT(FillKnown, !fill_valid_i || !$isunknown(fill_i))
  `DKT_ASSERT(NoteKnown, !fill_note_valid_o || !$isunknown(fill_note_o))
  `DKT_ASSERT_KNOWN(OpKnown, op_i)

endmodule
