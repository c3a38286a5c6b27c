# Combinational input-to-output paths of one unit's synthesized netlist
# (OpenSTA, run by syn/feedthrough.sh), at the slow corner (WC Liberty files).
# Every input port except the clocks gets an input delay of 0 and every
# output an output delay of 0 on a virtual clock; the unit's clocks are not
# defined, so no path starts at a register or a macro and the only timed
# paths are those from an input through combinational cells to an output.
# For each input port (a bus as one port) OpenSTA finds the worst path to
# every output it reaches; the delay of a pair is the worst over its bits.
# Environment: OGV_STA_LIBS_WC, OGV_FT_NETLISTS (the unit's netlist; for the
# whole ogv_top, the glue's netlist and every unit's), OGV_FT_TOP.
# Prints "ogv_ft ports <inputs> <outputs>", one
# "ogv_ft path <input> <output> <delay ps>" line per pair of ports, for a
# netlist with hierarchy (the whole ogv_top) one "ogv_ft via <input> <output>
# <instance>><instance>..." line per pair with the unit instances of its
# worst path, and
# "ogv_ft output <output> <arrival ps|none> <flop|logic|->" per output port
# and "ogv_ft done <pairs>" at the end.
foreach lib $::env(OGV_STA_LIBS_WC) {
  read_liberty $lib
}
foreach netlist $::env(OGV_FT_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(OGV_FT_TOP)
# a leaf instance without a Liberty cell is a black box that the link made:
# the list would miss the paths through it
source [file join [file dirname [info script]] sta_unlinked.tcl]
set unlinked [ogv_unlinked "unlinked instance %s (%s)"]
if {$unlinked > 0} {
  error "feedthrough: $unlinked leaf instances without a Liberty cell (not linked)"
}

set clock_ports {clk pclk}
# a port's name without the bit range of a bus (an interface array's index,
# as in fma_beat[0].valid, stays)
proc ogv_ft_name {port} {
  return [regsub {\[[0-9]+:[0-9]+\]$} [$port bus_name] ""]
}
set cell [sta::Instance_cell [sta::top_instance]]
set inputs {}
set outputs {}
# port name of each output bit pin
set out_port {}
set iter [sta::Cell_port_iterator $cell]
while {[$iter has_next]} {
  set port [$iter next]
  set name [ogv_ft_name $port]
  set dir [sta::port_direction $port]
  if {$dir eq "input"} {
    if {[lsearch -exact $clock_ports $name] < 0} {
      lappend inputs $port
    }
  } elseif {$dir eq "output"} {
    lappend outputs $port
    if {[$port is_bus]} {
      foreach bit [sta::port_members $port] {
        dict set out_port [sta::Port_bus_name $bit] $name
      }
    } else {
      dict set out_port $name $name
    }
  } else {
    error "feedthrough: port $name has direction $dir"
  }
}
$iter finish
puts "ogv_ft ports [llength $inputs] [llength $outputs]"
if {[llength $inputs] == 0 || [llength $outputs] == 0} {
  error "feedthrough: no input or no output port found"
}

# the ports as get_ports finds them by name (a bus by its name)
proc ogv_ft_ports {port} {
  set found [get_ports -quiet [list [$port bus_name]]]
  if {[llength $found] == 0} {
    error "feedthrough: get_ports does not find port [$port bus_name]"
  }
  return $found
}
create_clock -name ogv_ft_vclk -period 100000
foreach port $inputs {
  set_input_delay 0 -clock ogv_ft_vclk [ogv_ft_ports $port]
}
foreach port $outputs {
  set_output_delay 0 -clock ogv_ft_vclk [ogv_ft_ports $port]
}

# the instances below the top that a path passes through (the first level of
# each pin's hierarchical name; "top" for the top's own cells and ports), in
# path order, repeats merged; empty for a flat netlist
proc ogv_ft_via {path} {
  set units {}
  set hier 0
  foreach pin [lreverse [$path pins]] {
    set parts [split [get_full_name $pin] /]
    if {[llength $parts] > 2} {
      set unit [lindex $parts 0]
      set hier 1
    } else {
      set unit top
    }
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [expr {$hier ? [join $units ">"] : ""}]
}
set pairs 0
set vias {}
foreach port $inputs {
  set in_name [ogv_ft_name $port]
  set ends [find_timing_paths -from [ogv_ft_ports $port] -to [all_outputs] \
    -path_delay max -group_path_count 1000000 -endpoint_path_count 1]
  set worst {}
  set worst_via {}
  foreach path_end $ends {
    set pin_name [get_full_name [$path_end pin]]
    if {![dict exists $out_port $pin_name]} {
      error "feedthrough: path end $pin_name is no output port"
    }
    set out_name [dict get $out_port $pin_name]
    set delay [sta::format_time [[$path_end path] arrival] 1]
    if {![dict exists $worst $out_name] || $delay > [dict get $worst $out_name]} {
      dict set worst $out_name $delay
      dict set worst_via $out_name [ogv_ft_via [$path_end path]]
    }
  }
  dict for {out_name delay} $worst {
    puts "ogv_ft path $in_name $out_name $delay"
    incr pairs
    set via [dict get $worst_via $out_name]
    if {$via ne ""} {
      lappend vias "ogv_ft via $in_name $out_name $via"
    }
  }
}
# the units of each pair's worst path (hierarchical netlists: the whole
# ogv_top)
foreach line $vias {
  puts $line
}

# Outputs: the latest arrival after the clock edge of paths launched by the
# unit's clocks (registers and macros), per output port; "flop" when the
# worst path of every bit goes from the launching register through buffers
# and inverters only (the library's flops with an inverted output get an
# inverter).
create_clock -name clk -period 2500 [get_ports clk]
set unit_clocks [get_clocks clk]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period 10000 [get_ports pclk]
  lappend unit_clocks {*}[get_clocks pclk]
}
proc ogv_ft_from_flop {path} {
  # pins from the endpoint back: port, buffer pins, register Q, register clock
  set pins [$path pins]
  set cells {}
  foreach pin $pins {
    set inst [$pin instance]
    if {![$pin is_top_level_port]} {
      dict set cells [get_full_name $inst] [get_property $inst ref_name]
    }
  }
  # the launching register, buffers and inverters only
  set logic 0
  dict for {inst ref} $cells {
    if {![regexp {^(BUF|HB|INV)} $ref]} {
      incr logic
    }
  }
  return [expr {$logic <= 1}]
}
foreach port $outputs {
  set name [ogv_ft_name $port]
  set ends [find_timing_paths -from $unit_clocks -to [ogv_ft_ports $port] \
    -path_delay max -group_path_count 1000000 -endpoint_path_count 1]
  set worst ""
  set flop 1
  foreach path_end $ends {
    if {[$path_end is_unconstrained] || [[$path_end path] arrival] eq ""} {
      continue
    }
    set path [$path_end path]
    set arrival [sta::format_time [$path arrival] 1]
    if {$worst eq "" || $arrival > $worst} {
      set worst $arrival
    }
    if {![ogv_ft_from_flop $path]} {
      set flop 0
    }
  }
  if {$worst eq ""} {
    puts "ogv_ft output $name none -"
  } else {
    puts "ogv_ft output $name $worst [expr {$flop ? "flop" : "logic"}]"
  }
}
puts "ogv_ft done $pairs"
