rtl/walk/dkt_walk_pkg.sv
rtl/walk/dkt_walk_issue.sv
rtl/walk/dkt_walk_step.sv
rtl/walk/dkt_walk_commit.sv
rtl/walk/dkt_walk_done.sv
rtl/walk/dkt_walk.sv
