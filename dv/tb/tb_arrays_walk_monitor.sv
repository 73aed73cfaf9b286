// walker starts, page-table reads, walk-cache lookups and the fills that leave dkt_walk
module tb_arrays_walk_monitor
  import dkt_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        start_valid,
  input logic        start_ready,
  input walk_start_t start,
  input ctx_key_t    ctx_read_key,
  input ctx_state_t  ctx_state,
  input logic        ar_valid,
  input logic        ar_ready,
  input axi_ar_t     ar,
  input logic        vswc_req_valid,
  input logic        vswc_req_ready,
  input vswc_req_t   vswc_req,
  input logic        gtlb_req_valid,
  input logic        gtlb_req_ready,
  input gtlb_req_t   gtlb_req,
  input logic        vswc_fill_valid,
  input logic        vswc_fill_ready,
  input vswc_fill_t  vswc_fill,
  input logic        gtlb_fill_valid,
  input logic        gtlb_fill_ready,
  input gtlb_fill_t  gtlb_fill,
  input logic        gwc_fill_valid,
  input logic        gwc_fill_ready,
  input gwc_fill_t   gwc_fill,
  input logic        l2_fill_valid,
  input logic        l2_fill_ready,
  input l2_fill_t    l2_fill
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_walk_start(
    input int unit,
    input longint cycle,
    input int walker,
    input int virt,
    input int vs_mode,
    input int asid,
    input int vmid
  );
  import "DPI-C" function void tb_arrays_walk_read(
    input int unit,
    input longint cycle,
    input int walker
  );
  import "DPI-C" function void tb_arrays_wc_fill(
    input int unit,
    input longint cycle,
    input longint stamp,
    input int kind,
    input longint page,
    input int size,
    input int live
  );
  import "DPI-C" function void tb_arrays_l2_accept(
    input int unit,
    input longint cycle,
    input longint vpn,
    input int vmid_idx,
    input int ctx_idx,
    input int vs_epoch,
    input int ctx_epoch
  );

  // entry kinds as the checker numbers them
  localparam int KIND_VSWC = 3;
  localparam int KIND_GTLB = 4;
  localparam int KIND_GWC = 5;

  int unit;
  longint cycle;
  logic vswc_live;
  logic gtlb_live;
  logic gwc_live;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    cycle = 0;
  end

  assign vswc_live = vswc_fill.epoch.vs_epoch == ctx_state.vs_epoch[vswc_fill.vmid_idx]
                  && vswc_fill.epoch.ctx_epoch == ctx_state.ctx_epoch[vswc_fill.ctx_idx];
  assign gtlb_live = gtlb_fill.g_epoch == ctx_state.g_epoch[gtlb_fill.vmid_idx];
  assign gwc_live = gwc_fill.g_epoch == ctx_state.g_epoch[gwc_fill.vmid_idx];

  always @(posedge clk) begin
    if (rst_n) begin
      if (start_valid && start_ready)
        tb_arrays_walk_start(unit, cycle, int'(start.walker), int'(ctx_read_key.virt),
                             int'(ctx_read_key.vs_atp.mode), int'(ctx_read_key.vs_atp.id),
                             int'(ctx_read_key.g_atp.id[VMID_W-1:0]));
      if (ar_valid && ar_ready) tb_arrays_walk_read(unit, cycle, int'(ar.id));
      if (vswc_req_valid && vswc_req_ready) tb_arrays_walk_read(unit, cycle, int'(vswc_req.walker));
      if (gtlb_req_valid && gtlb_req_ready) tb_arrays_walk_read(unit, cycle, int'(gtlb_req.walker));
      if (vswc_fill_valid && vswc_fill_ready)
        tb_arrays_wc_fill(unit, cycle, longint'($time), KIND_VSWC, longint'(vswc_fill.vpn),
                          int'(SIZE_4K), int'(vswc_live));
      if (gtlb_fill_valid && gtlb_fill_ready)
        tb_arrays_wc_fill(unit, cycle, longint'($time), KIND_GTLB, longint'(gtlb_fill.gppn),
                          int'(gtlb_fill.size), int'(gtlb_live));
      if (gwc_fill_valid && gwc_fill_ready)
        tb_arrays_wc_fill(unit, cycle, longint'($time), KIND_GWC, longint'(gwc_fill.gppn),
                          int'(SIZE_4K), int'(gwc_live));
      if (l2_fill_valid && l2_fill_ready)
        tb_arrays_l2_accept(unit, cycle, longint'(l2_fill.vpn), int'(l2_fill.vmid_idx),
                            int'(l2_fill.ctx_idx), int'(l2_fill.epoch.vs_epoch),
                            int'(l2_fill.epoch.ctx_epoch));
    end
    cycle <= cycle + 1;
  end
endmodule

bind dkt_walk tb_arrays_walk_monitor u_tb_arrays_walk (
  .clk            (clk_i),
  .rst_n          (rst_ni),
  .start_valid    (start_valid_i),
  .start_ready    (start_ready_o),
  .start          (start_i),
  .ctx_read_key   (ctx_read_key_i),
  .ctx_state      (ctx_state_i),
  .ar_valid       (ar_valid_o),
  .ar_ready       (ar_ready_i),
  .ar             (ar_o),
  .vswc_req_valid (vswc_req_valid_o),
  .vswc_req_ready (vswc_req_ready_i),
  .vswc_req       (vswc_req_o),
  .gtlb_req_valid (gtlb_req_valid_o),
  .gtlb_req_ready (gtlb_req_ready_i),
  .gtlb_req       (gtlb_req_o),
  .vswc_fill_valid(vswc_fill_valid_o),
  .vswc_fill_ready(vswc_fill_ready_i),
  .vswc_fill      (vswc_fill_o),
  .gtlb_fill_valid(gtlb_fill_valid_o),
  .gtlb_fill_ready(gtlb_fill_ready_i),
  .gtlb_fill      (gtlb_fill_o),
  .gwc_fill_valid (gwc_fill_valid_o),
  .gwc_fill_ready (gwc_fill_ready_i),
  .gwc_fill       (gwc_fill_o),
  .l2_fill_valid  (l2_fill_valid_o),
  .l2_fill_ready  (l2_fill_ready_i),
  .l2_fill        (l2_fill_o)
);
