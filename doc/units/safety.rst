Safety manager
==============

``ogv_safety #(CFG, NRES)`` (``rtl/safety/``) collects the fault reports of
the unit, keeps the syndrome, first-error and counter state that software
reads through the register block, drives ``fault_level_o`` and requests the
fault interrupt. It also turns an injection write into a one-shot request to
the units. The register fields are in the register chapter.

Ports
-----

============== ================================= =================================
port           type                              meaning
============== ================================= =================================
clk, rst_ni    logic                             core clock, synchronous reset
residue[NRES]  ``ogv_fault_if.dst``              residue checkers, one port each
ecc_ce         ``ogv_fault_if.dst``              VRF corrected single-bit error
ecc_ue         ``ogv_fault_if.dst``              VRF uncorrectable error
wdog           ``ogv_fault_if.dst``              command watchdog expiry
axi_tmo        ``ogv_fault_if.dst``              LSU AXI timeout
lane_cmp       ``ogv_fault_if.dst``              lane-compare mismatch
lc_armed_o     logic                             diagnostic armed (to issue)
lc_take_i      logic                             issue: an FMA instruction took it
lc_diag_i      logic                             ... and is diagnosed
lc_end_i       logic                             pipes: diagnosed instruction done
lc_res_i       ``ogv_safety_pkg::lc_res_t``      its result summary (with lc_end_i)
lc_flush_i     logic                             commit flush
regs           ``ogv_safety_regs_if.safety``     register block (controls, state)
inject_o       ``ogv_safety_pkg::inject_t``      one-shot injection request
fault_level_o  ``ogv_pkg::fault_level_e``        registered fault level
============== ================================= =================================

NRES is the number of residue checker ports; the top level sizes it to the
checkers it has (a single port tied to zero is legal): NFMA * NLANES * 16
ports of the FMA lanes, in the order pipe, lane, sub-datapath, checker (the
FMA pipe chapter gives the index), each report naming its pipe, lane, block
code and sub-datapath. The divide and convert units add their ports after
these: first one port of the divide unit, then NLANES * 6 ports of the misc
and convert pipe. The divide unit's port (block BLK_DIV, sub-datapath = the
lane's half) carries both checks of each lane half, the recurrence's and the
rounder's (divide and square root chapter, Residue check); its injection
(pipe 3, block BLK_DIV) flips both at once. The misc and convert pipe's port
``l * 6 + 3 * s + k`` is checker k (0 rounder BLK_CVT, 1 integer-to-FP
normalizer BLK_CVT_NORM, 2 FP-to-integer path BLK_CVT_INT) of slot s of lane
l's converter, reporting pipe 3, lane l, that block and sub-datapath s (misc
and convert pipe chapter, Residue checking). Fault reports are
valid-only: each checker registers its report and raises valid for one cycle
per fault, so every report is counted exactly once; the safety manager always
accepts.

Behaviour
---------

- Syndrome: one sticky bit per source (``ogv_pkg::fault_src_e`` order),
  cleared by a W1C write; a report in the same cycle as the clear keeps the
  bit set.
- First error: the first report after the syndrome was all clear, with the
  reporting port's source and the report's pipe, lane, block and sub fields.
  When several sources report in that cycle the lowest source index wins; among
  residue ports the lowest port index. VALID clears when a syndrome clear
  leaves no bit set.
- Counters: 8 bits per source, +1 per cycle in which the source reports
  (several residue ports in one cycle count once), saturating at 255, cleared
  by a write of the source's counter register (SAF_CNT). Residue errors are
  also counted per block code (SAF_RCNT, 12 counters): +1 per cycle in which
  a residue port of that block reports, saturating, cleared by a write.
- Fault level: the highest level among the set syndrome bits (1 corrected
  ECC; 2 residue, uncorrectable ECC, lane compare; 3 watchdog, AXI timeout),
  computed from the next-state syndrome and registered, so it holds until
  software clears the sources.
- Interrupt request: a one-cycle pulse in the cycle after any report; the
  register block sets IRQ_STATUS.FAULT from it.
- Injection: a SAF_INJECT write with ARM gives one
  ``inject_o`` with valid high for one cycle and the target, pipe, lane,
  block and sub fields as written (residue targets: the FMA pipe and lane
  named arm the flip, see the FMA pipe chapter); the fields stay on
  ``inject_o`` (valid low) until the next arming write. The targeted unit flips one residue (or
  one or two bits of its next VRF write, or one result bit of a lane-compare
  pass for target 3) once, so the checker reports it exactly once.

Latency
-------

A report in cycle t sets the syndrome, counter and first error and drives
``fault_level_o`` in cycle t+1; the interrupt request pulses in t+1, the
register block's IRQ_STATUS follows in t+2 and ``irq_fault_o`` in t+3. Measured
by ``test_safety`` for every source: level after 1 cycle, interrupt after 3
(the specification's limit is 8 from the checker seeing the fault; the checker
adds its own register stage). At the top level ``test_residue_fault``
(``dv/tests/top/run.py --tests test_residue_fault``) measures, for an injected
residue error, the cycles from the stimulus (the first FMA-pipe register-file
read after arming plus the checked block's stage depth, FMA lane chapter) to
``fault_level_o`` and to ``irq_fault_o`` and checks each against the limit
of 8; ``test_ecc_fault`` counts from the first granted read of the corrupted
word plus the read-to-decode cycle; ``test_lane_compare`` from the first
FMA-pipe register-file read after arming plus the eight cycles to the
writeback stage, where the pair compare runs (FMA pipe chapter, stage map).

Timing
------

Synthesis of the unit alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires): ``bash syn/run_synth.sh edge ogv_safety_syn``,
through the flat-port wrapper ``syn/wrap/ogv_safety_syn.sv`` (interfaces
instantiated inside, wires only, with the residue port count of the top
level: 153 in the main configuration, every FMA lane checker, the divide
unit and every converter checker). The SDC gives every port 20% of the
period, so a path from an input to a register has 2.0 ns. On the RTL of
commit 8c37353: 8,010 cells, 822.1 um2, setup WS +1,011.1 ps, TNS 0, hold WS
+52.5 ps. The worst path runs from a residue report's valid (input at
500 ps) through the lowest-index pick of the 153 residue ports, the report
select and the first-error update into the first-error register (1,467.5 ps
arrival against 2,478.6 ps required). No path fails. Every report reaches a
register of this unit in its arrival cycle, so the fault latency (Latency
above) does not depend on these figures.

Timing budget
~~~~~~~~~~~~~

Measured on the unit's netlist from the unit-by-unit synthesis of
``ogv_top`` (``syn/run_units.sh``; the unit as elaborated in the top level,
ports named ``<interface>.<signal>``) by ``bash syn/feedthrough.sh edge
safety`` (``make feedthrough``): ASAP7 slow corner, post-synthesis, no
wires, RTL of commit 6ab273f. Outputs, latest arrival after the clock edge
(main configuration / safety-monitor configuration):

==================== ===========================================================
output               arrival
==================== ===========================================================
``fault_level_o``    driven from a flop
``regs.synd``        driven from a flop
``regs.first``       driven from a flop
``regs.level``       driven from a flop
``regs.cnt``         driven from a flop
``regs.rcnt``        driven from a flop
``regs.irq_req``     driven from a flop
``regs.lc_status``   175.2 / 173.1 ps (the diagnostic's state decoded into
                     the status bits)
``regs.lc_passcnt``  driven from a flop
``regs.lc_last``     driven from a flop
``lc_armed_o``       176.1 / 174.0 ps (decoded from the diagnostic's state)
``inject_o``         driven from a flop
==================== ===========================================================

Every report, clear and diagnostic pulse goes into a register of the unit in
its arrival cycle; no input reaches an output.

.. feed-throughs: ogv_safety

=============== =============== ====== =========================================
input           output          budget reason
=============== =============== ====== =========================================
none            none            0      no input reaches an output
=============== =============== ====== =========================================

Lane-compare diagnostic
-----------------------

The safety manager keeps the diagnostic's state; issue, the FMA sequencer
and the FMA pipe run it (FMA pipe chapter, Lane-compare diagnostic).

Ports: ``lc_armed_o`` (level, to issue: the next FMA instruction takes the
diagnostic), ``lc_take_i`` (pulse from issue: an FMA instruction entered a
pipe queue while armed), ``lc_diag_i`` (with ``lc_take_i``: that instruction
is diagnosed), ``lc_end_i`` (pulse from the pipes: the diagnosed instruction
completed, in the cycle of its completion), ``lc_res_i`` (with ``lc_end_i``:
the pipe's result summary, FMA pipe chapter), ``lc_flush_i`` (the commit
flush) and the ``lane_cmp`` fault port (the pipes' mismatch reports).

============ ===================================================================
state        meaning, LC_STATUS bits
============ ===================================================================
IDLE         BUSY 0; DONE, MISMATCH and NOT_DIAG describe the last diagnostic
ARMED        BUSY 1, DONE, MISMATCH and NOT_DIAG 0: waiting for an FMA
             instruction
RUN          BUSY 1: the diagnosed instruction is in a queue or a pipe
============ ===================================================================

- ``regs.lc_arm`` (an LC_CTRL write with ARM) in IDLE: ARMED, DONE, MISMATCH
  and NOT_DIAG cleared, the last result (LC_RESULT) cleared. In ARMED or RUN
  it is ignored.
- ``lc_take_i`` in ARMED: with ``lc_diag_i`` RUN; without, IDLE with DONE and
  NOT_DIAG set (the instruction runs as usual). A flush leaves ARMED as it
  is (issue takes no instruction in a flush cycle).
- In RUN: a ``lane_cmp`` report sets a sticky mismatch; ``lc_end_i``: IDLE,
  DONE set, MISMATCH = the sticky bit or a report in that cycle;
  ``lc_flush_i`` without ``lc_end_i``: IDLE with DONE 0 (the instruction was
  flushed before it completed: no result).
- Last result: ``lc_end_i`` in RUN stores ``lc_res_i`` with VALID set
  (LC_RESULT); nothing else changes it but the clear at arming, so it reads
  0 after a flushed or a not diagnosed instruction.
- Pass counter (16 bits, LC_PASSCNT): +1 at ``lc_end_i`` in RUN when the
  diagnostic did not mismatch (no sticky mismatch and no report in that
  cycle), saturating at 65,535, cleared by a write of LC_PASSCNT
  (``regs.lc_cnt_clr``); a clear in the cycle of an increment leaves 1.
- The mismatch report itself is a fault source like the others (source 5,
  level 2): syndrome, first error, counter, level and interrupt as above.
  SAF_FIRST for it: PIPE the pipe, LANE the even lane of the mismatching
  pair (0 with one lane), BLOCK the destination beat index (mod 16), SUB
  bit 0 of the pass (0 for the even lane's elements, 1 for the odd
  lane's; the whole pass number is in LC_RESULT).

Assertions
----------

``ogv_safety_chk`` (``rtl/safety/safety_chk.f``, bound into ``ogv_safety``;
run in the top-level build and the register-block bench): a syndrome bit is set only in the cycle after a
report of its source and always then, and cleared only by a software clear
of that bit; the first error is taken only from a report while none is held
(or in the cycle of a clear that leaves no syndrome bit set), stays unchanged
until such a clear, and is held exactly while a syndrome bit is set; every
source counter and residue block counter steps by one per reporting cycle,
saturates at 255 (never wraps), changes otherwise only by a software clear of
that counter, and reads at most 1 after one (1 when the source also reported
in the clear cycle); the lane-compare pass counter holds unless a diagnostic
completes with no mismatch, then steps by one up to 65,535, and reads 1
after a clear in the cycle of such a completion (0 otherwise).

Verification
------------

``dv/tests/regs/test_safety.py`` (both configurations): every source sets its
syndrome bit, counter, level and first error (fields checked); a second source
does not replace the first error and the level is the maximum; clearing one
source keeps the other's level and the first error, clearing both re-arms it
and drops ``fault_level_o``; simultaneous reports record the lowest source;
a 300-cycle report saturates the counter at 255 and a write clears it;
per-block residue counters: two ports reporting one block in a cycle count
once, two blocks in a cycle count each, a write clears one counter only, a
300-cycle report saturates at 255, the word past the last block reads 0; an
arming injection write gives exactly one one-cycle ``inject_o`` with the
written fields and a write without ARM gives none. At the top level,
``test_residue_fault`` (both configurations) injects into every FMA checker
and checks the syndrome, first error, counters, level, interrupt, the
machine-check response and the fault latency (see the FMA pipe chapter);
``test_lane_compare`` (both configurations) runs armed instructions against
the model and injects a lane-compare mismatch (FMA pipe chapter). Not tested: more than two
residue ports reporting together (the lowest-port rule is covered with one
port at a time on port 1).
