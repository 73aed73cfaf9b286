rtl/lib/dkt_prefix_or.sv
rtl/lib/dkt_find_first.sv
rtl/lib/dkt_all_done.sv
rtl/lib/dkt_any_match.sv
rtl/lib/dkt_rr_arb.sv
rtl/lib/dkt_age_matrix.sv
rtl/lib/dkt_bank_arb.sv
rtl/lib/dkt_fifo.sv
rtl/lib/dkt_id_tracker.sv
rtl/lib/dkt_ram_sp_model.sv
rtl/lib/dkt_ram_sp.sv
