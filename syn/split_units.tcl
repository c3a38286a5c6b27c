# Splits the flow's elaborated design (the canonical RTLIL that synthesis of
# ogv_top reads, hierarchy kept) into one Verilog file per unit, for a layout
# unit by unit (yosys -c, run by syn/run_pnr.sh). Every module instantiated
# directly in ogv_top other than the reset synchronizers is a unit; a unit
# instantiated more than once is written once. Each file holds the unit, as
# elaborated in the configuration, renamed to its module name, and everything
# below it; interface ports become flat ports named <interface>.<signal>.
# Instance names that Verilog would have to escape are rewritten with
# underscores, and the bit-wise multiplexers that Verilog has no operator for
# are mapped to logic (bwmuxmap), so that the flow's front end reads the file.
# Environment: OGV_RTLIL (input), OGV_UNITS_DIR (output folder). Writes
# <unit>.v per unit and units.txt (unit name and the number of cells of its
# top module before synthesis).
yosys -import

set rtlil $::env(OGV_RTLIL)
set out_dir $::env(OGV_UNITS_DIR)
file mkdir $out_dir
read_rtlil $rtlil
hierarchy -top ogv_top
design -save elab

# module of each unit instance in ogv_top (the cell type), in instance order
set units {}
foreach line [split [tee -q -s result.string dump ogv_top/t:ogv_*] "\n"] {
  if {![regexp {^\s*cell\s+\\?(\S+)\s+\S+} $line -> type]} {
    continue
  }
  set base [lindex [split $type "\$"] 0]
  if {$base eq "ogv_rst_sync" || [dict exists $units $base]} {
    continue
  }
  dict set units $base $type
}
if {[dict size $units] == 0} {
  error "split_units: no unit instance found in ogv_top"
}

set list_fh [open $out_dir/units.txt w]
dict for {base type} $units {
  design -load elab
  hierarchy -top $type
  yosys rename -top $base
  yosys rename -unescape c:*
  bwmuxmap
  opt_clean -purge
  regexp {(\d+)} [tee -q -s result.string select -count $base/c:*] -> ncells
  write_verilog -noattr $out_dir/$base.v
  puts $list_fh "$base $ncells"
}
close $list_fh
