Measured results of earlier commits
===================================

The figures of release 1.0 and of the second-release work before the
release 2.0 candidate, as the README recorded them, each with the command that
measured it and the commit whose RTL it ran on. The README holds the figures of
the current candidate and of main.

Release 1.0
-----------

Only what was run is listed, each figure once, with its command and the
commit whose RTL it was measured on. Synthesis figures are post-synthesis
at the ASAP7 slow corner (no placement or wires); a unit alone is timed with
the SDC's 20% I/O budget on every port. Older per-unit runs and their worst
paths are in each unit chapter's Timing section. The RTL logic of
bb73575, 862765b, 8ab3438, 395d90a and 9345be9 is the same (later commits change
comments, tests and documents).

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
     - measured
     - command
     - RTL

   * - lint
     - Verilator -Wall, slang, Verible format: clean
     - pass
     - ``make lint``
     - 395d90a

   * - self-checking tests, both configurations
     - every test passes
     - 437 passed, 0 failed, no accepted failure (top suite 158 tests, 1,905 s; 8 job slots)
     - ``make test``
     - 395d90a

   * - elaboration
     - no latch, loop, undriven or multiply driven net
     - pass
     - ``make elab``
     - 395d90a

   * - formal: FIFO, arbiters, credit counter, FMA addend path, residue path, m01 by eqy
     - every proof decided and passing
     - 19 of 19 tasks proved
     - ``make formal``
     - 395d90a

   * - CI command (clean clone, empty ``HOME``, packages installed)
     - aim: half an hour
     - 37 min 54 s, exit 0, on the 8-core machine loaded by synthesis and layout runs (``make elab`` most of it)
     - ``.ci/run``
     - 395d90a

   * - FP32 FMA kernel, 8 accumulators, 1,000 instructions, CONFIG 0
     - >= 15 FMAs/cycle
     - 15.73 (1,017 cycles; the same with the DZ trap enabled)
     - ``python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel``
     - 8ab3438

   * - dependent FMA issue distance, CONFIG 0
     - FP32/FP16/BF16 <= 6, FP64 <= 7 cycles
     - 6 / 6 / 6, 7
     - ``... --tests test_perf_fma_latency``
     - 8ab3438

   * - FP32 axpy, 100-cycle read latency, CONFIG 0
     - >= 85% of R beats busy
     - 88.6% (1,024 R beats in 1,156 cycles)
     - ``... --tests test_perf_axpy``
     - 8ab3438

   * - ECC, residue and lane-compare error to fault level / interrupt, both configurations
     - within 8 cycles
     - 2 / 4 cycles each
     - ``... --tests test_ecc_fault,test_residue_fault,test_lane_compare``
     - 8ab3438

   * - dependent MISC chain, CONFIG 0
     - misc chapter: MVVV, SGNJX <= 5, CVT <= 8 cycles per link
     - 5, 5, 8
     - ``... --tests test_perf_misc_latency``
     - 8ab3438

   * - dependent DIV chain, CONFIG 0 (division / square root)
     - divide chapter: L + 10, 2 L + 12
     - FP64 41 / 38, FP32 27 / 23, FP16 33 / 27, BF16 31 / 23
     - ``... --tests test_perf_div_latency``
     - 8ab3438

   * - FMA lane against SoftFloat and ml-dtypes
     - 0 mismatches
     - 624,923 element triples, 0 mismatches
     - ``python dv/tests/fma_lane/run.py``
     - 961144d

   * - divide lane / converter against SoftFloat, full volume
     - 0 mismatches, >= 100,000 per format and operation or type pair
     - 822,582 / 4,817,090 elements, 0 mismatches
     - ``python dv/tests/divsqrt/run.py --full``, ``dv/tests/misc_cvt/run.py --full``
     - 545dd74

   * - line and branch coverage of ``rtl/`` (exclusions with reasons in ``dv/coverage/exclusions.txt``)
     - 90% lines and branches, every cover bin
     - lines 94.9%, branch arms 97.9%; under 90%: divsqrt and pkg lines, regs branches (known issues); cover properties 6 of 6, test-plan points 14 of 14
     - ``make coverage``
     - c5d1af4

   * - mutants: 30 one-line faults (18 control, 12 datapath)
     - killed or proved equivalent by eqy or mcy, at most two waived
     - 27 killed, m01 proved equivalent by eqy (in ``make formal``), 2 waived (m23, m25)
     - ``make mutants``
     - 28aa4d8, c2e1e82

   * - main configuration, whole design (units synthesized alone, OpenSTA on the linked netlists)
     - 400 MHz, no negative setup slack
     - not met: setup WS -430.1 ps, TNS -762,637.2 ps, hold WS +7.5 ps (WC; BC setup +1,076.2); was -681.8 ps on 9c09c29; worst path an FMA pipe's stage record (C2..C8 in-flight view through a 20-buffer chain, 1.29 ns) through the issue unit's launch (one feed-through) into the VRF read register; 83 crossing paths bounded, none unbounded; link clean; 2 h 18 min with elaboration (37 min)
     - ``make synth``
     - bb73575

   * - units alone within ``make synth``, CONFIG 0
     - >= 250 ps setup slack each
     - ogv_fma_pipe +272.1, ogv_fma_pipe_1 +244.4 (miss: the lane's FP64 rounder residue check, S6), ogv_misc +516.0, ogv_divsqrt +454.4, ogv_lsu +701.0, ogv_commit +770.1, ogv_vrf +1,105.7, ogv_cmd +1,168.5, ogv_wb +852.1, ogv_safety +1,018.7, ogv_regs +1,648.4, ogv_perf +1,684.8, ogv_issue +351.1 ps (hold WS +7.5 to +59.8 ps)
     - ``make synth``
     - bb73575

   * - feed-through check of every unit and of ``ogv_top``
     - every path listed, within its budget
     - CONFIG 0: every path of every unit listed, ogv_top no port-to-port path; twelve units within budget (FMA pipe C1 view outputs at 131 to 284 ps, were 1,432 ps), ogv_issue 22 of 229 paths over budget (known issues); CONFIG 1 (``bash syn/feedthrough.sh safety``, 8ab3438): every path of every unit and of ogv_top listed (ogv_top: none), 8 of ogv_issue's 91 over budget
     - ``bash syn/feedthrough.sh --no-synth edge``
     - bb73575

   * - FMA lane alone with FDOT4, behind an input register stage (``syn/wrap/ogv_fma_lane_syn.sv``)
     - >= 250 ps setup slack
     - 91,097 cells, 10,530.4 um2, setup WS +298.6 ps (FP64 rounder residue check, S6), TNS 0, hold WS +48.8 ps; the FDOT4 paths from +415.5 ps (narrow path's sum residue prediction, S3); the FMA pipes were not synthesized with FDOT4
     - ``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge ogv_fma_lane_syn``
     - 561e12f

   * - safety-monitor configuration, flat synthesis
     - 400 MHz / 100 MHz
     - 264,043 cells, 35,331.6 um2, setup WS +375.2 ps, TNS 0, hold WS +1.4 ps, no unbounded crossing
     - ``bash syn/run_synth.sh safety``
     - 862765b

   * - safety-monitor netlist in Icarus (no delays)
     - one top-level sequence equal to the model; from X, every control output known after reset
     - pass on the netlist of that synthesis: 27 frames (a trap and its restore, a DIV and a MISC command among them), 27 responses and 112 stored bytes equal to the model; the control outputs known after reset (145 s)
     - ``make gls``
     - 862765b

   * - safety-monitor configuration, unit by unit (the netlists that ``make pnr`` lays out)
     - one top-level sequence equal to the model; from X, every control output known after reset
     - 361,654 cells in 13 unit netlists and the glue (45 cells), synthesized in 71 min 33 s (two jobs); Icarus on the glue's netlist linked with every unit's: 3 of 3 pass, 62 + 10 responses and 284 + 32 stored bytes equal to the model, the control outputs known after reset (compile 51 s, simulation 137 s); the glue is laid out nowhere
     - ``bash syn/run_units.sh safety netlists``, ``make gls``
     - cab4ad1

   * - safety-monitor layout, unit by unit
     - every net routed, 0 DRC, no negative slack at WC and BC
     - ogv_commit (16,438 cells; RTL of d175d5c): routed, 0 DRC, setup WS +512.4 / +1,041.4 ps, hold WS +69.1 / +8.7 ps (WC / BC); ogv_perf, ogv_regs, ogv_safety, ogv_wb, ogv_vrf (4276cc4): routed, 0 DRC, setup WS from +546.4 ps, hold WS from +13.2 ps; these six units' elaborated netlists are identical on the candidate. ogv_cmd (7,523 cells): routed, 0 DRC, setup WS +1,027.9 / +1,445.1 ps, hold WS +92.1 / +45.7 ps. Not passed: ogv_divsqrt, ogv_misc, ogv_issue, ogv_lsu, ogv_fma_pipe (known issues)
     - ``bash syn/run_pnr.sh safety <units>``
     - d175d5c, 4276cc4, 9bb7b96 (ogv_cmd)

Second-release work
-------------------

Rows on b789786 are of the merged work in ``make test`` (the last full run);
the others were run on the feature branches before the merge (the commit
named is the branch's, an ancestor of main). CONFIG 0 is the main
configuration.

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
     - measured
     - command
     - RTL

   * - tree FP32 sum, CONFIG 0, command to response
     - one register <= 60, LMUL-8 group <= 100 cycles
     - 44, 76
     - ``python dv/tests/top/run.py --config 0 --tests test_perf_red`` (in ``make test``)
     - b789786

   * - ordered FP32 sum, CONFIG 0
     - <= 6 x VL + 20 cycles
     - VL 1, 2, 16, 64, 128: 18, 24, 108, 396, 780 cycles (met)
     - same
     - b789786

   * - segmented FP32 loads, 100-cycle read latency, CONFIG 0
     - >= 70% of R beats busy
     - NF 2: 71.5%, NF 4: 70.9% (the test's stream allows at most 71.9%)
     - ``... --tests test_perf_seg``
     - b789786

   * - segmented FP32 stores, CONFIG 0
     - >= 70% of W beats busy
     - NF 2: 99.6%, NF 4: 99.6%
     - same
     - b789786

   * - fault-only-first decode hold, CONFIG 0
     - measured (no target)
     - 120 cycles (124 when trimmed), from the load's AR to the dependent FMA's write
     - ``... --tests test_perf_fof_hold``
     - b789786

   * - FP32 kernel with the scrubber at its shortest interval (16 cycles), CONFIG 0
     - >= 15 FMAs/cycle
     - 15.73
     - ``... --tests test_perf_scrub``
     - b789786

   * - full scrub pass, CONFIG 0
     - <= words x interval + wait bound (1,032 cycles)
     - 1,024 idle and under a load/store stream
     - same
     - b789786

   * - first-release performance tests, CONFIG 0, clock gating on (its reset state)
     - targets unchanged
     - FP32 kernel 15.73 FMAs/cycle, dependent FMA 6 / 6 / 6 / 7, axpy 88.6%; every ``test_perf_*`` passes
     - ``make test``
     - b789786

   * - clock-gate cells
     - the platform's integrated clock gate through ``ogv_clk_gate``
     - ``ogv_cg`` alone: 7 ``ICGx1_ASAP7_75t_R`` (one per region), setup WS +709.8 ps
     - ``bash syn/run_synth.sh edge ogv_cg``
     - 8e60e08

   * - FMA lane alone with FDOT4 (behind an input register stage)
     - >= 250 ps setup slack
     - 91,097 cells (61,775 before), setup WS +298.6 ps (FP64 rounder residue check), FDOT4 paths from +415.5 ps, hold +48.8 ps
     - ``bash syn/run_synth.sh edge ogv_fma_lane_syn``
     - 561e12f

   * - FDOT4 in the lane bench against the exact model (``dv/model/fp8.py``)
     - 0 mismatches
     - CI volume in ``make test``: 0 mismatches (b789786); full volume (every operand byte pair, 100,000 random per format pair; 665,744 elements): 0 mismatches (c595673)
     - ``python dv/tests/fma_lane/run.py [--full]``
     - b789786, c595673

   * - scrubber alone; writeback network with the scrubber's writer
     - >= 250 ps setup slack
     - +1,504.0 ps (1,874 cells); +836.0 ps (5,112 cells)
     - ``bash syn/run_synth.sh edge ogv_vrf_scrub``, ``... ogv_wb_syn``
     - 9d4e9a0, 95d1bfe

   * - command front end alone, CONFIG 0
     - >= 250 ps
     - +1,202.8 ps
     - ``bash syn/run_synth.sh edge ogv_cmd_syn``
     - 8e60e08

   * - ``.ci/run`` on main (clean clone, empty ``HOME``)
     - every target passes; aim: half an hour
     - pass, 37 min 10 s: lint pass, ``make test`` 510 passed, 0 failed, no accepted failure (top suite 226 tests, 2,212 s; 8 job slots), elab pass (7 and 6 clock-gate latches allowed), formal 19 of 19
     - ``.ci/run``
     - d6a0af6

   * - ``.ci/run`` on the merged second-release work
     - every target passes
     - not met on b789786 (55 min 41 s, machine loaded by layout runs; top suite 226 tests, 3,317 s): formal 19 of 19, lint pass; ``make test`` 502 passed, 7 failed; ``make elab`` failed on the clock-gate latches. All eight were defects of tests, of one checker or of the elaboration filter, fixed after it (known issues)
     - ``.ci/run``
     - b789786
