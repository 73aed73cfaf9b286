// context binds and L2 lookups of one slice
module tb_arrays_slice_monitor
  import dkt_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      resolve_valid,
  input logic      resolve_ready,
  input ctx_key_t  resolve_key,
  input logic      resolve_done,
  input ctx_bind_t resolve_bind,
  input logic      l2_req_valid,
  input logic      l2_req_ready,
  input l2_req_t   l2_req
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_resolve_key(
    input int unit,
    input int virt,
    input int vs_mode,
    input int asid,
    input int vmid
  );
  import "DPI-C" function void tb_arrays_resolve_bind(
    input int unit,
    input int ctx_idx
  );
  import "DPI-C" function void tb_arrays_lookup(
    input int unit,
    input longint cycle,
    input int slot,
    input longint vpn
  );

  int unit;
  longint cycle;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (resolve_done) tb_arrays_resolve_bind(unit, int'(resolve_bind.ctx_idx));
      if (resolve_valid && resolve_ready)
        tb_arrays_resolve_key(unit, int'(resolve_key.virt), int'(resolve_key.vs_atp.mode),
                              int'(resolve_key.vs_atp.id), int'(resolve_key.g_atp.id[VMID_W-1:0]));
      if (l2_req_valid && l2_req_ready)
        tb_arrays_lookup(unit, cycle, int'(l2_req.slot), longint'(l2_req.vpn));
    end
    cycle <= cycle + 1;
  end
endmodule

bind dkt_l1_slice tb_arrays_slice_monitor u_tb_arrays_slice (
  .clk          (clk_i),
  .rst_n        (rst_ni),
  .resolve_valid(resolve_valid_o),
  .resolve_ready(resolve_ready_i),
  .resolve_key  (resolve_key_o),
  .resolve_done (resolve_done_i),
  .resolve_bind (resolve_bind_i),
  .l2_req_valid (l2_req_valid_o),
  .l2_req_ready (l2_req_ready_i),
  .l2_req       (l2_req_o)
);
