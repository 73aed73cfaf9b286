// l2 fill notes and the urgent scrub at the context-table ports
module tb_note_monitor
  import dkt_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                note_valid,
  input logic                                note_global,
  input logic [  CTX_IDX_W-1:0]              note_ctx,
  input logic [    EPOCH_W-1:0]              note_epoch,
  input logic [CTX_ENTRIES-1:0][EPOCH_W-1:0] ctx_epoch,
  input logic                                scrub_urgent
);
  longint cycle;

  initial cycle = 0;

  // a note counts when it carries the epoch current in its own cycle, as the used bit takes it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (note_valid && !note_global && note_epoch == ctx_epoch[note_ctx])
        tb_pkg::tb_probe::context_note(int'(note_ctx), cycle);
      tb_pkg::tb_probe::scrub_sample(scrub_urgent);
    end
  end
endmodule

bind dkt_ctx tb_note_monitor u_tb_note_monitor (
  .clk         (clk_i),
  .rst_n       (rst_ni),
  .note_valid  (l2_fill_note_valid_i),
  .note_global (l2_fill_note_i.global_map),
  .note_ctx    (l2_fill_note_i.ctx_idx),
  .note_epoch  (l2_fill_note_i.epoch.ctx_epoch),
  .ctx_epoch   (ctx_state_o.ctx_epoch),
  .scrub_urgent(scrub_urgent_o)
);
