// fence status of every fence unit entry, two cycles after it
module tb_arrays_ctx_monitor (
  input logic clk,
  input logic rst_n,
  input logic fence_status_valid,
  input logic fence_blocked
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_status(
    input int unit,
    input longint cycle,
    input int blocked
  );

  int unit;
  longint cycle;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n && fence_status_valid) tb_arrays_status(unit, cycle, int'(fence_blocked));
    cycle <= cycle + 1;
  end
endmodule

bind dkt_ctx tb_arrays_ctx_monitor u_tb_arrays_ctx (
  .clk               (clk_i),
  .rst_n             (rst_ni),
  .fence_status_valid(fence_status_valid_o),
  .fence_blocked     (fence_blocked_o)
);
