# Post-synthesis static timing of the flow's netlist at the flow's corners
# (slow corner WC and fast corner BC): worst and total negative setup slack,
# worst hold slack (ps), and the worst setup paths.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc
puts "ogv_sta setup_ws [sta::format_time [sta::worst_slack_cmd max] 1]"
puts "ogv_sta setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts "ogv_sta hold_ws [sta::format_time [sta::worst_slack_cmd min] 1]"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -digits 1
