# Post-synthesis static timing of the flow's netlist at the flow's corners
# (slow corner WC and fast corner BC): worst and total negative setup slack,
# worst hold slack (ps), the number of paths between the clock domains
# without a crossing bound, and the worst setup paths.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc
puts "ogv_sta setup_ws [sta::format_time [sta::worst_slack_cmd max] 1]"
puts "ogv_sta setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts "ogv_sta hold_ws [sta::format_time [sta::worst_slack_cmd min] 1]"
# paths between the clock domains without the SDC's crossing bound (a
# path-delay exception): a crossing outside the synchronizer cells
set cdc_unbounded 0
if {[llength [get_clocks -quiet pclk]] > 0} {
  foreach {launch capture} {clk pclk pclk clk} {
    foreach path_end [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
        -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
      if {![$path_end is_path_delay]} {
        incr cdc_unbounded
      }
    }
  }
}
puts "ogv_sta cdc_unbounded $cdc_unbounded"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -digits 1
