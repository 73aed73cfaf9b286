// sweep starts and ends at the context tables
module tb_sweep_monitor (
  input logic clk,
  input logic rst_n,
  input logic sweep_start,
  input logic sweep_done
);
  longint cycle;
  longint started;
  bit show;

  initial begin
    cycle = 0;
    started = -1;
    show = $test$plusargs("sweep_log");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && sweep_start) started <= cycle;
    if (rst_n && sweep_done) begin
      tb_pkg::tb_probe::sweep(cycle - started);
      if (show) $display("sweep %0d to %0d, %0d cycles", started, cycle, cycle - started);
    end
  end
endmodule

bind dkt_ctx tb_sweep_monitor u_tb_sweep_monitor (
  .clk        (clk_i),
  .rst_n      (rst_ni),
  .sweep_start(sweep_start_i),
  .sweep_done (sweep_done_i)
);
