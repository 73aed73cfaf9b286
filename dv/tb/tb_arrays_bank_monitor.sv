// fills that an L2 bank or the 1G array takes without a doom mark
module tb_arrays_bank_monitor
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
#(
  parameter bit HUGE = 1'b0
) (
  input logic        clk,
  input logic        rst_n,
  input logic        fill_valid,
  input l2_fill_op_t fill,
  input vs_epochs_t  vs_epoch,
  input ctx_epochs_t ctx_epoch
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_l2_write(
    input int unit,
    input longint cycle,
    input longint stamp,
    input int huge_array,
    input longint vpn,
    input int vmid_idx,
    input int ctx_idx,
    input int vs_epoch,
    input int ctx_epoch,
    input int size,
    input int vs_size,
    input int global_map,
    input int live
  );

  int unit;
  longint cycle;
  logic live;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    cycle = 0;
  end

  assign live = fill.fill.epoch.vs_epoch == vs_epoch[fill.fill.vmid_idx]
             && fill.fill.epoch.ctx_epoch == ctx_epoch[fill.fill.ctx_idx];

  always @(posedge clk) begin
    if (rst_n && fill_valid && !fill.doomed)
      tb_arrays_l2_write(unit, cycle, longint'($time), int'(HUGE), longint'(fill.fill.vpn),
                         int'(fill.fill.vmid_idx), int'(fill.fill.ctx_idx),
                         int'(fill.fill.epoch.vs_epoch), int'(fill.fill.epoch.ctx_epoch),
                         int'(fill.fill.data.size), int'(fill.fill.data.vs_size),
                         int'(fill.fill.data.global_map), int'(live));
    cycle <= cycle + 1;
  end
endmodule

bind dkt_l2_bank tb_arrays_bank_monitor #(
  .HUGE(1'b0)
) u_tb_arrays_bank (
  .clk       (clk_i),
  .rst_n     (rst_ni),
  .fill_valid(fill_valid_i),
  .fill      (fill_i),
  .vs_epoch  (vs_epoch_i),
  .ctx_epoch (ctx_epoch_i)
);

bind dkt_l2_huge tb_arrays_bank_monitor #(
  .HUGE(1'b1)
) u_tb_arrays_huge (
  .clk       (clk_i),
  .rst_n     (rst_ni),
  .fill_valid(fill_valid_i),
  .fill      (fill_i),
  .vs_epoch  (vs_epoch_i),
  .ctx_epoch (ctx_epoch_i)
);
