# Sign-off figures of a finished layout (OpenROAD, run by syn/run_pnr.sh in
# the flow's environment): routing completeness, clock periods, ports without
# an I/O delay, and worst setup and hold slack and total negative slack at
# each corner of CORNERS (ps), with the parasitics extracted by the flow's
# final step. Prints one "ogv_pnr <figure> <value>" line per figure;
# run_pnr.sh judges them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

puts "ogv_pnr routed [expr {[design_is_routed] ? 1 : 0}]"
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "ogv_pnr parasitics spef"
} else {
  puts "ogv_pnr parasitics none"
}
set_propagated_clock [all_clocks]

foreach clk_name {clk pclk} {
  set clk [get_clocks -quiet $clk_name]
  if {[llength $clk] == 1} {
    puts "ogv_pnr period_$clk_name [get_property $clk period]"
  } else {
    puts "ogv_pnr period_$clk_name none"
  }
}

# check_setup lists each port without a delay on an indented line under a
# warning; a warning without a list counts as one port
set delay_rpt $::env(REPORTS_DIR)/ogv_port_delays.rpt
check_setup -no_input_delay -no_output_delay -verbose > $delay_rpt
set fh [open $delay_rpt r]
set ports 0
set warnings 0
foreach line [split [read $fh] "\n"] {
  if {[regexp {^\s+\S} $line]} {
    incr ports
  } elseif {[string trim $line] ne ""} {
    incr warnings
  }
}
close $fh
if {$ports == 0 && $warnings > 0} {
  set ports 1
}
puts "ogv_pnr ports_without_delay $ports"

foreach corner $::env(CORNERS) {
  set ws_max [sta::worst_slack -scene $corner -max]
  set tns_max [sta::total_negative_slack -scene $corner -max]
  set ws_min [sta::worst_slack -scene $corner -min]
  set tns_min [sta::total_negative_slack -scene $corner -min]
  puts "ogv_pnr setup_ws_$corner [format %.1f $ws_max]"
  puts "ogv_pnr setup_tns_$corner [format %.1f $tns_max]"
  puts "ogv_pnr hold_ws_$corner [format %.1f $ws_min]"
  puts "ogv_pnr hold_tns_$corner [format %.1f $tns_min]"
}
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -digits 1
