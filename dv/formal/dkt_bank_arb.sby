[tasks]
limit8

[options]
mode prove

[engines]
abc pdr

[script]
limit8: read_slang -D SYNTHESIS -D FORMAL -G AGE_LIMIT=8 --top dkt_bank_arb_formal dkt_bank_arb.sv dkt_bank_arb_formal.sv
prep -top dkt_bank_arb_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_bank_arb.sv ../../rtl/lib/dkt_bank_arb.sv
dkt_formal_start.svh
dkt_bank_arb_formal.sv
