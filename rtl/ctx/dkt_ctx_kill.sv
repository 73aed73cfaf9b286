module dkt_ctx_kill
  import dkt_pkg::*;
(
  // second fence stage
  input logic                    blocked_i,
  input logic                    any_i,
  input logic                    g_any_i,
  input logic                    vs_all_i,
  input logic                    ctx_all_i,
  input logic                    op_va_i,
  input logic [VMID_ENTRIES-1:0] vmid_match_i,
  input logic [ CTX_ENTRIES-1:0] ctx_match_i,
  input logic [VMID_ENTRIES-1:0] vs_split_i,
  input logic [ CTX_ENTRIES-1:0] ctx_split_i,
  input logic [       VPN_W-1:0] page_i,
  input logic                    all_asid_i,

  output ctx_kill_t kill_o,
  output va_probe_t va_probe_o
);

  always_comb begin
    kill_o = '0;
    kill_o.valid = !blocked_i && any_i;
    kill_o.g_stage = g_any_i;
    kill_o.vmid_mask = vmid_match_i & (vs_all_i ? '1 : op_va_i ? vs_split_i : '0);
    kill_o.ctx_mask = ctx_match_i & (ctx_all_i ? '1 : op_va_i ? ctx_split_i : '0);

    va_probe_o = '0;
    va_probe_o.valid = !blocked_i && op_va_i;
    va_probe_o.vpn = page_i;
    va_probe_o.vmid_mask = vmid_match_i;
    va_probe_o.ctx_mask = ctx_match_i;
    va_probe_o.with_global = all_asid_i;
  end

endmodule
