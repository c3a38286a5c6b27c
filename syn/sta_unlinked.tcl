# Leaf instances without a Liberty cell in the linked design: the black boxes
# that the link makes for a module or cell that no netlist and no Liberty file
# defines (a list of paths or a timing figure would miss what runs through
# them). ogv_unlinked FORMAT prints the first 20 with FORMAT (instance name,
# cell name) and returns their count. Sourced by syn/sta_netlists.tcl and
# syn/feedthrough.tcl.
proc ogv_unlinked {format} {
  set unlinked 0
  set iter [sta::leaf_instance_iterator]
  while {[$iter has_next]} {
    set inst [$iter next]
    if {[$inst liberty_cell] eq "NULL"} {
      incr unlinked
      if {$unlinked <= 20} {
        puts [format $format [get_full_name $inst] [get_property $inst ref_name]]
      }
    }
  }
  $iter finish
  return $unlinked
}
