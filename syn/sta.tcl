# slow-corner timing of the synthesized netlist before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement rst_ni reaches every flop unbuffered, so only data pins are timed here.
# The reset tree is timed after placement, when it has been buffered.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_ni]

set reports $::env(REPORTS_DIR)
report_worst_slack -max -digits 1 > $reports/sta_worst.txt
report_tns -digits 1 >> $reports/sta_worst.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end \
  -digits 1 > $reports/sta_endpoints.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $reports/sta_paths.txt

# the worst endpoint of every unit, from the 20,000 worst endpoints of the block
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 -format end \
  -digits 1 > $reports/sta_units.txt

set macros [open $reports/sta_macros.txt w]
foreach cell [get_cells -hierarchical -filter "ref_name =~ fakeram*"] {
  puts $macros "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macros
