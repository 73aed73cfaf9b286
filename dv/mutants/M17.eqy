[gold]
read_slang -D SYNTHESIS -I gold/rtl/lib gold/rtl/lib/dkt_prefix_or.sv gold/rtl/lib/dkt_find_first.sv gold/rtl/lib/dkt_any_match.sv gold/rtl/lib/dkt_rr_arb.sv gold/rtl/dkt_pkg.sv gold/rtl/pte/dkt_pte_pkg.sv gold/rtl/l1/dkt_l1_pkg.sv gold/rtl/l1/dkt_l1_onehot_mux.sv gold/rtl/l1/dkt_l1_slots.sv --top dkt_l1_slots
prep -top dkt_l1_slots
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/rtl/lib gate/rtl/lib/dkt_prefix_or.sv gate/rtl/lib/dkt_find_first.sv gate/rtl/lib/dkt_any_match.sv gate/rtl/lib/dkt_rr_arb.sv gate/rtl/dkt_pkg.sv gate/rtl/pte/dkt_pte_pkg.sv gate/rtl/l1/dkt_l1_pkg.sv gate/rtl/l1/dkt_l1_onehot_mux.sv gate/rtl/l1/dkt_l1_slots.sv --top dkt_l1_slots
prep -top dkt_l1_slots
flatten
opt_clean

# The two copies differ only in the reset value of from_walk_q, which is read through to_force
# and only in SLOT_RESULT, and every edge into SLOT_RESULT writes it. The slot state and the
# signals that decide both the state change and that write stay unmatched, so they are not cut
# apart and pdr can find the invariant that ties them.
[match *]
gold-nomatch from_walk_q*
gate-nomatch from_walk_q*
gold-nomatch to_force*
gate-nomatch to_force*
gold-nomatch state_q*
gate-nomatch state_q*
gold-nomatch state_d*
gate-nomatch state_d*
gold-nomatch result_write*
gate-nomatch result_write*
gold-nomatch result_from_walk*
gate-nomatch result_from_walk*
gold-nomatch kept*
gate-nomatch kept*
gold-nomatch follow_gets*
gate-nomatch follow_gets*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
