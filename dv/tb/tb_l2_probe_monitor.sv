// lookups, hits, misses and address probes at the dkt_l2 ports
module tb_l2_probe_monitor
  import dkt_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic      [ NUM_CORES-1:0] req_valid,
  input logic      [ NUM_CORES-1:0] req_ready,
  input l2_req_t   [ NUM_CORES-1:0] req,
  input logic      [ NUM_CORES-1:0] resp_valid,
  input l2_resp_t  [ NUM_CORES-1:0] resp,
  input logic      [MISS_LANES-1:0] miss_valid,
  input logic      [MISS_LANES-1:0] miss_ready,
  input miss_req_t [MISS_LANES-1:0] miss,
  input logic                       probe_valid,
  input logic      [     VPN_W-1:0] probe_vpn,
  input logic                       probe_done
);
  always @(posedge clk)
    if (!rst_n) tb_pkg::tb_guard_watch::reset();
    else begin
      tb_pkg::tb_guard_watch::tick();
      if (probe_done) tb_pkg::tb_guard_watch::done();
      if (probe_valid) tb_pkg::tb_guard_watch::probe(probe_vpn);
      for (int c = 0; c < NUM_CORES; c++)
      if (req_valid[c] && req_ready[c]) tb_pkg::tb_guard_watch::lookup(c, req[c].slot, req[c].vpn);
      for (int c = 0; c < NUM_CORES; c++)
      if (resp_valid[c]) tb_pkg::tb_guard_watch::hit(c, resp[c].slot);
      for (int l = 0; l < MISS_LANES; l++)
      if (miss_valid[l] && miss_ready[l])
        tb_pkg::tb_guard_watch::miss(int'(miss[l].core), miss[l].slot);
    end
endmodule

bind dkt_l2 tb_l2_probe_monitor u_tb_l2_probe_monitor (
  .clk        (clk_i),
  .rst_n      (rst_ni),
  .req_valid  (req_valid_i),
  .req_ready  (req_ready_o),
  .req        (req_i),
  .resp_valid (resp_valid_o),
  .resp       (resp_o),
  .miss_valid (miss_valid_o),
  .miss_ready (miss_ready_i),
  .miss       (miss_o),
  .probe_valid(va_probe_i.valid),
  .probe_vpn  (va_probe_i.vpn),
  .probe_done (probe_done_o)
);
