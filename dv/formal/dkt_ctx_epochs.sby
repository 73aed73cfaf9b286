[tasks]
entries2
entries3

[options]
mode prove

[engines]
abc pdr

[script]
entries2: read_slang -D SYNTHESIS -D FORMAL -G ENTRIES=2 -G EPOCH_BITS=3 --top dkt_ctx_epochs_formal dkt_pkg.sv dkt_prefix_or.sv dkt_any_match.sv dkt_ctx_epochs.sv dkt_ctx_epochs_formal.sv
entries3: read_slang -D SYNTHESIS -D FORMAL -G ENTRIES=3 -G EPOCH_BITS=4 --top dkt_ctx_epochs_formal dkt_pkg.sv dkt_prefix_or.sv dkt_any_match.sv dkt_ctx_epochs.sv dkt_ctx_epochs_formal.sv
prep -top dkt_ctx_epochs_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_pkg.sv ../../rtl/dkt_pkg.sv
dkt_prefix_or.sv ../../rtl/lib/dkt_prefix_or.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_ctx_epochs.sv ../../rtl/ctx/dkt_ctx_epochs.sv
dkt_formal_start.svh
dkt_ctx_epochs_formal.sv
