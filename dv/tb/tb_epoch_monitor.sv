// epoch changes and blocked fences at the context-table ports
module tb_epoch_monitor
  import dkt_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] vs_epoch,
  input logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] g_epoch,
  input logic [ CTX_ENTRIES-1:0][EPOCH_W-1:0] ctx_epoch,
  input logic                                 fence_status_valid,
  input logic                                 fence_blocked
);
  logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] last_vs;
  logic [VMID_ENTRIES-1:0][EPOCH_W-1:0] last_g;
  logic [ CTX_ENTRIES-1:0][EPOCH_W-1:0] last_ctx;
  logic                                 primed;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      primed <= 1'b0;
    end else begin
      primed   <= 1'b1;
      last_vs  <= vs_epoch;
      last_g   <= g_epoch;
      last_ctx <= ctx_epoch;
      if (fence_status_valid && fence_blocked) tb_pkg::tb_probe::fence_blocked();
      if (primed)
        for (int v = 0; v < VMID_ENTRIES; v++) begin
          if (vs_epoch[v] != last_vs[v])
            tb_pkg::tb_probe::epoch_step(v, 1'b0, last_vs[v], vs_epoch[v]);
          if (g_epoch[v] != last_g[v]) tb_pkg::tb_probe::epoch_step(v, 1'b1, last_g[v], g_epoch[v]);
        end
      if (primed)
        for (int c = 0; c < CTX_ENTRIES; c++)
        if (ctx_epoch[c] != last_ctx[c])
          tb_pkg::tb_probe::context_step(c, last_ctx[c], ctx_epoch[c]);
    end
endmodule

bind dkt_ctx tb_epoch_monitor u_tb_epoch_monitor (
  .clk               (clk_i),
  .rst_n             (rst_ni),
  .vs_epoch          (ctx_state_o.vs_epoch),
  .g_epoch           (ctx_state_o.g_epoch),
  .ctx_epoch         (ctx_state_o.ctx_epoch),
  .fence_status_valid(fence_status_valid_o),
  .fence_blocked     (fence_blocked_o)
);
