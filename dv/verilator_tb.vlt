`verilator_config

// Testbench reset nets drive asynchronous resets in the design and are also
// sampled by the assertions there.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*"
