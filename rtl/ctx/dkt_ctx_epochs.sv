`include "dkt_assert.svh"

module dkt_ctx_epochs
  import dkt_pkg::*;
#(
  parameter  int ENTRIES    = VMID_ENTRIES,
  parameter  int EPOCH_BITS = EPOCH_W,
  localparam int IDX_W      = $clog2(ENTRIES)
) (
  input logic clk_i,
  input logic rst_ni,

  // fill note carrying an epoch value
  input  logic                  note_valid_i,
  input  logic [     IDX_W-1:0] note_idx_i,
  input  logic [EPOCH_BITS-1:0] note_epoch_i,
  output logic                  note_current_o,

  // advance request of the second fence stage
  input  logic [ENTRIES-1:0] candidate_i,
  input  logic               apply_i,
  output logic               block_o,
  output logic [ENTRIES-1:0] advance_o,
  output logic [ENTRIES-1:0] advance_ok_o,

  // sweep
  input  logic sweep_start_i,
  input  logic sweep_done_i,
  output logic half_o,

  output logic [ENTRIES-1:0][EPOCH_BITS-1:0] epoch_o
);

  logic [ENTRIES-1:0][EPOCH_BITS-1:0] epoch_q;
  logic [ENTRIES-1:0][EPOCH_BITS-1:0] floor_q;
  logic [ENTRIES-1:0][EPOCH_BITS-1:0] snapshot_q;
  logic [ENTRIES-1:0] used_d;
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0] note_hit;
  logic [ENTRIES-1:0] used_now;
  logic [ENTRIES-1:0] must_advance;
  logic [ENTRIES-1:0] at_floor;
  logic [ENTRIES-1:0] floor_block;
  logic [ENTRIES-1:0] half_used;

  // fill note
  assign note_current_o = note_valid_i && epoch_q[note_idx_i] == note_epoch_i;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic [EPOCH_BITS-1:0] window;

    assign note_hit[entry] = note_current_o && note_idx_i == IDX_W'(entry);

    // The floor check reads the used bit as registered, to keep the fill note
    // off the kill path. A fill accepted in the cycle of a kill that names its
    // context is dropped at the array port, so it needs no advance.
    assign used_now[entry] = used_q[entry] || note_hit[entry];
    assign must_advance[entry] = candidate_i[entry] && used_q[entry];
    assign at_floor[entry] = epoch_q[entry] + EPOCH_BITS'(1) == floor_q[entry];
    assign floor_block[entry] = must_advance[entry] && at_floor[entry];
    assign advance_o[entry] = must_advance[entry] && apply_i;
    assign advance_ok_o[entry] = !(used_q[entry] && at_floor[entry]);
    assign used_d[entry] = used_now[entry] && !advance_o[entry];

    assign window = epoch_q[entry] - floor_q[entry];
    assign half_used[entry] = window[EPOCH_BITS-1];
  end

  dkt_any_match #(
    .WIDTH(ENTRIES)
  ) u_block (
    .in_i (floor_block),
    .any_o(block_o)
  );

  dkt_any_match #(
    .WIDTH(ENTRIES)
  ) u_half (
    .in_i (half_used),
    .any_o(half_o)
  );

  // epoch, used and window registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q    <= '0;
      floor_q    <= '0;
      snapshot_q <= '0;
      used_q     <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (advance_o[entry]) begin
          epoch_q[entry] <= epoch_q[entry] + EPOCH_BITS'(1);
        end
      end

      if (sweep_start_i) begin
        snapshot_q <= epoch_q;
      end

      if (sweep_done_i) begin
        floor_q <= snapshot_q;
      end

      used_q <= used_d;
    end
  end

  assign epoch_o = epoch_q;

  `DKT_ASSERT(ApplyOnlyUnblocked, !(apply_i && block_o))
  `DKT_ASSERT_KNOWN(NoteValidKnown, note_valid_i)
  `DKT_ASSERT_KNOWN(CandidateKnown, candidate_i)

`ifndef SYNTHESIS
  localparam int VALUES = 2 ** EPOCH_BITS;

  logic [ENTRIES-1:0] advanced_q;
  logic [ENTRIES-1:0] on_floor;
  logic [ENTRIES-1:0] snapshot_in_window;
  logic sweeping_q;
  logic [ENTRIES-1:0][VALUES-1:0] live_q;
  logic [ENTRIES-1:0][VALUES-1:0] seen_q;
  logic [ENTRIES-1:0] onto_live;

  // floor window
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_floor
    assign on_floor[entry] = epoch_q[entry] == floor_q[entry];
    assign snapshot_in_window[entry] = snapshot_q[entry] - floor_q[entry]
                                    <= epoch_q[entry] - floor_q[entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advanced_q <= '0;
    end else begin
      advanced_q <= advance_o;
    end
  end

  // Values an SRAM entry may still hold, per register. A fill note makes the current value
  // live, and a sweep keeps only the values that were current at some point while it ran,
  // because an entry stale at the visit of its set is removed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q <= 1'b0;
    end else if (sweep_start_i) begin
      sweeping_q <= 1'b1;
    end else if (sweep_done_i) begin
      sweeping_q <= 1'b0;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_live
    logic [EPOCH_BITS-1:0] next_epoch;

    assign next_epoch = epoch_q[entry] + EPOCH_BITS'(1);
    assign onto_live[entry] = advance_o[entry] && live_q[entry][next_epoch];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[entry] <= '0;
        seen_q[entry] <= '0;
      end else begin
        if (sweeping_q && sweep_done_i) begin
          live_q[entry] <= live_q[entry] & (seen_q[entry] | (VALUES'(1) << epoch_q[entry]));
        end
        if (note_hit[entry]) begin
          live_q[entry][epoch_q[entry]] <= 1'b1;
        end

        if (sweep_start_i) begin
          seen_q[entry] <= VALUES'(1) << epoch_q[entry];
        end else if (sweeping_q) begin
          seen_q[entry][epoch_q[entry]] <= 1'b1;
        end
      end
    end
  end

  `DKT_ASSERT(NoAdvanceOntoFloor, (advanced_q & on_floor) == '0)
  `DKT_ASSERT(SnapshotInWindow, snapshot_in_window == '1)
  `DKT_ASSERT(NoAdvanceOntoLive, onto_live == '0)
`endif

endmodule
