[gold]
read_slang -D SYNTHESIS -I gold/rtl/lib gold/rtl/lib/dkt_prefix_or.sv gold/rtl/lib/dkt_find_first.sv gold/rtl/lib/dkt_any_match.sv gold/rtl/lib/dkt_rr_arb.sv gold/rtl/dkt_pkg.sv gold/rtl/ctx/dkt_ctx_pkg.sv gold/rtl/ctx/dkt_ctx_resolve.sv --top dkt_ctx_resolve
prep -top dkt_ctx_resolve
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/rtl/lib gate/rtl/lib/dkt_prefix_or.sv gate/rtl/lib/dkt_find_first.sv gate/rtl/lib/dkt_any_match.sv gate/rtl/lib/dkt_rr_arb.sv gate/rtl/dkt_pkg.sv gate/rtl/ctx/dkt_ctx_pkg.sv gate/rtl/ctx/dkt_ctx_resolve.sv --top dkt_ctx_resolve
prep -top dkt_ctx_resolve
flatten
opt_clean

[strategy sat]
use sat
depth 2
