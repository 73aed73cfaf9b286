// restart hold and fence relookups at the relookup unit
module tb_hold_monitor
  import dkt_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 hold,
  input logic [NUM_SLOTS-1:0] relooked
);
  // lookups that the slots mark as relookups at their handshake
  always @(posedge clk) if (rst_n) tb_pkg::tb_hold_probe::sample (hold, $countones(relooked));
endmodule

bind dkt_sdn_relookup tb_hold_monitor u_tb_hold_monitor (
  .clk     (clk_i),
  .rst_n   (rst_ni),
  .hold    (restart_hold_o),
  .relooked(relooked)
);
