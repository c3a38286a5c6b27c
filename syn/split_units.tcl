# Splits the flow's elaborated design (the canonical RTLIL that synthesis of
# ogv_top reads, hierarchy kept) into one Verilog file per unit, for the
# unit-by-unit synthesis (syn/run_units.sh, whose netlists the gate-level
# test simulates and syn/run_pnr.sh lays out), run by yosys -c. Every module
# instantiated directly in ogv_top other than the reset synchronizers is a
# unit. A unit instantiated more than once with different parameters (the
# FMA pipes, PIPE 0 and 1) elaborates into different modules: each is
# written, the first under the unit's module name, the others as <name>_1,
# <name>_2, ... in instance order. Each file holds the
# unit, as elaborated in the configuration, renamed, and everything below it;
# interface ports become flat ports named <interface>.<signal>.
# Instance names that Verilog would have to escape are rewritten with
# underscores, and the bit-wise multiplexers that Verilog has no operator for
# are mapped to logic (bwmuxmap), so that the flow's front end reads the file.
# glue.v holds ogv_top itself with every unit as a black box (its port list
# only): the glue logic and the reset synchronizers, synthesized on their own
# and linked with the units' netlists for the timing and the gate-level test
# of the whole design.
# Environment: OGV_RTLIL (input), OGV_UNITS_DIR (output folder). Writes
# <module>.v per unit module, glue.v and modules.txt (one line per module:
# name, unit, cells of its top module before synthesis, instance names in
# ogv_top).
yosys -import

set rtlil $::env(OGV_RTLIL)
set out_dir $::env(OGV_UNITS_DIR)
file mkdir $out_dir
read_rtlil $rtlil
hierarchy -top ogv_top
design -save elab

# module of each unit instance in ogv_top (the cell type), in instance order
set types {}
set insts {}
foreach line [split [tee -q -s result.string dump ogv_top/t:ogv_*] "\n"] {
  if {![regexp {^\s*cell\s+\\?(\S+)\s+\\?(\S+)} $line -> type inst]} {
    continue
  }
  set base [lindex [split $type "\$"] 0]
  if {$base eq "ogv_rst_sync"} {
    continue
  }
  dict lappend insts $type $inst
  if {![dict exists $types $type]} {
    dict set types $type $base
  }
}
if {[dict size $types] == 0} {
  error "split_units: no unit instance found in ogv_top"
}

# name of each module: the unit's name, then <name>_<k> for further variants
set names {}
set count {}
dict for {type base} $types {
  if {[dict exists $count $base]} {
    set k [dict get $count $base]
    dict set names $type "${base}_$k"
    dict set count $base [expr {$k + 1}]
  } else {
    dict set names $type $base
    dict set count $base 1
  }
}

set mod_fh [open $out_dir/modules.txt w]
dict for {type base} $types {
  set name [dict get $names $type]
  design -load elab
  hierarchy -top $type
  yosys rename -top $name
  yosys rename -unescape c:*
  bwmuxmap
  opt_clean -purge
  regexp {(\d+)} [tee -q -s result.string select -count $name/c:*] -> ncells
  write_verilog -noattr $out_dir/$name.v
  puts $mod_fh "$name $base $ncells [join [dict get $insts $type] { }]"
}
close $mod_fh

# the glue: ogv_top with the unit modules renamed and turned into black boxes
design -load elab
set boxes {}
dict for {type base} $types {
  set name [dict get $names $type]
  yosys rename $type $name
  yosys chtype -map $type $name ogv_top/t:$type
  lappend boxes $name
}
blackbox {*}$boxes
hierarchy -top ogv_top
yosys rename -unescape ogv_top/c:*
bwmuxmap
opt_clean -purge
write_verilog -noattr $out_dir/glue_logic.v
# the black boxes of the units only (not the Liberty cells the flow read)
select {*}[lmap b $boxes {string cat = $b}]
write_verilog -noattr -blackboxes -selected $out_dir/glue_boxes.v
select -clear
set fh [open $out_dir/glue.v w]
foreach part {glue_logic glue_boxes} {
  set in [open $out_dir/$part.v r]
  puts $fh [read $in]
  close $in
  file delete $out_dir/$part.v
}
close $fh
