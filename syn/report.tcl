# Setup paths at the slow corner after synthesis, before placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

source [file join [file dirname [info script]] ideal_reset.tcl]
chx_ideal_reset rst_n

report_wns
report_tns
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 0
