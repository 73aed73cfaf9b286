// lookups that dkt_l1 hands to dkt_l2, seen at the slice ports
module tb_l2_req_monitor
  import dkt_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic    [NUM_CORES-1:0] valid,
  input logic    [NUM_CORES-1:0] ready,
  input l2_req_t [NUM_CORES-1:0] req
);
  always @(posedge clk)
    if (rst_n)
      for (int c = 0; c < NUM_CORES; c++)
        if (valid[c] && ready[c]) begin
          tb_pkg::tb_probe::l2_lookup(c, req[c].force_walk);
          tb_pkg::tb_probe::l2_request(c, req[c].slot, req[c].vpn, req[c].force_walk);
          tb_pkg::tb_forced::lookup(c, req[c]);
        end
endmodule

bind dkt_l1 tb_l2_req_monitor u_tb_l2_req_monitor (
  .clk  (clk_i),
  .rst_n(rst_ni),
  .valid(l2_req_valid_o),
  .ready(l2_req_ready_i),
  .req  (l2_req_o)
);
