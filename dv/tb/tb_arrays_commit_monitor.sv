// the walker whose fill log is being written
module tb_arrays_commit_monitor
  import dkt_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [NUM_WALKERS-1:0] busy
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_commit(
    input int unit,
    input int walker
  );

  int unit;
  int shown;
  int walker;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    shown = -2;
  end

  always_comb begin
    walker = -1;
    for (int w = 0; w < NUM_WALKERS; w++) if (busy[w]) walker = w;
  end

  // a fill is offered one cycle after its commit starts at the earliest, so the change is seen first
  always @(posedge clk)
    if (!rst_n) begin
      shown <= -2;
    end else if (walker != shown) begin
      tb_arrays_commit(unit, walker);
      shown <= walker;
    end
endmodule

bind dkt_walk_commit tb_arrays_commit_monitor u_tb_arrays_commit (
  .clk  (clk_i),
  .rst_n(rst_ni),
  .busy (busy_o)
);
