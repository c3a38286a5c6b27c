# Timing constraints of ogv_top for the ASAP7 reference flow (units: ps).
# Core clock 400 MHz, register clock 100 MHz. The flow reads the first
# "set clk_period" line as the synthesis clock period.
set clk_period  2500
set pclk_period 10000

# ogv_top has both clock ports; a unit laid out on its own may have only clk.
# A unit laid out on its own also takes the gated clocks of its clock-gating
# regions as ports (clk_ld_i and clk_st_i of the load-store unit, clk_hb_i of
# the commit unit): they are clk, with the unit's clock gate outside it (in
# ogv_top the gates' outputs are internal nets and the clock reaches the
# region's registers through the integrated clock-gate cells).
create_clock -name clk -period $clk_period \
  [get_ports -quiet {clk clk_ld_i clk_st_i clk_hb_i}]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  # The two clocks are unrelated. Every crossing goes through the common
  # synchronizer cells: two-flop level and pulse synchronizers, and the
  # request/acknowledge handshake, whose source word is held stable from the
  # request until the acknowledge returns. The clocks are declared
  # asynchronous, and that is the only declaration about the crossings; it
  # keeps -allow_paths because OpenSTA lets an asynchronous clock group
  # override every path-delay exception between its clocks, which would leave
  # the bounds below unchecked. With it, a path between the domains is timed
  # by its bound, or, if it had none, at the clocks' edge relation (one
  # 2.5 ns period), never left untimed.
  set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] \
    -group [get_clocks pclk]

  # Bounds on the crossings, datapath only (OpenSTA's set_max_delay has no
  # -datapath_only: -ignore_clock_latency bounds the delay from the launching
  # register to the capturing one without the clocks' latencies, and the hold
  # check between unrelated clocks is dropped, as -datapath_only does).
  # Bound: one period of the faster clock. The handshake's destination takes
  # the word two destination cycles after the first synchronizer flop sampled
  # the request, and the request itself is bounded the same way, so the word
  # has settled a cycle before it is taken; the synchronizer inputs are
  # bounded so that a request or acknowledge does not lose a cycle in the
  # wires.
  # Cells by their names in the netlist (flat, per unit or hierarchical):
  # the handshake's source word registers (src_data_q of ogv_sync_handshake;
  # their destination registers take other names, so they are reached as
  # the paths into the other clock) and the first flop of every synchronizer
  # (sync_q[0] of ogv_sync_bit and of the reset synchronizer, whose input is
  # a port of its own domain and so has no path from the other clock). A
  # block without these cells gets no bound.
  set cdc_bound [expr {min($clk_period, $pclk_period)}]
  set cdc_src [get_cells -hierarchical -quiet {*src_data_q*}]
  set cdc_sync [get_cells -hierarchical -quiet {*sync_q[0]*}]
  # registers of the pclk domain; every other register is on clk
  set pclk_names {}
  foreach reg [all_registers -clock pclk -cells] {
    dict set pclk_names [get_full_name $reg] 1
  }
  foreach {launch capture} {clk pclk pclk clk} {
    set src {}
    foreach cell $cdc_src {
      if {[dict exists $pclk_names [get_full_name $cell]] == ($launch eq "pclk")} {
        lappend src $cell
      }
    }
    set dst {}
    foreach cell $cdc_sync {
      if {[dict exists $pclk_names [get_full_name $cell]] == ($capture eq "pclk")} {
        lappend dst $cell
      }
    }
    if {[llength $src] > 0} {
      set_max_delay $cdc_bound -ignore_clock_latency -from $src -to [get_clocks $capture]
      set_false_path -hold -from $src -to [get_clocks $capture]
    }
    if {[llength $dst] > 0} {
      set_max_delay $cdc_bound -ignore_clock_latency -from [get_clocks $launch] -to $dst
      set_false_path -hold -from [get_clocks $launch] -to $dst
    }
  }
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
