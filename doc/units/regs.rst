Register block
==============

``ogv_regs #(CFG)`` (``rtl/regs/``) is the AXI4-Lite subordinate of the unit
and its only clock-domain crossing. The register map is in the register
chapter; this page describes the structure.

Structure
---------

::

   pclk domain                       |  clk domain
                                     |
   s_axil --> ogv_regs_axil --req--> ogv_sync_handshake --> ogv_regs_file --> core (ogv_regs_if)
              (AW, W, AR held;       |  (47-bit request)      (all registers) --> saf (ogv_safety_regs_if)
               B, R responses) <--- ogv_sync_handshake <--    (reply)         --> irq_done_o, irq_fault_o
                                     |  (32-bit reply)

- ``ogv_regs_axil`` (pclk): accepts AW and W independently, one of each
  held, and one AR. A complete write (AW and W) or read becomes one request
  ``ogv_regs_pkg::req_t`` (write flag, word address, strobes, data). One
  access is in the crossing at a time; when a read and a write both wait they
  alternate. The B or R response is raised when the reply returns and held
  until BREADY or RREADY; the held AW/W (or AR) slot is freed then, so a new
  address can be accepted while a response waits. BRESP and RRESP are OKAY.
- Two ``ogv_sync_handshake`` cells carry the request to ``clk`` and the reply
  (read data, zero for a write) back. These are the only crossings: the
  interrupts, the shadow apply, the status and the safety registers all live
  in the ``clk`` domain and need no further synchronization.
- ``ogv_regs_file`` (clk) performs the access in the cycle the request
  arrives and offers the reply the next cycle (held until the crossing takes
  it). It holds CTRL, IRQ_EN, IRQ_STATUS, the shadow and applied sets, the
  injection fields and CG_CTRL (not shadowed: its DIS bit goes to the clock
  gating through one more register, ``core.cg_dis``), and reads the core
  status, performance counters (the gated-cycle counters PERF_GATED among
  them) and the safety manager's state combinationally for the read
  multiplexer.

Resets: ``prst_ni`` and ``rst_ni`` are the outputs of ``ogv_rst_sync`` in
their own domains (the top level instantiates them); every flop resets
synchronously. Each ``ogv_sync_handshake`` has a source and a destination
reset; it is a four-phase handshake whose sides each leave their own reset in
the acknowledged phase (common cells chapter, Clock and reset crossings). The
rule: a reset of one domain alone while no access is outstanding (from the
complete AXI4-Lite request to its response), with no access started while it
is asserted, performs no access again and delivers no reply. After a reset of
``rst_ni`` alone or of ``prst_ni`` alone the request crossing captures no
request and the reply crossing delivers no reply; every register then holds
its reset value (``rst_ni``) or its last written value (``prst_ni``), and the
next access is performed once and answered with its own word. An access may
start at once after the release of ``rst_ni``: the front end offers it to the
request crossing one ``pclk`` cycle after its address handshake at the
earliest, and the core side samples the request low at the third ``clk`` edge
after the release, which comes first whenever a ``pclk`` period is at least
three ``clk`` periods (100 and 400 MHz). An access outstanding at a reset of
one domain alone is performed at most once, and its AXI4-Lite response may not
return (the integration guide states the rule for the SoC).

Latency: about 4 ``clk`` plus 4 ``pclk`` cycles per access (request crossing
about 3 ``clk``, reply crossing about 3 ``pclk``, one cycle each in the front
end and the register file). Each crossing returns to idle before it takes the
next word: the request crossing is ready again 50 ns after it took a request
and the reply crossing 57.5 ns after it took a reply (common cells chapter,
measured at 100 and 400 MHz), about as long as a prompt master takes from one
request to the next; the register bench's tests take the same simulated time
as with a two-phase crossing. Register accesses are rare, so one access at a
time is enough; the crossing is not a throughput path.

Shadowed configuration
----------------------

WDOG_LIMIT, AXI_TIMEOUT, AXI_ATTR and the MPU regions are written into a
shadow set. Writing CTRL.SHADOW_APPLY sets a pending flag (STATUS.SHADOW_PEND);
in the first ``clk`` cycle with the flag set and ``core.status.idle`` high the
whole shadow set is copied into the applied set (``core.cfg``, ``core.mpu``)
and the flag clears. The core therefore never sees a partly updated set, and
never a change while a command is in flight. Reads of a shadowed register
return the shadow value. Reset: both sets zero, except AXI_ATTR ARCACHE and
AWCACHE 0011; all MPU regions disabled.

Interrupts
----------

IRQ_STATUS.DONE is set by ``core.done_evt``, IRQ_STATUS.FAULT by the safety
manager's ``irq_req`` (a pulse on every cycle with a fault report); an event
in the same cycle as a W1C of its bit wins. ``irq_done_o`` and
``irq_fault_o`` are registered ``status & enable``.

Safety and lane-compare registers
---------------------------------

SAF_SYND writes become a ``synd_clr`` pulse with the written mask; a write of
SAF_CNT(s) becomes ``cnt_clr`` with index s; a write of SAF_INJECT with ARM
becomes ``inj_wr`` with the new fields; a write of LC_CTRL with ARM becomes
``lc_arm``. All are one-cycle pulses on ``ogv_safety_regs_if`` in the
``clk`` domain. The safety manager's syndrome, first error, level, counters
and lane-compare status are read through the same interface.
STATUS.WATCHDOG reads the safety manager's watchdog syndrome bit, so it is
held until software clears that source in SAF_SYND (as the fault level is);
the front end's own expiry indication, held until reset, does not reach the
register.

Timing
------

Synthesis of the unit alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires): ``bash syn/run_synth.sh edge ogv_regs_syn``,
through the flat-port wrapper ``syn/wrap/ogv_regs_syn.sv`` (interfaces
instantiated inside, wires only; the AXI4-Lite ports keep the ``s_axil_``
prefix, by which the SDC puts them and ``prst_ni`` on ``pclk`` at 100 MHz;
every other port is on ``clk`` at 400 MHz). The SDC gives every port 20% of
its clock's period and declares the two clocks asynchronous. When these
figures were measured the crossings inside the ``ogv_sync_handshake`` cells
were not timed; the SDC now bounds them (integration guide, Timing
constraints): each handshake's source word and every synchronizer input
within one ``clk`` period from the other domain. With the bounds, on the
RTL of commit 6ab273f (``bash syn/run_synth.sh edge ogv_regs_syn``, and the
unit from the split alone in both configurations, ``syn/run_units.sh``): 83
crossing paths bounded, none without a bound, the worst at 132.8 ps against
2,481.1 ps required; the other figures are unchanged (setup WS +1,643.0 ps,
hold WS +47.4 ps for the wrapper). On the RTL of commit 8c37353:
8,582 cells, 1,190.5 um2, setup WS +1,643.0 ps (``clk``) and +7,792.9 ps
(``pclk``), TNS 0, hold WS +47.4 ps. The worst ``clk`` path runs from the
core status input (at 500 ps) through the read multiplexer into the reply
data register (``rsp_rdata_o``, 849.5 ps arrival against 2,492.5 ps
required); the worst ``pclk`` path is the W channel's full flag to
``s_axil_wready``. No path fails.

Timing budget
~~~~~~~~~~~~~

Measured on the unit's netlist from the unit-by-unit synthesis of
``ogv_top`` (``syn/run_units.sh``; the unit as elaborated in the top level,
ports named ``<interface>.<signal>``) by ``bash syn/feedthrough.sh edge
safety`` (``make feedthrough``): ASAP7 slow corner, post-synthesis, no
wires, RTL of commit 6ab273f. Outputs, latest arrival after the edge of
their clock (``s_axil.*`` on ``pclk``, every other output on ``clk``; main
configuration / safety-monitor configuration):

====================== =========================================================
output                 arrival
====================== =========================================================
``irq_fault_o``        driven from a flop
``irq_done_o``         driven from a flop
``s_axil.awready``     driven from a flop
``s_axil.wready``      driven from a flop
``s_axil.bvalid``      driven from a flop
``s_axil.arready``     driven from a flop
``s_axil.rdata``       driven from a flop
``s_axil.rvalid``      driven from a flop
``s_axil.bresp``       constant (OKAY)
``s_axil.rresp``       constant (OKAY)
``core.cfg``           driven from a flop
``core.mpu``           driven from a flop
``saf.synd_clr``       337.3 / 372.6 ps
``saf.synd_clr_mask``  284.6 / 246.8 ps
``saf.cnt_clr``        351.6 / 362.6 ps
``saf.cnt_clr_idx``    driven from a flop
``saf.rcnt_clr``       344.4 / 275.3 ps
``saf.rcnt_clr_idx``   driven from a flop
``saf.inj_wr``         342.9 / 428.3 ps
``saf.inj``            230.4 / 238.2 ps
``saf.lc_arm``         347.9 / 350.2 ps
``saf.lc_cnt_clr``     333.8 / 333.8 ps
====================== =========================================================

The ``saf.*`` pulses are the crossing's request register (the handshake's
destination word and valid) decoded by address and write data in the
register file; they leave the unit in the cycle the request arrives, and the
safety manager registers them. No input reaches an output: the AXI4-Lite
side answers from its own registers, and every ``core`` and ``saf`` input
goes into a register of the reply or of the crossing.

.. feed-throughs: ogv_regs

=============== =============== ====== =========================================
input           output          budget reason
=============== =============== ====== =========================================
none            none            0      no input reaches an output
=============== =============== ====== =========================================

Assertions
----------

``ogv_regs_file_chk`` (``rtl/regs/regs_chk.f``, bound into every
``ogv_regs_file``; run in the top-level build and the register-block bench): one access at a time (no
request while the reply of the previous one is pending), a request lasts one
cycle, a reply follows every request in the next cycle and only a request,
the reply and its data are held until the crossing takes it, and the applied
set (``core.cfg``, ``core.mpu``) changes only in the cycle after one with an
apply pending and ``core.status.idle`` high. The common synchronizer checkers
bind to both crossings.

Verification
------------

``dv/tests/regs/run.py`` builds ``ogv_regs_tb`` (register block, safety
manager, reset synchronizers) for both configurations and runs, with the
cocotbext-axi AXI4-Lite master on ``pclk`` (100 MHz) and ``clk`` at 400 MHz
with an unrelated phase:

- ``test_regs_id``: ID, VERSION, CFG0 and CFG1 against the configuration
  table typed in the test; writes to them are ignored.
- ``test_regs_rw``: reset values; write and read back of every RW register
  and MPU region with random values; byte strobes; unmapped addresses read 0
  with OKAY; read-only registers ignore writes.
- ``test_regs_traffic``: three concurrent access streams with random
  backpressure on all five channels (AW and W paused independently); every
  read returns the latest completed write.
- ``test_regs_shadow``: shadow writes and an apply request do not reach the
  core while it is busy; everything applies in the first idle cycle;
  SHADOW_PEND follows.
- ``test_regs_irq``: DONE and FAULT set, enable masking, W1C.
- ``test_safety``: the safety manager through the registers (see its
  chapter), including the measured fault latency.
- ``test_regs_status``: STATUS.WATCHDOG set by a watchdog report, held,
  not cleared by clearing other SAF_SYND bits, cleared with its SAF_SYND bit
  although the front end's expiry indication stays high, set again by a new
  report.
- ``test_regs_sw_map``: the software header against the registers chapter:
  every register of the chapter's map has an ``OGV_REG_`` macro with its
  offset and stride and the header has no other; every named field of the
  field table found as a macro has the chapter's bits, and every named
  field of the SAF_* and LC_* registers has one; the driver compiles
  without a warning (gcc, C99, ``-Wall -Wextra -pedantic -Werror``); ID,
  VERSION, AXI_ATTR, LC_STATUS, SAF_SYND and SAF_FIRST read their reset
  values through the header's offsets and CFG0 and CFG1, decoded with the
  header's field macros, give the configuration.
- ``test_lc_regs``: the lane-compare registers with the bench driving the
  issue and pipe pulses (take, diagnosed, end with a result summary,
  flush) and the lane-compare fault port: LC_STATUS, LC_PASSCNT and
  LC_RESULT after reset, arming, a clean end (two- and four-pass
  summaries), a mismatch reported while running and one in the end cycle,
  a flush before the end, a not diagnosed instruction and a flush while
  armed (registers chapter, Lane-compare diagnostic); an arming write while
  busy is ignored; a write clears LC_PASSCNT; LC_RESULT ignores writes. Not
  run: the counter's saturation and a clear in the cycle of an increment
  (asserted by the safety manager's checker).
- ``test_regs_rst_odd``, ``test_regs_rst_even``, ``test_regs_prst_odd``,
  ``test_regs_prst_even``: a reset of one domain alone with no access
  outstanding (integration guide, Clocks and resets), ``rst_ni`` for 4
  ``clk`` cycles or ``prst_ni`` for 5 ``pclk`` cycles, 60 ``clk`` cycles
  after an odd or an even number of completed accesses, the last a read of
  VERSION or a write (CG_CTRL; with ``prst_ni`` an LC_CTRL.ARM with a
  diagnostic that ends cleanly after it, or an IRQ_STATUS W1C with a
  command-done event after it). Each case starts from a reset of both
  domains. The first read right after the release returns the addressed
  register (ID after VERSION; the written register), 300 ``clk`` cycles
  later every modelled register reads its value, and writes and reads go on:
  after ``rst_ni`` alone the reset values (CG_CTRL, IRQ_EN, IRQ_STATUS,
  WDOG_LIMIT, AXI_TIMEOUT, AXI_ATTR, LC_STATUS, LC_PASSCNT, LC_RESULT), after
  ``prst_ni`` alone the values before the reset (LC_STATUS DONE, not BUSY
  again; IRQ_STATUS DONE, not cleared again). Every access has a 2 us limit.

Not verified here: AXI4-Lite protocol checkers are not bound on the bench
(the project's protocol checkers live with the top-level environment); reset
of one domain during an access is not tested. A reset of one domain alone
between accesses is tested here (above) and at the top level (test plan),
and a reset of one side alone between transfers on the crossing cell alone
(common cells chapter, Unit tests).
