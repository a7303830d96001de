# Setup paths at the slow corner after synthesis, before placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_n]

report_wns
report_tns
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 0
