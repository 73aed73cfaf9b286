[tasks]
depth2
depth4

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
depth2: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=2 -I . --top dkt_sdn_track_formal dkt_pkg.sv dkt_all_done.sv dkt_sdn_track.sv dkt_sdn_track_formal.sv
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -I . --top dkt_sdn_track_formal dkt_pkg.sv dkt_all_done.sv dkt_sdn_track.sv dkt_sdn_track_formal.sv
prep -top dkt_sdn_track_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_pkg.sv ../../rtl/dkt_pkg.sv
dkt_all_done.sv ../../rtl/lib/dkt_all_done.sv
dkt_sdn_track.sv ../../rtl/sdn/dkt_sdn_track.sv
dkt_formal_start.svh
dkt_sdn_track_formal.sv
