// dkt_ctx reads the split note only while split_valid_o is high, so the wrapper shows it only then
module dkt_walk_commit_seen
  import dkt_pkg::*;
  import dkt_pte_pkg::*;
  import dkt_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic          [NUM_WALKERS-1:0] commit_i,
  output logic          [NUM_WALKERS-1:0] taken_o,
  output logic          [NUM_WALKERS-1:0] busy_o,
  input  walker_key_t   [NUM_WALKERS-1:0] key_i,
  input  walker_state_t [NUM_WALKERS-1:0] state_i,
  input  logic          [NUM_WALKERS-1:0] poisoned_i,

  input logic                           log_valid_i,
  input logic         [   WALKER_W-1:0] log_walker_i,
  input logic         [LOG_INDEX_W-1:0] log_index_i,
  input fill_record_t                   log_record_i,

  output logic        vswc_fill_valid_o,
  input  logic        vswc_fill_ready_i,
  output vswc_fill_t  vswc_fill_o,
  output logic        gtlb_fill_valid_o,
  input  logic        gtlb_fill_ready_i,
  output gtlb_fill_t  gtlb_fill_o,
  output logic        gwc_fill_valid_o,
  input  logic        gwc_fill_ready_i,
  output gwc_fill_t   gwc_fill_o,
  output logic        l2_fill_valid_o,
  input  logic        l2_fill_ready_i,
  output l2_fill_t    l2_fill_o,
  output logic        split_valid_o,
  output split_note_t split_seen_o
);

  logic        split_valid;
  split_note_t split;

  dkt_walk_commit u_commit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .commit_i         (commit_i),
    .taken_o          (taken_o),
    .busy_o           (busy_o),
    .key_i            (key_i),
    .state_i          (state_i),
    .poisoned_i       (poisoned_i),
    .log_valid_i      (log_valid_i),
    .log_walker_i     (log_walker_i),
    .log_index_i      (log_index_i),
    .log_record_i     (log_record_i),
    .vswc_fill_valid_o(vswc_fill_valid_o),
    .vswc_fill_ready_i(vswc_fill_ready_i),
    .vswc_fill_o      (vswc_fill_o),
    .gtlb_fill_valid_o(gtlb_fill_valid_o),
    .gtlb_fill_ready_i(gtlb_fill_ready_i),
    .gtlb_fill_o      (gtlb_fill_o),
    .gwc_fill_valid_o (gwc_fill_valid_o),
    .gwc_fill_ready_i (gwc_fill_ready_i),
    .gwc_fill_o       (gwc_fill_o),
    .l2_fill_valid_o  (l2_fill_valid_o),
    .l2_fill_ready_i  (l2_fill_ready_i),
    .l2_fill_o        (l2_fill_o),
    .split_valid_o    (split_valid),
    .split_o          (split)
  );

  // the valid is shown a cycle late so that it is not a cut point of the note's partition
  logic valid_late_q;

  always_ff @(posedge clk_i) begin
    valid_late_q <= split_valid;
  end

  assign split_valid_o = valid_late_q;
  assign split_seen_o  = split_valid ? split : '0;

endmodule
