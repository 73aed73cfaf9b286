module dkt_ctx_epochs_formal #(
  parameter  int ENTRIES    = 2,
  parameter  int EPOCH_BITS = 3,
  localparam int IDX_W      = $clog2(ENTRIES)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                  note_valid_i,
  input logic [     IDX_W-1:0] note_idx_i,
  input logic [EPOCH_BITS-1:0] note_epoch_i,
  input logic [   ENTRIES-1:0] cand_i,
  input logic                  apply_i,
  input logic                  sweep_start_i,
  input logic                  sweep_done_i,

  input logic [IDX_W-1:0] watch_idx_i,
  input logic             keep_i,
  input logic             drop_i,
  input logic             visit_i
);

  logic note_valid;
  logic note_current;
  logic apply;
  logic block;
  logic [ENTRIES-1:0] advance;
  logic sweep_start;
  logic sweep_done;
  logic [ENTRIES-1:0][EPOCH_BITS-1:0] epoch;

  logic [ENTRIES-1:0] advanced_q;
  logic [ENTRIES-1:0] on_floor;
  logic [ENTRIES-1:0] snapshot_in_window;
  logic [IDX_W-1:0] watch_q;
  logic [EPOCH_BITS-1:0] current;
  logic sweeping_q;
  logic visited_q;
  logic held_q;
  logic [EPOCH_BITS-1:0] held_epoch_q;
  logic stale;
  logic create;

  // fence side applies only when unblocked, and the scrubber runs one sweep at a time
  assign note_valid = note_valid_i && int'(note_idx_i) < ENTRIES;
  assign apply = apply_i && !block;
  assign sweep_start = sweep_start_i && !sweeping_q;
  assign sweep_done = sweep_done_i && sweeping_q && visited_q;

  /* verilator lint_off PINCONNECTEMPTY */
  dkt_ctx_epochs #(
    .ENTRIES   (ENTRIES),
    .EPOCH_BITS(EPOCH_BITS)
  ) u_epochs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .note_valid_i  (note_valid),
    .note_idx_i    (note_idx_i),
    .note_epoch_i  (note_epoch_i),
    .note_current_o(note_current),
    .candidate_i   (cand_i),
    .apply_i       (apply),
    .block_o       (block),
    .advance_o     (advance),
    .advance_ok_o  (),
    .sweep_start_i (sweep_start),
    .sweep_done_i  (sweep_done),
    .half_o        (),
    .epoch_o       (epoch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // floor window of every register, from the unit's own registers
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_floor
    assign on_floor[entry] = epoch[entry] == u_epochs.floor_q[entry];
    assign snapshot_in_window[entry] = u_epochs.snapshot_q[entry] - u_epochs.floor_q[entry]
                                    <= epoch[entry] - u_epochs.floor_q[entry];
  end

  // One sram entry of the watched register stands for all of them. It is written by a fill
  // whose note is current, can be overwritten at any time, and is removed by the sweep when
  // its epoch is stale at the visit of its set.
  assign current = epoch[watch_q];
  assign stale   = held_epoch_q != current;
  assign create  = note_current && keep_i && note_idx_i == watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advanced_q   <= '0;
      watch_q      <= '0;
      sweeping_q   <= 1'b0;
      visited_q    <= 1'b0;
      held_q       <= 1'b0;
      held_epoch_q <= '0;
    end else begin
      advanced_q <= advance;

      if (!sweeping_q && !held_q && !create && int'(watch_idx_i) < ENTRIES) begin
        watch_q <= watch_idx_i;
      end

      if (sweep_start) begin
        sweeping_q <= 1'b1;
        visited_q  <= 1'b0;
      end else if (sweep_done) begin
        sweeping_q <= 1'b0;
      end else if (sweeping_q && visit_i) begin
        visited_q <= 1'b1;
      end

      if (create) begin
        held_q       <= 1'b1;
        held_epoch_q <= note_epoch_i;
      end else if (drop_i || (sweeping_q && visit_i && stale)) begin
        held_q <= 1'b0;
      end
    end
  end

  // unit checks, also in the unit behind SYNTHESIS
  NoAdvanceOntoFloor :
  assert property (@(posedge clk_i) !rst_ni || (advanced_q & on_floor) == '0);
  SnapshotInWindow :
  assert property (@(posedge clk_i) !rst_ni || snapshot_in_window == '1);

  // against the watched entry
  // NoAdvanceOntoLive is also in the unit, behind SYNTHESIS, which this proof defines
  NoAdvanceOntoLive :
  assert property (@(posedge clk_i) !rst_ni || !held_q || !advance[watch_q]
                   || current + EPOCH_BITS'(1) != held_epoch_q);
  LiveWithinWindow :
  assert property (@(posedge clk_i) !rst_ni || !held_q
                   || held_epoch_q - u_epochs.floor_q[watch_q] <= current - u_epochs.floor_q[watch_q]);
  CurrentLiveIsUsed :
  assert property (@(posedge clk_i) !rst_ni || !held_q || stale || u_epochs.used_q[watch_q]);

`ifdef FORMAL
  FullWindowWithLive :
  cover property (@(posedge clk_i) rst_ni && held_q && !stale
                  && current + EPOCH_BITS'(1) == u_epochs.floor_q[watch_q]);
  WrapWithLive :
  cover property (@(posedge clk_i) rst_ni && held_q && advance[watch_q] && current == '1);
  FloorRaisedUnderLive :
  cover property (@(posedge clk_i) rst_ni && held_q && sweep_done
                  && u_epochs.snapshot_q[watch_q] != u_epochs.floor_q[watch_q]);

  `include "dkt_formal_start.svh"
`endif

endmodule
