// restart hold and fence relookups at the relookup unit
module tb_hold_monitor
  import dkt_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 hold,
  input logic [NUM_SLOTS-1:0] sent,
  input logic [NUM_SLOTS-1:0] forced,
  input logic [NUM_SLOTS-1:0] looked,
  input logic [NUM_SLOTS-1:0] was_forced
);
  // counted as the relookup unit counts them
  always @(posedge clk)
    if (rst_n)
      tb_pkg::tb_hold_probe::sample (hold, $countones(sent & looked & (was_forced | ~forced)));
endmodule

bind dkt_sdn_relookup tb_hold_monitor u_tb_hold_monitor (
  .clk       (clk_i),
  .rst_n     (rst_ni),
  .hold      (restart_hold_o),
  .sent      (sent),
  .forced    (forced),
  .looked    (looked_q),
  .was_forced(forced_q)
);
