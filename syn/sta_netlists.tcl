# Post-synthesis static timing of one or more netlists linked under one top
# (OpenSTA, run by syn/run_units.sh): the glue's netlist of ogv_top with every
# unit's netlist, or a unit's netlist alone, at the flow's corners (slow WC,
# fast BC) with the SDC. No wires (no placement): cell delays with the pins'
# loads only, ideal clocks, as the flow's own post-synthesis timing.
# Environment: OGV_STA_LIBS_WC, OGV_STA_LIBS_BC (Liberty files per corner),
# OGV_STA_NETLISTS (Verilog netlists), OGV_STA_TOP (top module), OGV_STA_SDC,
# OGV_STA_REPORT (file for the path reports).
# Prints "ogv_sta <figure> <value>" lines: the number of leaf instances
# without a Liberty cell (unlinked); in ps, worst setup slack, total
# negative setup slack and worst hold slack, overall and per corner; then
# for the worst setup endpoints one "ogv_sta path" line each with slack,
# startpoint, endpoint and the unit instances the path passes through; the
# number of paths between the clock domains with and without a bound.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(OGV_STA_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(OGV_STA_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(OGV_STA_TOP)
read_sdc $::env(OGV_STA_SDC)
puts "ogv_sta instances [llength [get_cells -hierarchical *]]"
# leaf instances without a Liberty cell (the first 20 by name, then the
# count; syn/run_units.sh fails on a count above 0)
source [file join [file dirname [info script]] sta_unlinked.tcl]
puts "ogv_sta unlinked [ogv_unlinked {ogv_sta unlinked_instance %s %s}]"

proc ogv_fmt {value} {
  return [format %.1f $value]
}
# per corner (sta::worst_slack and sta::total_negative_slack answer in ps),
# then the worst of both corners
set ws_max {}
set tns_max {}
set ws_min {}
foreach corner {WC BC} {
  set v [sta::worst_slack -scene $corner -max]
  set t [sta::total_negative_slack -scene $corner -max]
  set h [sta::worst_slack -scene $corner -min]
  puts "ogv_sta setup_ws_$corner [ogv_fmt $v]"
  puts "ogv_sta setup_tns_$corner [ogv_fmt $t]"
  puts "ogv_sta hold_ws_$corner [ogv_fmt $h]"
  lappend ws_max $v
  lappend tns_max $t
  lappend ws_min $h
}
puts "ogv_sta setup_ws [ogv_fmt [tcl::mathfunc::min {*}$ws_max]]"
puts "ogv_sta setup_tns [ogv_fmt [tcl::mathfunc::min {*}$tns_max]]"
puts "ogv_sta hold_ws [ogv_fmt [tcl::mathfunc::min {*}$ws_min]]"

# the units a path passes through: the first level of each pin's hierarchical
# name (instance path, then the pin) is the unit instance; "top" for a pin of
# the glue or a port; in path order, repeats merged
# the pins of a path from its start, without the ideal clock network in
# front of the launching register (the clock port)
proc ogv_path_pins {path} {
  set pins [lreverse [$path pins]]
  while {[llength $pins] > 1 && [[lindex $pins 0] is_top_level_port]
      && [lsearch -exact {clk pclk} [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}
proc ogv_path_units {path} {
  set units {}
  foreach pin [ogv_path_pins $path] {
    set name [get_full_name $pin]
    set parts [split $name /]
    set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [join $units ">"]
}
set ends [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack]
foreach path_end $ends {
  set path [$path_end path]
  set pins [ogv_path_pins $path]
  puts "ogv_sta path [sta::format_time [$path slack] 1] [get_full_name [lindex $pins 0]]\
    [get_full_name [lindex $pins end]] [ogv_path_units $path]"
}

# paths between the clock domains: every one must be bounded by the SDC's
# crossing bounds (a path-delay exception); one that is not crosses outside
# the synchronizer cells
set cdc_bounded 0
set cdc_unbounded 0
if {[llength [get_clocks -quiet pclk]] > 0} {
  foreach {launch capture} {clk pclk pclk clk} {
    foreach path_end [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
        -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
      if {[$path_end is_path_delay]} {
        incr cdc_bounded
      } else {
        incr cdc_unbounded
        puts "ogv_sta cdc_unbounded_path [get_full_name [$path_end pin]]"
      }
    }
  }
}
puts "ogv_sta cdc_bounded $cdc_bounded"
puts "ogv_sta cdc_unbounded $cdc_unbounded"

set rpt [open $::env(OGV_STA_REPORT) w]
close $rpt
report_checks -path_delay max -group_path_count 20 -format end >> $::env(OGV_STA_REPORT)
report_checks -path_delay min -group_path_count 10 -format end >> $::env(OGV_STA_REPORT)
report_checks -path_delay max -group_path_count 3 -digits 1 -fields {fanout cap} \
  >> $::env(OGV_STA_REPORT)
report_checks -path_delay min -digits 1 >> $::env(OGV_STA_REPORT)
if {[llength [get_clocks -quiet pclk]] > 0} {
  report_checks -from [get_clocks pclk] -to [get_clocks clk] -group_path_count 5 -format end \
    >> $::env(OGV_STA_REPORT)
  report_checks -from [get_clocks clk] -to [get_clocks pclk] -group_path_count 5 -format end \
    >> $::env(OGV_STA_REPORT)
}
puts "ogv_sta done 1"
