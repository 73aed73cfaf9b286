`verilator_config

// only rtl/ is measured, so the testbench carries no counters
coverage_off -file "dv/*"
