`verilator_config

// The assertion macros sample rst_ni in disable iff, a clocked use that is
// reported at the reset port of the top module being linted. The logic reads
// rst_ni only as its asynchronous reset, and a lint with SYNTHESIS defined
// raises no SYNCASYNCNET without this waiver.
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_ni'*"

// The last macro tile of a wide RAM is padded past DATA_W, and its extra read
// bits have nowhere to go.
lint_off -rule UNUSEDSIGNAL -file "*/dkt_ram_sp.sv" -match "*'wide_rdata'*"

// The ASAP7 macro models are kept in one file, and their names are fixed by the PDK.
lint_off -rule DECLFILENAME -file "*/fakeram_models.sv"

// The package also carries the constants that only the testbench and the
// register header use, such as the response codes and the unused AXI encodings.
lint_off -rule UNUSEDPARAM -file "*dkt_pkg.sv"
