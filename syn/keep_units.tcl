# Every unit and every submodule of a unit stays its own module, so area and paths can be read
# per unit and ABC maps one submodule at a time instead of a whole flattened unit. Library
# primitives are flattened into their users so that their unused outputs are removed.
setattr -mod -set keep_hierarchy 1 dkt_*
setattr -mod -unset keep_hierarchy $::env(DESIGN_NAME) dkt_prefix_or* dkt_find_first* \
  dkt_all_done* dkt_any_match* dkt_rr_arb* dkt_age_matrix* dkt_bank_arb* dkt_fifo* dkt_ram_sp*
