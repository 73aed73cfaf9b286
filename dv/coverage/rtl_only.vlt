`verilator_config

// Only rtl/ is measured, so the testbench carries no counters, which slowed every run.
coverage_off -file "dv/*"
