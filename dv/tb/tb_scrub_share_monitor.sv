// scrub set reads per array, printed when the run ends
module tb_scrub_share_monitor
  import dkt_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                sweep_start,
  input logic [L2_BANKS-1:0] l2_read,
  input logic                gtlb_read,
  input logic                urgent
);
  longint cycles;
  longint l2_reads;
  longint gtlb_reads;
  longint urgent_cycles;
  longint sweeps;

  initial begin
    cycles = 0;
    l2_reads = 0;
    gtlb_reads = 0;
    urgent_cycles = 0;
    sweeps = 0;
  end

  always @(posedge clk)
    if (rst_n) begin
      cycles <= cycles + 1;
      l2_reads <= l2_reads + longint'($countones(l2_read));
      gtlb_reads <= gtlb_reads + longint'(gtlb_read);
      urgent_cycles <= urgent_cycles + longint'(urgent);
      sweeps <= sweeps + longint'(sweep_start);
    end

  final
    if (cycles > 0) begin
      $display("MEASURE scrub_l2_bank_share %0.1f%% (%0d set reads in %0d cycles of %0d banks)",
               100.0 * real'(l2_reads) / real'(cycles * L2_BANKS), l2_reads, cycles, L2_BANKS);
      $display("MEASURE scrub_gtlb_share %0.1f%% (%0d set reads)",
               100.0 * real'(gtlb_reads) / real'(cycles), gtlb_reads);
      $display("MEASURE scrub_sweeps %0d, urgent in %0d cycles", sweeps, urgent_cycles);
    end
endmodule

bind dkt_scrub tb_scrub_share_monitor u_tb_scrub_share (
  .clk        (clk_i),
  .rst_n      (rst_ni),
  .sweep_start(sweep_start_o),
  .l2_read    (l2_valid_o & l2_ready_i),
  .gtlb_read  (gtlb_valid_o && gtlb_ready_i),
  .urgent     (urgent_o)
);
