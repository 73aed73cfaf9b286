// instance id and reset of each instance, for the array checks
module tb_arrays_top_monitor
  import dkt_pkg::*;
(
  input logic   clk,
  input logic   rst_n,
  input strap_t strap
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_instance(
    input int unit,
    input int id
  );
  import "DPI-C" function void tb_arrays_reset(input int unit);

  int unit;

  initial unit = tb_arrays_unit($sformatf("%m"));

  always @(posedge clk)
    if (!rst_n) tb_arrays_reset(unit);
    else tb_arrays_instance(unit, int'(strap.instance_id));
endmodule

bind dkt_top tb_arrays_top_monitor u_tb_arrays_top (
  .clk  (clk_i),
  .rst_n(rst_ni),
  .strap(strap_i)
);
