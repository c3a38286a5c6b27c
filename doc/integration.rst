Integration guide
=================

Deliverables
------------

- ``rtl/``: the RTL. ``rtl/ogv_top.f`` lists every source file of the design
  for simulation and elaboration (nested ``-f`` lists per unit, paths relative
  to the repository root); ``rtl/ogv_chk.f`` lists the bound assertion
  checkers. The macro simulation models (``rtl/common/macro_models``) are for
  simulation only; synthesis reads the macros' Liberty and LEF views.
- ``syn/``: the timing constraints (``constraints.sdc``) and the
  OpenROAD-flow-scripts settings (``config.mk``).
- ``sw/``: register header and a small driver.

Top level and configuration
---------------------------

Instantiate ``ogv_top`` with ``CONFIG = 0`` (edge inference) or ``CONFIG = 1``
(safety monitor). Every port is listed, grouped and commented in
``rtl/top/ogv_top.sv``. The AXI4 data width is ``64 x nlanes`` bits (256 or
64); IDs are 4 bits, addresses 32 bits; the AXI4-Lite port is 32-bit with a
12-bit address.

AXI4 manager channel dependencies
---------------------------------

The manager ``m_axi`` follows the dependency rules of the AMBA AXI protocol
specification (Dependencies between channel handshake signals): it waits
for neither AWREADY nor WREADY before it raises AWVALID or WVALID, nor for
ARREADY before it raises ARVALID. The W beats of a write
burst are offered from the first cycle its AW is presented (AWVALID high),
without waiting for the AW handshake, so a subordinate may wait for the
burst's write data before it raises AWREADY (AWREADY only while WVALID is
high or once it holds W beats of that burst), raise WREADY only after the
AW handshake, or accept all the W beats of a burst, WLAST included, before
its AW. No W beat of a burst is offered before that burst's AW is
presented, and W beats follow the order of the AW addresses (AXI4 has no
WID). RREADY and BREADY
are always high. The manager relies on the subordinate's own dependencies
only as the specification states them: B after both the AW handshake and
the WLAST handshake of its burst, R after the AR handshake.

Clocks and resets
-----------------

``clk`` is the core clock (400 MHz target), ``pclk`` the register clock
(100 MHz); the two may be unrelated. ``rst_ni`` and ``prst_ni`` are
active-low and may be asserted asynchronously; each is synchronized inside
(two flops) and used synchronously, so hold each for at least three cycles of
its clock with the clock running. After ``rst_ni`` deasserts the block clears
its register file (``NSLOT / 2`` cycles, 32 in both configurations) before it
issues the first command; commands are accepted and queued meanwhile.

The register block crosses between the domains through two
``ogv_sync_handshake`` cells (request to ``clk``, reply to ``pclk``; register
block chapter), each with a separate source and destination reset. Assert
``rst_ni`` and ``prst_ni`` together, or reset one domain only while no
register access is outstanding (from the AXI4-Lite request to its response)
and start none while that reset is asserted. Such a reset performs no access
again and returns no reply: the cell is a four-phase handshake whose sides
each leave their own reset in the acknowledged phase (common cells chapter,
Clock and reset crossings), and every register holds its reset value (a reset
of ``rst_ni``) or its last written value (``prst_ni``). An access may start at
once after the release (at 100 and 400 MHz, and whenever a ``pclk`` period is
at least three ``clk`` periods). An access outstanding during a reset of one
domain alone is performed at most once, and its AXI4-Lite response may never
return.

``test_en_i`` is the test-mode input of the clock gates: high, it holds
every ``ogv_clk_gate`` of the design open (the cells' scan or test enable),
so that every gated region is clocked by ``clk`` for scan shift and at-speed
test. Drive it from the SoC's test-mode controller; tie it low in
functional mode. It changes no function: the gated-cycle counters and the
quiesce handshake use the functional enables (clock gating chapter).

Clock gating and quiesce
------------------------

The datapath regions (each FMA pipe, the divide unit, the misc and convert
pipe, the LSU's load and store data paths, the history-buffer banks) run on
gated clocks built from ``clk`` by ``ogv_clk_gate`` cells (clock gating
chapter). Gating is on after reset; ``CG_CTRL.DIS`` turns it off.

Quiesce ports (``clk`` domain):

=================== ====== ===================================================
port                dir    function
=================== ====== ===================================================
``quiesce_req_i``   in     request: stop at the next command boundary, finish
                           every accepted command, gate every region; held
                           high until ``quiesce_ack_o`` rises, then as long as
                           the block is to stay quiesced
``quiesce_ack_o``   out    acknowledge (registered): high while quiesced; the
                           block accepts no command and starts no AXI
                           transaction, the register block answers
=================== ====== ===================================================

The handshake is four-phase: raise ``quiesce_req_i``, wait for
``quiesce_ack_o``, drop the request to resume, and wait for the acknowledge
to fall (the cycle after) before the next request. ``s_cmd_tready`` falls
only at a command boundary, so a frame already started must be completed by
the host for the drain to end; ``m_rsp`` must take every response. Tie
``quiesce_req_i`` low when the SoC does not use it.

Timing constraints
------------------

The gated clocks of the clock-gating regions need no constraint of their
own: each is ``clk`` through an ``ogv_clk_gate`` cell (ASAP7
``ICGx1_ASAP7_75t_R`` in synthesis), which the timing tools propagate the
clock through and the clock tree synthesis builds from; a unit laid out on
its own takes its regions' gated clocks as ports (``clk_ld_i``,
``clk_st_i``, ``clk_hb_i``), which the SDC defines as ``clk``.

``syn/constraints.sdc`` defines both clocks, declares them asynchronous (every
crossing is inside the register block through the common synchronizer cells)
and puts 20% of a period of input and output delay on every port of each
domain. Adjust the I/O budgets to the SoC.

The crossings are bounded, not cut: the source word registers of each
``ogv_sync_handshake`` and the first flop of every synchronizer get a
maximum delay of one ``clk`` period (2.5 ns) from the other domain, without
the clocks' latencies and without a hold check (the effect of
``set_max_delay -datapath_only``; OpenSTA spells it
``-ignore_clock_latency``), so that a handshake's word has settled before
its destination takes it. The SDC finds these cells by their instance names
(``src_data_q``, ``sync_q[0]``) in a flat, per-unit or hierarchical netlist
and skips the bounds where they are absent. The asynchronous clock groups
carry ``-allow_paths``: OpenSTA lets an asynchronous group override every
path-delay exception between its clocks, which would leave the bounds
unchecked. Any other path between the domains is therefore timed at the
clocks' edge relation; the timing of the whole design
(``syn/run_units.sh``) counts the crossing paths without a bound and fails
on one.

Timing budget
-------------

The timing budget of the top level (architecture chapter, Timing between
units): the glue in ``ogv_top`` itself and the performance counters
``ogv_perf``, the one unit without a chapter of its own. Measured by ``bash
syn/feedthrough.sh edge safety`` (``make feedthrough``) on the netlists of
the unit-by-unit synthesis (``syn/run_units.sh``): ASAP7 slow corner,
post-synthesis, no wires, RTL of commit 6ab273f.

``ogv_top``'s glue is the two reset synchronizers, the error-injection
decode into the register file's injection word (``inject`` to ``vrf_inj``),
the merge of the pipes' lane-compare reports (the lowest-numbered reporting
pipe's report), the lane-compare result select (``lc_res`` from the pipes'
summaries with their end pulses) and the idle term of the core status (``commit_idle`` and
not ``vrf_init_busy``): gates between units, no register of their own. Each
of these paths is one unit's output into another unit's input through a few
gates, so it adds to the budget of the unit output that feeds it.

The flush reaches every unit from a flop of its own: the commit unit
registers one copy of the flush pulse per destination unit
(``flush_rep_o``, commit chapter, Flush copies), and the glue gives each
unit that takes the commit broadcast an ``ogv_ctl_if`` of its own whose
``flush`` is that unit's copy and whose other signals are wires of
``ctl``; the writeback network and the safety manager take their copy as
their flush input, and the issue unit takes a second copy for its output
gates (issue chapter, Flush). The glue adds no gate to these paths. A
unit's flush input thus carries only the buffer tree of that unit's own
loads, and no unit's input-to-output path carries the fan-out of the
whole design's flush. ``ctl.flush`` itself stays the commit unit's own
flop (its completion queue and history buffer, and the top level's
checkers).

The FMA pipes' VRF read ports ``fma_rd[3p+k]`` (pipe ``p``, operand ``k``)
are one ``ogv_vrf_rd_if`` instance each, connected by name to three units:
the issue unit drives the request (``req``, ``slot``, ``tag``, and
``orphan`` at 0; modport ``client_req``) from the launch of pipe ``p``'s
sequencer, the register file serves it (modport ``vrf``), and pipe ``p``
takes the read data and error bits (modport ``client_data``) in its operand
cycle. The FMA read launch thus runs from the pipes' in-flight view
registers through the issue unit's launch checks into the register file's
read registers, with the issue unit as its one feed-through (issue chapter,
Timing budget); no path of it passes through an FMA pipe. The FMA beat
events into ``ogv_perf`` leave from a flop of each pipe, in the beat's C1
cycle (FMA pipe chapter), and ``ogv_perf`` registers them again.

The allocation interface ``alloc`` likewise reaches three units: the issue
unit offers (modport ``issue``), commit accepts (``commit``), and the
register file observes the transfer (``mon``) into the flops of its per-tag
record of ECC_UE reports only.

Outputs of ``ogv_perf`` (main configuration / safety-monitor
configuration):

==================== ===========================================================
output               arrival
==================== ===========================================================
``status_o``         driven from a flop
==================== ===========================================================

The check also lists the port-to-port paths of the whole ``ogv_top`` (its
glue linked with every unit's netlist, OpenSTA at the slow corner; for each
path the unit instances that its worst path passes through) against the
table ``ogv_top`` below. A top-level input that reached a top-level output
through a unit's listed feed-through would be a row here with the units it
crosses; one that crossed two units' feed-throughs would break the
architecture's rule at the SoC boundary (the SoC's logic on both sides adds
to it) and would be reported as such. Measured in the main configuration
by ``OGV_UNITS=ogv_top bash syn/feedthrough.sh --no-synth edge`` on the
netlists of ``make synth`` (RTL of commit 9c09c29): 29 input and 39 output
ports, no path. Not run for
the safety-monitor configuration.

Outputs of the whole ``ogv_top`` that are not driven from a flop through
buffers only (latest arrival after the clock edge, main configuration, same
run; the SDC leaves 20% of the period, 500 ps, to the SoC after each
output); every other
output is driven from a flop (at most 207.4 ps) or is a constant:

==================== ===========================================================
output               arrival
==================== ===========================================================
``s_cmd_tready``     231.8 ps
``m_rsp_tvalid``     171.4 ps
``m_rsp_tdata``      325.3 ps
``m_axi_wvalid``     206.6 ps
``m_axi_wdata``      402.0 ps
``m_axi_wstrb``      402.0 ps
``m_axi_wlast``      286.2 ps
==================== ===========================================================

.. feed-throughs: ogv_top

=============== =============== ====== =========================================
input           output          budget reason
=============== =============== ====== =========================================
none            none            0      no top-level input reaches a top-level
                                       output in the same cycle: the bus
                                       ports' valid and ready inputs, the
                                       command stream, the AXI4-Lite port and
                                       the resets reach the outputs only
                                       through registers
=============== =============== ====== =========================================

.. feed-throughs: ogv_perf

=============== =============== ====== =========================================
input           output          budget reason
=============== =============== ====== =========================================
none            none            0      no input reaches an output: every event
                                       and level is registered first
=============== =============== ====== =========================================

Interrupts and safety outputs
-----------------------------

``irq_done_o`` and ``irq_fault_o`` are level interrupts, registered in the
``clk`` domain; they stay high until software clears their status bits in the
register block (cross them into the interrupt controller's domain with the
SoC's synchronizer). ``fault_level_o`` is the safety manager's level (0 to 3),
registered in the ``clk`` domain, for the SoC safety controller.

Software
--------

Program the AXI attributes, watchdog and AXI-timeout limits and the MPU
regions through the shadow registers and apply them with
``CTRL.SHADOW_APPLY``; they take effect when the block is idle. Push command
frames on ``s_cmd`` and read one response per command on ``m_rsp`` (OK
responses may be suppressed per command).
