rtl/l1/dkt_l1_pkg.sv
rtl/l1/dkt_l1_onehot_mux.sv
rtl/l1/dkt_l1_array.sv
rtl/l1/dkt_l1_context.sv
rtl/l1/dkt_l1_slots.sv
rtl/l1/dkt_l1_resp.sv
rtl/l1/dkt_l1_slice.sv
rtl/l1/dkt_l1.sv
