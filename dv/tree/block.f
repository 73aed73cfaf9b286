// dkt_top is verilated and compiled once from this list, as a library that the four instances
// of tb_tree share. A flat build of the tree holds a copy of the whole design for each instance.
//
// A monitor bound into a unit of dkt_top is listed here, below the RTL. It is built without
// the testbench, so it can reach the testbench only through DPI-C imports, whose C side is
// linked into the testbench. The RTL has no delays, and the block is built without --timing.
-f rtl/dkt_top.f
--output-split-cfuncs 3000
