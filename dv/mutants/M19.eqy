[gold]
read_slang -D SYNTHESIS -I gold/rtl/lib gold/rtl/lib/dkt_prefix_or.sv gold/rtl/lib/dkt_find_first.sv gold/rtl/lib/dkt_any_match.sv gold/rtl/lib/dkt_rr_arb.sv gold/rtl/dkt_pkg.sv gold/rtl/pte/dkt_pte_pkg.sv gold/rtl/walk/dkt_walk_pkg.sv gold/rtl/walk/dkt_walk_commit.sv gold/M19_wrap.sv --top dkt_walk_commit_seen
prep -top dkt_walk_commit_seen
flatten
expose -cut w:u_commit.log_q
delete -port w:u_commit.log_q.i
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/rtl/lib gate/rtl/lib/dkt_prefix_or.sv gate/rtl/lib/dkt_find_first.sv gate/rtl/lib/dkt_any_match.sv gate/rtl/lib/dkt_rr_arb.sv gate/rtl/dkt_pkg.sv gate/rtl/pte/dkt_pte_pkg.sv gate/rtl/walk/dkt_walk_pkg.sv gate/rtl/walk/dkt_walk_commit.sv gate/M19_wrap.sv --top dkt_walk_commit_seen
prep -top dkt_walk_commit_seen
flatten
expose -cut w:u_commit.log_q
delete -port w:u_commit.log_q.i
opt_clean

[match *]
gold-nomatch u_commit.key
gate-nomatch u_commit.key
gold-nomatch u_commit.walker_d
gate-nomatch u_commit.walker_d
gold-nomatch u_commit.load_*
gate-nomatch u_commit.load_*
gold-nomatch u_commit.split*
gate-nomatch u_commit.split*
gold-nomatch split*
gate-nomatch split*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
