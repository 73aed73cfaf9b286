// lookups of the watched page that an L2 bank grants while a probe covering it waits there
module tb_l2_guard_monitor
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic                              clk,
  input logic                              rst_n,
  input logic          [    NUM_CORES-1:0] lookup_valid,
  input l2_lookup_t    [    NUM_CORES-1:0] lookup,
  input logic          [    NUM_CORES-1:0] lookup_grant,
  input logic                              result_valid,
  input l2_result_t                        result,
  input logic                              probe_valid,
  input l2_probe_ref_t                     probe_ref,
  input logic                              probe_pop,
  input logic                              probe_finish,
  input logic          [PROBE_INDEX_W-1:0] probe_finish_index,
  input logic          [  PROBE_DEPTH-1:0] ring_valid,
  input l2_probe_t     [  PROBE_DEPTH-1:0] ring,
  input ctx_select_t                       kill
);
  tb_pkg::tb_bank_guard watch;
  logic guard_seen;

  initial watch = new();

  always @(posedge clk)
    if (!rst_n) begin
      watch.reset();
      guard_seen <= 1'b0;
    end else if (tb_pkg::tb_guard_watch::watching)
      guard_seen <= watch.step(
          lookup_valid,
          lookup,
          lookup_grant,
          result_valid,
          result,
          probe_valid,
          probe_ref,
          probe_pop,
          probe_finish,
          probe_finish_index,
          ring_valid,
          ring,
          kill
      );
    else guard_seen <= 1'b0;

  GuardedLookup :
  cover property (@(posedge clk) disable iff (!rst_n) guard_seen);
endmodule

bind dkt_l2_bank tb_l2_guard_monitor u_tb_l2_guard_monitor (
  .clk               (clk_i),
  .rst_n             (rst_ni),
  .lookup_valid      (lookup_valid_i),
  .lookup            (lookup_i),
  .lookup_grant      (lookup_grant_o),
  .result_valid      (result_valid_o),
  .result            (result_o),
  .probe_valid       (probe_valid_i),
  .probe_ref         (probe_ref_i),
  .probe_pop         (probe_pop_o),
  .probe_finish      (probe_finish_o),
  .probe_finish_index(probe_finish_index_o),
  .ring_valid        (ring_valid_i),
  .ring              (ring_i),
  .kill              (kill_i)
);
