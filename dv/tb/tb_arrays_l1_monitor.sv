// refills written into one slice's array
module tb_arrays_l1_monitor
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    fill_valid,
  input logic                    fill_virt,
  input logic      [  VPN_W-1:0] fill_vpn,
  input tlb_data_t               fill_data,
  input ctx_bind_t [NUM_CUR-1:0] cur_bind
);
  import "DPI-C" function int tb_arrays_unit(input string path);
  import "DPI-C" function void tb_arrays_l1_fill(
    input int unit,
    input longint cycle,
    input longint stamp,
    input int ctx_idx,
    input longint vpn,
    input int size,
    input int vs_size,
    input int global_map
  );

  int unit;
  longint cycle;

  initial begin
    unit  = tb_arrays_unit($sformatf("%m"));
    cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n && fill_valid)
      tb_arrays_l1_fill(unit, cycle, longint'($time), int'(cur_bind[fill_virt].ctx_idx),
                        longint'(fill_vpn), int'(fill_data.size), int'(fill_data.vs_size),
                        int'(fill_data.global_map));
    cycle <= cycle + 1;
  end
endmodule

bind dkt_l1_array tb_arrays_l1_monitor u_tb_arrays_l1 (
  .clk       (clk_i),
  .rst_n     (rst_ni),
  .fill_valid(fill_valid_i),
  .fill_virt (fill_virt_i),
  .fill_vpn  (fill_vpn_i),
  .fill_data (fill_data_i),
  .cur_bind  (cur_bind_i)
);
