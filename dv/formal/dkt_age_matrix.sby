[tasks]
width4
width3

[options]
mode prove

[engines]
abc pdr

[script]
width4: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=4 --top dkt_age_matrix_formal dkt_all_done.sv dkt_any_match.sv dkt_age_matrix.sv dkt_age_matrix_formal.sv
width3: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=3 --top dkt_age_matrix_formal dkt_all_done.sv dkt_any_match.sv dkt_age_matrix.sv dkt_age_matrix_formal.sv
prep -top dkt_age_matrix_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_all_done.sv ../../rtl/lib/dkt_all_done.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_age_matrix.sv ../../rtl/lib/dkt_age_matrix.sv
dkt_formal_start.svh
dkt_age_matrix_formal.sv
