// walk commit occupancy and waits, printed when the run ends
module tb_commit_share_monitor
  import dkt_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [NUM_WALKERS-1:0] commit,
  input logic [NUM_WALKERS-1:0] taken,
  input logic [NUM_WALKERS-1:0] busy,
  input logic                   l2_fill
);
  longint cycles;
  longint busy_cycles;
  longint queued_cycles;
  longint commits;
  longint l2_fills;
  longint wait_sum;
  longint wait_max;
  longint waiting[NUM_WALKERS];

  initial begin
    cycles = 0;
    busy_cycles = 0;
    queued_cycles = 0;
    commits = 0;
    l2_fills = 0;
    wait_sum = 0;
    wait_max = 0;
    foreach (waiting[w]) waiting[w] = 0;
  end

  // a walker waits from the first cycle of its commit request to the cycle it is taken
  always @(posedge clk)
    if (!rst_n) begin
      foreach (waiting[w]) waiting[w] <= 0;
    end else begin
      cycles <= cycles + 1;
      busy_cycles <= busy_cycles + longint'(busy != '0);
      queued_cycles <= queued_cycles + longint'((commit & ~taken) != '0);
      commits <= commits + longint'($countones(taken));
      l2_fills <= l2_fills + longint'(l2_fill);
      for (int w = 0; w < NUM_WALKERS; w++) begin
        if (taken[w]) begin
          wait_sum <= wait_sum + waiting[w];
          if (waiting[w] > wait_max) wait_max <= waiting[w];
          waiting[w] <= 0;
        end else if (commit[w]) begin
          waiting[w] <= waiting[w] + 1;
        end
      end
    end

  final
    if (cycles > 0) begin
      $display("MEASURE walk_commit_busy_share %0.1f%% (%0d commits, %0d l2 fills in %0d cycles)",
               100.0 * real'(busy_cycles) / real'(cycles), commits, l2_fills, cycles);
      $display("MEASURE walk_commit_queued_share %0.1f%%",
               100.0 * real'(queued_cycles) / real'(cycles));
      $display("MEASURE walk_commit_wait mean %0.2f max %0d cycles",
               commits > 0 ? real'(wait_sum) / real'(commits) : 0.0, wait_max);
    end
endmodule

bind dkt_walk_commit tb_commit_share_monitor u_tb_commit_share (
  .clk    (clk_i),
  .rst_n  (rst_ni),
  .commit (commit_i),
  .taken  (taken_o),
  .busy   (busy_o),
  .l2_fill(l2_fill_valid_o && l2_fill_ready_i)
);
