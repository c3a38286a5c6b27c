# Timing constraints of ogv_top for the ASAP7 reference flow (units: ps).
# Core clock 400 MHz, register clock 100 MHz. The flow reads the first
# "set clk_period" line as the synthesis clock period.
set clk_period  2500
set pclk_period 10000

# ogv_top has both clock ports; a unit laid out on its own may have only clk.
create_clock -name clk -period $clk_period [get_ports clk]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  # The two clocks are unrelated. Every crossing goes through the common
  # synchronizer cells (two-flop level and pulse synchronizers, and the
  # request/acknowledge handshake whose data is held stable while the
  # request crosses), so no path between the domains is timed.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# I/O delays: the SoC side (or, for a unit laid out on its own, the
# neighbouring units) is assumed to consume or produce 20% of a period outside
# the block on every port. The AXI4-Lite port and its reset (prst_ni) belong
# to pclk, every other port except the clocks to clk, so each input and output
# of the block has a delay.
set clk_io  [expr {0.2 * $clk_period}]
set pclk_io [expr {0.2 * $pclk_period}]

# Ports of the register clock: s_axil_* of ogv_top, s_axil.* of the register
# block laid out on its own, and prst_ni.
proc ogv_pclk_port {name} {
  return [expr {[string match s_axil* $name] || $name eq "prst_ni"}]
}

foreach port [all_inputs -no_clocks] {
  if {[ogv_pclk_port [get_name $port]]} {
    set_input_delay $pclk_io -clock pclk $port
  } else {
    set_input_delay $clk_io -clock clk $port
  }
}
foreach port [all_outputs] {
  if {[ogv_pclk_port [get_name $port]]} {
    set_output_delay $pclk_io -clock pclk $port
  } else {
    set_output_delay $clk_io -clock clk $port
  }
}
