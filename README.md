# Ogive-VFU

Ogive-VFU is a multi-format vector floating-point unit IP for industrial edge
SoCs. A host core pushes commands over an AXI4-Stream subordinate and reads
responses from an AXI4-Stream manager; data moves through an AXI4 manager,
and registers sit behind an AXI4-Lite subordinate on a separate register
clock. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`).

## Block diagram

```
 s_cmd (AXI4-Stream, 64 b)                         m_rsp (AXI4-Stream, 128 b)
        |                                                    ^
        v                                                    |
   +---------+   uop   +-----------+  tags/reports  +-----------------+
   |   cmd   |-------->|   issue   |--------------->|     commit      |
   | queue,  |         | scoreboard|                | completion queue|
   | decode, |         | per beat, |<--- flush -----| responses, traps|
   | VL/SEW, |         | sequencers|                | store release   |
   | watchdog|         +-----------+                +-----------------+
   +---------+          |    |    |                    ^  ^  ^
                        v    v    v                    |  |  |
             +---------+ +---------+ +--------+        |  |  |
             | FMA     | | FMA     | |  LSU   |--------+--+--+
             | pipe 0  | | pipe 1  | | load / |  completion reports
             | 4 lanes | | 4 lanes | | store  |<====> m_axi (AXI4, 256 b)
             +---------+ +---------+ +--------+
                |  ^        |  ^       |  ^
        results |  | operands (3 ports per bank, shared store/load port)
                v  |        v  |       v  |
             +-------------------------------+      +-------------------+
             | wb: writeback arbitration,    |      | safety manager    |
             |     forwarding, ECC encode    |      | faults, syndrome, |
             +-------------------------------+      | counters, inject  |
             | vrf: 32 x 512 b, 2 banks per  |----->| fault level, irq  |
             |      lane, SECDED per 64 bits |      +-------------------+
             +-------------------------------+               ^
                                                             |
   s_axil (AXI4-Lite, pclk) --> regs (CDC: bit, pulse, handshake synchronizers)
```

## Features

- Commands: a 64-bit command word plus scalar beats (FP scalar, base address,
  stride); one response per command in program order (OK, TRAP, MCHECK,
  FLUSHED) and an asynchronous BUS_ERROR response for a store write error
  after commit. OK responses can be suppressed; a command can request the
  completion interrupt. The full format is in the programming model chapter.
- Vector configuration per command (VL, SEW 16/32/64, LMUL 1/2/4/8), static
  or dynamic rounding mode (RNE, RTZ, RDN, RUP, RMM), trap enables, clear
  trap, fence, accrued flags.
- FMA pipes: fused multiply-add in all four sign variants, add, subtract,
  multiply; vector-vector and vector-scalar; FP64, paired FP32, FP16 and BF16
  (two per 32-bit sub-datapath) and widening FP16/BF16 to FP32; subnormals in
  hardware; one radix-4 Booth multiplier per 64-bit lane shared between one
  FP64 product and two 32-bit-format products; single rounding with
  denormalization before rounding; per-element flags; enabled FP exceptions
  trap at commit with the lowest faulting element index, younger work
  FLUSHED.
- Precise traps: a history buffer per VRF bank saves the old word (with its
  check bits) of every destination beat written by an instruction that may
  trap or that was allocated behind an older uncommitted instruction (any
  instruction may take a machine check); on a trap or a machine check the
  saved destinations are restored youngest-first before the TRAP or MCHECK
  response. Only an instruction allocated into an empty completion queue that
  cannot trap uses no entries, so a register-resident kernel with traps
  disabled saves nearly every destination beat.
- Machine checks (MCHECK, the instruction's own destination unspecified,
  every younger instruction's destination restored, unit trapped until
  CLRTRAP):
  uncorrectable VRF error on an operand or a restored word, AXI read
  timeout, watchdog expiry (also of a command not yet issued), residue
  mismatch reported by an FMA pipe, lane-compare mismatch.
- Residue-checked FMA lanes: mod-15 residue generation and a checker on
  every base block of both sub-datapaths of every lane (formatter, both
  aligner stages with the shifted-out bits, multiplier per product half,
  adder, leading-zero anticipator, normalizer with the dropped bits, rounder
  with the increment and the dropped bits); a mismatch is a machine check of
  the instruction (MCHECK, cause RESIDUE) and a report to the safety manager
  naming pipe, lane, block and sub-datapath.
- Misc and convert pipe: compare (FEQ, FLT, FLE), minimumNumber and
  maximumNumber, classify, sign injection, scalar broadcast, register move,
  element-to-response move, and conversions among FP64, FP32, FP16 and
  BF16 and to and from int32, uint32, int64 and uint64 (every rounded
  result through the shared single-rounding rounder, FP-to-integer
  saturation), widening and narrowing through a fixed spread and gather
  network; mod-15 residue checks in every converter slot (the rounder,
  its check registered and compared one cycle later; the integer-to-FP
  normalization shift; the FP-to-integer alignment shift, increment and
  sign), a mismatch as a machine check of the instruction (MCHECK, cause
  RESIDUE) and a report to the safety manager (pipe 3, lane, block, slot),
  error injection per checker; its own instruction queue, one client of the
  VRF shared read port, fixed latency per class (short operations write 3 cycles after
  their last read, converts 6), results forwarded to the FMA operand
  stages and the store data path from the head of its result queue,
  writes through the writeback
  network as a variable-latency writer with its bounded wait, completion
  with flags and the lowest trapping element.
- Lane-compare diagnostic: LC_CTRL.ARM runs the next FMA-pipe command in
  two passes per beat, each lane pair (2k, 2k+1) computing lane 2k's
  elements in both lanes, then lane 2k+1's (one lane: the two 32-bit
  sub-datapaths); FP16 and BF16 in four passes per beat (each pass one
  16-bit half of one lane of the pair, in both lanes; one lane: one
  element in both sub-datapaths); the copies' results and flags are
  compared at writeback on every pass and every written unit comes from
  its own lane's copy. A mismatch is a lane-compare fault (level 2,
  syndrome, first error naming pipe, pair, beat and pass, counter,
  interrupt) and the command completes MCHECK (cause LANE_CMP). Diagnosed:
  every FMA-pipe command but FP64 with one lane (NOT_DIAG). LC_STATUS
  reports BUSY, DONE, MISMATCH and NOT_DIAG, LC_PASSCNT counts clean
  diagnostics, LC_RESULT gives the passes compared and the first
  mismatching beat, pair and pass with the results and flags compare.
  SAF_INJECT TARGET 3 flips one result bit of a lane in a diagnosed pass;
  `sw/` has the arm, result, run (arm, push, wait, read the result) and
  injection functions.
- Scoreboard per register beat (RAW, WAW, WAR) with four generations per
  beat, in-order issue at one instruction per cycle, beat-level chaining and
  forwarding.
- Writeback arbitration with a bounded wait for every arbitrated writer
  (load data, divide unit, misc and convert pipe): fixed-latency FMA writes
  are held back from a bank whose arbitrated writer has waited four cycles.
- Divide and square root (DIV, RDIV, SQRT; vector-vector and vector-scalar
  for DIV and RDIV) in FP64, paired FP32, FP16 and BF16, both
  configurations: one radix-4 digit-recurrence lane core per 64-bit lane
  (carry-save residual, constant digit-selection table, on-the-fly
  quotient conversion, one FP64 or two 32-bit-format elements per pass),
  subnormals normalized in hardware, single rounding through the shared
  rounder, early exit on special operands, abort on flush, mod-15 residue
  checks of the recurrence and of the rounder for every iterated element
  (the rounder's operands registered and compared one cycle after the round
  stage; mismatch as a machine check and a safety-manager fault, error
  injection). Its own unit queue; the
  scoreboard treats it as a variable-latency pipe (younger independent work
  keeps issuing, results chain beat by beat); operands through the shared
  VRF read port and results through the writeback network, each with a
  bounded wait.
- Register file: 32 registers, banked per lane, SECDED per 64-bit word;
  corrected and uncorrectable errors reported to the safety manager.
- Load-store unit: unit-stride, strided and indexed loads and stores
  (unit-stride with any byte base; gathers and scatters with the index group
  read through a shared VRF read port, chained at beat granularity, one
  element-sized AXI request per element, no merging), memory protection
  regions checked per element before a burst is issued (precise permission
  faults), INCR bursts of up to 8
  beats never crossing 4 KB, per-load read IDs, per-store write IDs (B
  responses of different stores in any order), the last bus beat of an
  unaligned load kept for the next load that starts in it, outstanding-transaction
  credits, store data chained beat by beat from the VRF or, before the
  producer's write, from the FMA pipes' and the misc pipe's result buses,
  stores released to AXI only at commit,
  SLVERR/DECERR reported as load faults with the lowest element index, AXI
  timeout.
- Safety manager: fault sources, syndrome and first-error registers,
  saturating per-source counters and per-block residue counters, error
  injection (residue at pipe, lane, block and sub-datapath; VRF ECC; lane
  data for the lane-compare diagnostic), lane-compare state, fault
  level output and fault interrupt. Register block on `pclk` with shadowed configuration
  applied at a safe point in the core domain.

Features of the specification that are not built yet are in the known-issues
list below.

## Configurations

Both configurations are parameter sets of one top level, `ogv_top`
(`CONFIG = 0` or `1`), defined in `rtl/pkg/ogv_pkg.sv`.

| parameter | edge inference (`CONFIG=0`) | safety monitor (`CONFIG=1`) |
|---|---|---|
| 64-bit lanes | 4 | 1 |
| FMA pipes | 2 | 1 |
| VLEN | 512 | 128 |
| AXI data width | 256 | 64 |
| command / completion queue | 16 / 16 | 4 / 4 |
| outstanding AXI reads / writes | 16 / 8 | 4 / 2 |
| MPU regions | 8 | 2 |
| history buffer entries (beats) | 256 (128 per bank) | 64 (32 per bank) |
| memories | flop arrays up to 4,096 bits (VRF banks); larger arrays (landing and store buffers, history buffer banks of 36,864 bits) in ASAP7 macros | VRF banks, landing, store and history buffers forced into ASAP7 macros |

## Repository

- `rtl/`: one folder per unit, `pkg/` (shared package and interfaces),
  `common/` (common cells, macro simulation models, bound checkers),
  `ogv_top.f` (design file list), `ogv_chk.f` (bound checkers).
- `dv/`: `env/` (pyuvm agents, scoreboard), `model/` (reference model),
  `assert/` (AXI protocol checkers), `formal/`, `tests/` (unit benches, top
  level, `cases/` with the project's own test inputs).
- `doc/`, `syn/` (SDC and OpenROAD flow settings), `lint/`, `sw/` (register
  header and driver).

## How to run

Tools: Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys,
OpenROAD-flow-scripts with ASAP7 (`FLOW_HOME`), Python 3.11 with the packages
in `dv/requirements.txt`.

Test command (what CI runs, through `.ci/run`, in a clean clone with an
empty `HOME`; it first installs the pinned packages of
`dv/requirements.txt` into `build/venv`):

    make -j4 lint test elab formal

The four targets run side by side (`make lint test elab formal` runs them
one after the other, with the same checks); each target's output is printed
in one piece when it ends, and any failing target fails the command. `lint`
runs its four tool runs side by side, `elab` its two Yosys runs.

`make formal` (`dv/formal/run_formal.sh`) runs the SymbiYosys proofs of the
common cells (`ogv_fifo`, `ogv_arb_rr`, `ogv_arb_fixed`, `ogv_credit`) and
the FMA addend-path invariant that makes the mutant m01 equivalent
(`ogv_fma_format` and `ogv_fma_align`; 15 tasks, k-induction with yices) and ends with `formal: N proved, N not
proved`. A missing tool (`sby`, `yosys`, `yosys-smtbmc`, `yices-smt2`), a
`.sby` file without tasks, no proof found, or a task that fails, stays
undecided, errors or passes its time-out of 600 s fails the target. Which
proved property has its concurrent assertion in the bound checkers (run in
Verilator in every test that instantiates the cell) is listed in the test
plan, Formal proofs; the gaps are in the known issues.

`make mutants` (`dv/mutants/run_mutants.py`; `--ids m01,m02` runs some)
applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the
repository under `build/mutants/` and runs the suite the table names, in
the smallest configuration that has the line; it fails on a survivor or an
error. It is not in the CI command: every mutant builds its bench or the
top level again (20 of the 30 took 43 min one after the other with two job
slots, each top-level one about 4 min). A survivor fails it unless its
row is marked waived (at most two) or proved equivalent (table, result
column). The test plan (Mutants) describes the table.

`make coverage` is a separate target, not part of the CI command. It
passes on the RTL of commit c5d1af4 (figures in the results table; 45 min
46 s with four job slots, `time make coverage TEST_JOBS=4` in a clean
clone, beside a synthesis run and a CI run on the 8-core machine); on the
RTL of commit 28aa4d8 it took
21 min 21 s with two job slots (`time TEST_JOBS=2 make coverage` on the
8-core development machine, load average about 11 falling to 4; the top
suite 1,277 s of it, the two Verilator coverage builds one after the
other). Earlier, at a load average of about 18, it took 30 min (builds of
614 s for CONFIG 0 and 363 s for CONFIG 1, 1,790 s for the top suite).
It runs the top suite's CI-mode tests (`python dv/run_tests.py
--coverage`: the same simulations, 124 at commit 28aa4d8, the same accepted
failures) on builds with `--coverage-line --coverage-user` (no toggle
coverage) in `build/dv/cov0` and `cov1`; every simulation keeps its
`coverage.dat` and its counted cover points (`cover_points.json`) in its
test folder. `dv/coverage/report.py` merges the `.dat` files with
`verilator_coverage` and writes `build/coverage/summary.txt` (line and
branch figures of `rtl/` per unit folder and in all, every cover point) and
`uncovered.txt` (every line and branch arm never reached). It fails when
the line or branch figure of `rtl/` is under the requirements' 90%, when a
cover point has a bin never hit, for a point the scoreboard cannot observe,
and when a coverage file, `verilator_coverage` or an exclusion's reason is
missing. The only exclusions are in `dv/coverage/exclusions.txt`, each with
its reason (today: the bound checkers of `rtl/ogv_chk.f`, and 22 package
and module functions named one by one, each called only with constant
arguments, so evaluated at elaboration, or called nowhere; a function
called with a signal is never excluded). A line counts
once however many instances and parameter sets share it; a branch arm
(`if`, `else`, `case` item) likewise. The cover points are those of the test
plan (Cover points); the FENCE point is counted by a port monitor of the
coverage mode (`dv/coverage/ogv_cover_mon.py`), the others by the
scoreboard.

`make test` (`dv/run_tests.py`) starts the nine suites at once. They share
one pool of job slots, as many as the cores the process may use
(`TEST_JOBS=N` sets it): every Verilator build (two compile jobs) and every
simulation holds one slot while it runs, so the top-level simulations take
the slots the short suites leave free. Every suite builds each of its
Verilator models once per configuration, in its own build folder, runs its
simulations in processes of their own (one per test where tests are
independent, each with its own result and log file) and writes its output
to `build/logs/<suite>.log`, whose last line is the suite's verdict
(`RESULT: PASS`, `RESULT: TEST-FAILURES N` or `RESULT: BROKEN N`). The
summary gives each suite's tests, failures and wall time and ends with the
line `N passed, N failed`. A failing test listed below as `suite::test` is
accepted when only test cases failed; any other failed test, a failed
build, a crashed or stopped simulator, a missing result file, a suite that
records no test and a suite past its time-out (3,600 s) fail `make test`.
A suite alone: `python dv/tests/<suite>/run.py [--jobs N]`; top-level
tests: `python dv/tests/top/run.py --config 0|1 --tests test_a,test_b`.

What each mode runs (`make test` is the CI mode, `make test-long` the full
one). Every test runs in both modes; only the random volumes of the
divide lane and converter benches are lower in CI mode.

| suite | `make test` | `make test-long` |
|---|---|---|
| top | every test once per configuration, seed 11 (CONFIG 0) and 12 (CONFIG 1); the random mixes 400 commands | also the random tests (`RANDOM_TESTS` in `dv/tests/top/run.py`) on 19 more seeds per configuration (21 to 201 and 22 to 202); the random mixes 2,000 commands. Last run on the RTL of commit 6bbf880 (the same RTL to d057a97), stopped unfinished: 41 of the 400 random-test simulations, 40 passed, 1 failed (`top::TestLdstUnit`, CONFIG 1 seed 32, a stimulus weakness of the test since mended; known issues) |
| fma_lane | 100,000 random element triples per format, 4,000 reference cross-checks | the same |
| common | every cell variant in one build, CI iteration counts | every variant in its own build, full iteration counts |
| lsu | every test in both configurations, 120 random instructions (`LSU_NRAND`), seed 1 | the same |
| issue, vrf, regs, cmd, commit | every test, both configurations, fixed seeds | the same |
| divsqrt | the DIV/MISC model self-test; directed tables and 3,000 random operand pairs per format and operation (FP64, FP32, FP16, BF16 times division and square root), flush, latency, residue and reset tests; one build (the lane has no configuration parameter) | 100,000 random operand pairs per format and operation |
| misc_cvt | the same self-test; directed tables and 2,000 random conversions per type pair (48 pairs), pipelining and reset; one build | 100,000 random conversions per pair |

The testbench AXI memory (top level and LSU bench) returns read bursts of
different IDs out of order, interleaves their R beats and returns write
responses of different IDs out of order, under random latency and
back-pressure; the axpy throughput tests (`top::TestPerfAxpy`,
`lsu::test_throughput`, `lsu::test_throughput_unaligned`) use its in-order,
fixed-latency mode, the memory the specification's figure is defined with
(test plan, Memory order; load-store unit chapter, Throughput).

Measured time of the command on the newest RTL: `.ci/run` in a clean clone
of main (commit c5d1af4) with an empty `HOME` on the 8-core development
machine while a synthesis run, its timing run and a coverage run loaded it:
31 min 46 s, package installation included, exit 0; `make test` 1,878 s
(the longest suite top); 419 tests passed, none failed; formal 15 proved.
After it only README lines and the synthesis script changed.

Measured time of the command on an idle machine: `.ci/run` in a clean clone of
main (commit e3ec516) with an empty `HOME` on the 8-core development
machine, otherwise idle (load average about 1.5 at the start): 7 min 44 s,
package installation included, exit 0; `make test` 457 s; 409 tests passed,
none failed.

The same command on commit d9636a8 with an empty `HOME`, on the 8-core
development machine while two synthesis runs loaded it (load average about 10 to 12):
15 min 55 s, package installation included, exit 0; `make test` 940 s
(the longest suite top at 940 s, the others 240 to 387 s), `formal` 98 s
(15 proved), lint and elab passing; 409 tests passed, none failed.

Earlier measured time with `formal` in the command: `.ci/run` in a clean clone of
the branch that added it (commit 6f38ef4, main merged) with an empty
`HOME`, on the 8-core development machine while other jobs loaded it (load
average 20 at the start, 13 to 39 during the run): 25 min 0 s, package
installation included, exit 0; `make test` took 1,474 s (top-level
builds of 874 s for CONFIG 1 and 1,309 s for CONFIG 0), `formal` 141 s;
385 tests passed and the one listed failure that failed
(`lsu::test_throughput_unaligned`) was accepted. On that load the whole
command is not well under 30 minutes, so `coverage` (21 to 30 min alone with
two job slots) was not added to it.

Earlier measured time: `.ci/run` in a clean clone of main (commit 1495c0a) with an
empty `HOME` on the 8-core development machine, otherwise idle: 8 min 33 s,
package installation included (`make test` 501 s with 8 job slots, the
longest suite top at 501 s); 376 tests passed and the two listed failures
failed. An earlier revision, measured in a clean clone with an empty
`HOME`, `TEST_JOBS=2` and the process held to two cores (`taskset -c 6,7`),
on the 8-core development machine while other jobs loaded it (load average
about 15), took 14 min 19 s, package installation included (Python 3.13 from
the system); `make test` took 845 s of it (the last suites to finish: top
845 s, lsu 799 s, issue 745 s), with lint and elab passing beside it; 174
tests passed and the two listed failures (`top::TestPerfAxpy`,
`lsu::test_throughput_unaligned`) failed. One suite at a time with two job
slots, top on the RTL of that run and the others on the RTL before the
history buffer was built in (`python dv/run_tests.py --suite NAME --jobs 2`) on
the same loaded machine: top 469 s (builds of 149 s and 127 s, 56
simulations, 508 s of simulation in all), issue 111 s, fma_lane 57 to 103 s,
lsu 35 to 76 s, vrf 57 s, regs 40 s, commit 33 s, cmd 21 s, common 21 s;
elab 45 s (`bash lint/run_elab.sh`); the Verilator and slang lint of one
configuration 13 s. From these, CI on the idle 8-core machine is expected to
take about 5 minutes (the longest chain is a top-level build, then its
simulations spread over the slots); the whole of `.ci/run` has not been
timed on an idle machine.

Other targets: `make test-long` (longer random runs), `make synth` (ASAP7 synthesis and timing of the main
configuration: `syn/run_units.sh` splits the elaborated `ogv_top` into its
unit modules and the glue, the flow synthesizes each on its own, three at a
time (`OGV_SYNTH_JOBS`), and OpenSTA times the glue's netlist linked with
every unit's against `syn/constraints.sdc`; results in
`build/syn/edge-units/`), `make feedthrough` (every unit's combinational
input-to-output paths against its chapter's feed-through table, both
configurations, `syn/feedthrough.sh`; it synthesizes the units first and is
not part of CI), `make pnr` (layout of the safety-monitor configuration,
with the gate-level netlist test after its synthesis), `make gls` (the
gate-level netlist test alone, in Icarus, on the netlist that
`bash syn/run_synth.sh safety` or `make pnr` left in
`build/syn/safety-ogv_top/`; test plan, Gate-level netlist test).

## Measured results

Only what was run is listed; each figure names the command that measured it.

| figure | requirement | measured | command |
|---|---|---|---|
| SymbiYosys proofs of the common cells (FIFO DEPTH 1/3/4, round-robin arbiter N 3/4/5, fixed-priority arbiter N 1/5/8, credit counter MAX 1/5/8 and INIT 2) and of the FMA addend path (PREC 53 and 24, for the mutant m01) | every proof decided and passing | 15 of 15 tasks proved, 8 s wall time (8-core machine, load average about 12) | `make formal` |
| line and branch coverage of `rtl/` (top-level CI-mode tests, 140 simulations, both configurations merged; exclusions of `dv/coverage/exclusions.txt`: bound checkers and functions called only with constant arguments or nowhere; RTL of commit c5d1af4) | 90% of lines and branches | lines 94.9% (4,347 of 4,581), branch arms 97.9% (1,782 of 1,820); per unit, lines / branches: cmd 92.6 / 95.8, commit 96.6 / 97.4, common 100 / 100, divsqrt 79.4 / 99.0, fma 98.5 / 98.9, fpu_common 95.8 / 100, issue 98.4 / 96.3, lsu 98.6 / 98.9, misc 96.6 / 96.9, pkg 42.9 (6 of 14) / no branch arm, regs 93.3 / 89.7, safety 99.2 / 100, top 100 / 100, vrf 100 / 100, wb 100 / 100; units under 90%: divsqrt, pkg (lines), regs (branches), see known issues. Earlier, RTL of commit 28aa4d8 (124 simulations): lines 94.7%, branch arms 97.7% | `make coverage` |
| test plan cover points (same runs, RTL of commit c5d1af4) | every bin hit | SystemVerilog cover properties 6 of 6 hit; scoreboard and port-monitor points 14 of 14 with every bin hit (`fma_op` 480 of 480, `fma_widen` 16 of 16, `vl_shape` 48 of 48, `tininess` 5 of 5, `illegal_rule` 15 of 15, `fence_writes_outstanding` 1 of 1); `coverage: PASS` | `make coverage` |
| mutants (`dv/mutants/mutants.tsv`: 30 one-line faults, 18 control and 12 datapath; RTL of main at 28aa4d8) | every mutant killed or proved equivalent, at most two waived | 30 of 30 run: 27 killed, 1 proved equivalent (m01, SymbiYosys proof of the FMA addend path, not eqy or mcy), 2 waived (m23, m25; reasons in the table, not proved); m17, m20, m28 killed by new or added tests, m30 by the register bench's cycle watchdog (no stop by hand). The 14 faults run in this change took about 17 min one after the other with two job slots | `make mutants` (`--ids` per group, two job slots) |
| FMA lane against SoftFloat / ml-dtypes | - | 624,923 element triples (FP64, FP32, FP16, BF16, widening FP16/BF16 with FP32 addends), 0 mismatches, 0 residue checker errors (every checker of both paths on every beat) | `make test` (suite fma_lane) |
| divide lane (`ogv_div_lane`) against SoftFloat / the exact BF16 path | - | CI mode (3,000 random elements per format and operation): 46,880 elements (FP64, FP32, FP16, BF16 division and square root, directed and random, every rounding mode), 0 mismatches; latencies FP64 32 / 29, FP32 18 / 14, FP16 11 / 8, BF16 10 / 6 (division / square root), 4 for special operands, as the chapter's table | `make test` (suite divsqrt) |
| divide lane, full volume | >= 100,000 random pairs per format and operation | 822,582 elements (100,300 to 105,905 per format and operation), 0 mismatches, same latencies (692 s; run before the reset test was added) | `python dv/tests/divsqrt/run.py --full` (`make test-long`) |
| converter (`ogv_misc_cvt`) against SoftFloat / the exact BF16 path | - | CI mode (2,000 random conversions per pair): 113,090 conversions over 48 pairs (every FP and integer type pair except integer to integer), 0 mismatches, every output 3 cycles after its input | `make test` (suite misc_cvt) |
| converter, full volume | >= 100,000 conversions per pair | 4,817,090 conversions over 48 pairs (100,088 to 100,522 per pair), 0 mismatches (629 s; run before slot 1's act_i bit was driven at random for the 64-bit pairs) | `python dv/tests/misc_cvt/run.py --full` (`make test-long`) |
| DIV class at the top level, dependent chain of single-beat instructions (both configurations) | divide chapter: a link of at most L + 10 (one pass) or 2 L + 12 (two passes) cycles | cycles per link FP64 41 / 38, FP32 27 / 23, FP16 33 / 27, BF16 31 / 23 (division / square root; = L + 9 and 2 L + 11); single instruction, s_cmd beat to response: FP64 45 / 42, FP32 31 / 27, FP16 37 / 31, BF16 35 / 27 | `make test` (top::TestPerfDivLatency) |
| FMA lane alone with the residue checkers, synthesis (slow corner, post-synthesis) | 400 MHz | 62,931 cells, 7,310 um2, setup WS +169.2 ps (normalizer residue checker; worst datapath register +200.0 ps, S1), TNS 0, hold WS +48.7 ps | `bash syn/run_synth.sh edge ogv_fma_lane` |
| FMA pipe alone (`ogv_fma_pipe`, pipe 0 of CONFIG 0: four lanes, operand stage with the forwarding select, widening spread and addend converter, lane compare, completion; own result buses looped back into its forwarding inputs; RTL of commit 8c37353), synthesis (slow corner, post-synthesis; flat-port wrapper `syn/wrap/ogv_fma_pipe_syn.sv`) | 400 MHz | 289,442 cells, 34,061 um2, setup WS +8.9 ps (S5 rounder residue check inside lane 2), TNS 0, hold WS +46.5 ps; operand-stage lane inputs +426.3 ps (flush input through the own buses' valid, the forwarding select and the widening addend converter), completion register +242.3 ps, outputs +567.6 ps (FMA pipe chapter, Timing) | `TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash syn/run_synth.sh edge ogv_fma_pipe_syn` |
| misc and convert pipe alone (`ogv_misc`, CONFIG 0 parameters, 4 lanes, with the converters' residue checks), synthesis (slow corner, post-synthesis; flat-port wrapper `syn/wrap/ogv_misc_syn.sv`; misc chapter, Timing) | 400 MHz | RTL of commit 8c37353 (four-generation scoreboard): 109,077 cells, 13,150.0 um2, setup WS +339.6 ps, TNS 0, hold WS +46.8 ps (worst path: from a register unnamed in the netlist to the shared-port read request output `rd_req_o`, 1,660.4 ps arrival; by the RTL, through the sequencer's step decode of the head instruction; worst register endpoints `acc_idx_q` +618.9 ps and the result-queue entries +619.4 ps). History, RTL of commit 7d6d804 (before the four-generation scoreboard): 104,700 cells, 12,661 um2, setup WS +380.0 ps, TNS 0, hold WS +46.9 ps (worst path: sequencer state to the shared-port read request output; worst register endpoints result-queue entries, +525.4 ps); the first revision with the checks (before a machine check's flags were zeroed): 105,713 cells, +411.9 ps, result queue +640.4 ps; 69,135 cells and +490.9 ps without the checks | `TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash syn/run_synth.sh edge ogv_misc_syn` (7d6d804: `NUM_CORES=2`) |
| FP32 FMA kernel, 8 accumulators, 1,000 instructions, CONFIG 0 (traps disabled: every FMA allocated behind an older entry saves its destination beats) | >= 15 FMAs/cycle | 15.73 FMAs/cycle (1,017 cycles; RTL of commit 0215b6a, with the save decision of the commit chapter) | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel` (top::TestPerfFmaKernel, also in `make test`) |
| the same kernel with the DZ trap enabled (every destination beat saved in the history buffer), CONFIG 0 | no target (printed) | 15.73 FMAs/cycle (1,017 cycles; also on the RTL of commit 0215b6a) | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel` (top::TestPerfFmaKernel, also in `make test`) |
| dependent FMA issue distance, CONFIG 0 | FP32/FP16/BF16 <= 6, FP64 <= 7 | 6.00 / 6.00 / 6.00 / 7.00 cycles | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_latency` (top::TestPerfFmaLatency, also in `make test`) |
| dependent MISC chain, cycles per link, CONFIG 0 | misc chapter: MVVV and SGNJX <= 4, CVT <= 7 | MVVV 4, SGNJX 4, CVT FP32 to FP32 7, CVT to an integer 7 (chains alternating two registers); in place 4, 4 and 7 | `python dv/tests/top/run.py --config 0 --tests test_perf_misc_latency` (top::TestPerfMiscLatency, also in `make test`) |
| issue unit alone, synthesis (slow corner, post-synthesis, main configuration; scoreboard and issue chapter, Timing) | 400 MHz | met. Pipe choice on thermometer codes, read counts with the FMA launches and the issue last (RTL of commit 5612914): 79,767 cells, 9,569 um2, setup WS +159.6 ps, TNS 0, hold WS +46.3 ps (worst path: write-event slot input through the generation-reuse check and the issue decision to `perf_stall_o`; worst register endpoints the read counts, +346.3 ps). Before, not met: issue register, decision from registers, pipe choice from registers (RTL of commit a90c0c7): 93,275 cells, 10,834 um2, setup WS -175.6 ps, TNS -279,188.0 ps, hold WS +46.3 ps (worst path: stage-record slot input through the pipe choice into the pipe-0 queue entries). FMA push register with the decision from `uop_i` (RTL of commit b015cd9): 80,021 cells, 9,217 um2, setup WS -2,185.4 ps, TNS -6,450,452.5 ps, hold WS +46.3 ps. Decision and FMA push in one cycle (unit file from `syn/split_units.tcl`): 75,645 cells, 8,697 um2, setup WS -2,144.5 ps, TNS -6,039,561 ps, hold WS +46.3 ps | `bash syn/run_synth.sh edge ogv_issue_syn` (one-cycle figure: `OGV_FILES=<units>/ogv_issue.v bash syn/run_synth.sh edge ogv_issue`) |
| register file alone (`ogv_vrf`, CONFIG 0: 2 banks of 4 lanes, flop arrays; per bank 3 FMA, 1 shared and 1 history read port; 32 SECDED decoders; flat-port wrapper `syn/wrap/ogv_vrf_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz | 262,917 cells, 30,061.6 um2, setup WS +1,068.3 ps, TNS 0, hold WS +48.5 ps (worst path: a read port's data register through the SECDED decoder to a shared port's `ce` output; corrected read data at 763.8 ps; register file chapter, Timing) | `bash syn/run_synth.sh edge ogv_vrf_syn` |
| writeback network alone (`ogv_wb`, CONFIG 0: 2 FMA pipes, load, divide and misc writers, 2 banks of 4 lanes; flat-port wrapper `syn/wrap/ogv_wb_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz | 5,093 cells, 616.0 um2, setup WS +781.5 ps, TNS 0, hold WS +49.9 ps (worst path: an FMA write request input through the bank grant, payload select and SECDED encoder to the bank write data output; writeback chapter, Timing) | `bash syn/run_synth.sh edge ogv_wb_syn` |
| writeback network and register file together (`ogv_wb` and `ogv_vrf` joined by the bank write ports, CONFIG 0; flat-port wrapper `syn/wrap/ogv_vrf_wb_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz | 270,480 cells, 30,773.7 um2, setup WS +1,010.4 ps, TNS 0, hold WS +49.9 ps (worst path: the flush input through the grant to the write event output); the bank write into the arrays from the flush input through grant, payload select, encoder and injection XOR: slack +1,146.0 ps (writeback chapter, Timing) | `bash syn/run_synth.sh edge ogv_vrf_wb_syn` |
| safety manager alone (`ogv_safety`, CONFIG 0, 153 residue ports; flat-port wrapper `syn/wrap/ogv_safety_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz | 8,010 cells, 822.1 um2, setup WS +1,011.1 ps, TNS 0, hold WS +52.5 ps (worst path: a residue report input through the lowest-index pick of the residue ports into the first-error register; safety manager chapter, Timing) | `bash syn/run_synth.sh edge ogv_safety_syn` |
| command front end alone (`ogv_cmd`, CONFIG 0, 16-entry command queue; flat-port wrapper `syn/wrap/ogv_cmd_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz | 20,607 cells, 2,833.9 um2, setup WS +1,395.9 ps, TNS 0, hold WS +48.2 ps (worst path: the flush input through the decode advance into the sequence number; worst between registers: queue head through the decode into the output-stage uop, +1,584.9 ps; command front end chapter, Timing) | `bash syn/run_synth.sh edge ogv_cmd_syn` |
| register block alone (`ogv_regs`, CONFIG 0, `clk` 400 MHz and `pclk` 100 MHz; flat-port wrapper `syn/wrap/ogv_regs_syn.sv`), synthesis (slow corner, post-synthesis), RTL of commit 8c37353 | 400 MHz / 100 MHz | 8,582 cells, 1,190.5 um2, setup WS +1,643.0 ps (`clk`: core status input through the read multiplexer into the reply data register) and +7,792.9 ps (`pclk`), TNS 0, hold WS +47.4 ps; the crossings are not timed (asynchronous clock groups of the SDC; register block chapter, Timing) | `bash syn/run_synth.sh edge ogv_regs_syn` |
| FP32 axpy, 100-cycle read latency, CONFIG 0 | >= 85% R beats busy | 88.7% (1,024 R beats in 1,154 cycles, first AR to last R; also on the RTL of commit 0215b6a) | `python dv/tests/top/run.py --config 0 --tests test_perf_axpy` (top::TestPerfAxpy, also in `make test`) |
| load write wait for a VRF write port, both FMA pipes saturated, CONFIG 0 | - (writeback chapter bound: at most 20 refused cycles; 16 when measured) | longest 12 refused cycles over 64 load beats (153 with the hold tied low on a copy of the RTL) | `python dv/tests/top/run.py --config 0 --tests test_wb_wait` (top::TestWbWait, also in `make test`) |
| divide and misc write wait for a VRF write port, both FMA pipes saturated, CONFIG 0 | - (writeback chapter bound: at most 20 refused cycles; 16 when measured) | longest 12 refused cycles over 32 divide beats, 12 over 32 misc beats (with the FMA sequencers' hold check tied off on a copy of the RTL the run stopped on the bound checker: divide writer refused more than 16 cycles, the bound then) | `python dv/tests/top/run.py --config 0 --tests test_wb_wait_div_misc` (top::TestWbWaitDivMisc, also in `make test`) |
| history-buffer bank alone, CONFIG 0 (128 entries, synthesis, slow corner, post-synthesis) | 400 MHz | 11,558 cells (5 `fakeregfile_128x64` macros), 2,966.9 um2, setup WS +1130.9 ps, hold WS +10.5 ps | `bash syn/run_synth.sh edge ogv_commit_hb_bank` |
| commit unit alone (`ogv_commit` with the completion queue and history buffer, CONFIG 0), synthesis (slow corner, post-synthesis; flat-port wrapper `syn/wrap/ogv_commit_syn.sv`), RTL of commit 9f6c2fc (retirement straight into the buffer banks) | 400 MHz | 55,964 cells (10 `fakeregfile_128x64` macros), 9,846.4 um2, setup WS +739.8 ps, TNS 0, hold WS +10.5 ps; worst path: the allocation's trap enables through the reservation fit check to `alloc.ready`. Into the banks: head pointer +1287.4 ps (live bits, find-first), live bits +1482.3 ps (from `lsu_wr_idle` through the retirement and the tag compare), reservation counts +904.1 ps; paths from the retirement's inputs (`lsu_wr_idle`, bus-error valid) and from the completion-queue head into the banks exist (worst +1275.9 and +1406.9 ps) | `bash syn/run_synth.sh edge ogv_commit_syn` |
| the same, RTL of commit cb8571d: the retirement's free request, release and clear registered before the banks | 400 MHz | 59,095 cells (10 `fakeregfile_128x64` macros), 9,977.7 um2, setup WS +742.8 ps, TNS 0, hold WS +10.5 ps; worst path: the same allocation path to `alloc.ready`. Into the banks: head pointer +1101.8 ps (live bits, find-first), live bits +1661.8 ps (from a history push), reservation counts +798.9 ps (from the allocation's uop); no timing path from the retirement's inputs or from the completion-queue head into any bank flop (OpenSTA `report_checks -from ... -to` on the netlist: "No paths found") | `bash syn/run_synth.sh edge ogv_commit_syn` |
| ECC error to fault level / fault interrupt | within 8 cycles | 2 / 4 cycles from the checker (both configurations) | `make test` (top::TestEccFault) |
| FMA residue checks against planted faults (each in a copy of the repository) | - | 5 of 6 faults flagged by the checkers (adder, normalizer, multiplier, aligner, rounder; the sixth, a split-mode carry kill one bit lower, changed no result and no residue in the run: by reasoning that carry is always 0); FMA lane chapter, Residue checking | `python dv/tests/fma_lane/run.py --quick` on each copy |
| residue error to fault level / fault interrupt | within 8 cycles | 2 / 4 cycles from the checker (both configurations) | `make test` (top::TestResidueFault) |
| lane-compare mismatch (injected) to fault level / fault interrupt | within 8 cycles | 2 / 4 cycles from the stimulus (the compare cycle C8 of the first pass of beat 0, eight cycles after its launch), every injected case, both configurations | `make test` (top::TestLaneCompare) |
| lane-compare test against planted faults (each in a copy of the repository, CONFIG 1) | - | 2 of 2 flagged: the written high half taken from the first pass's copy (register file against the model), the compare blind to results (MCHECK response, LC_STATUS and syndrome checks); a compare blind to flags was not planted (no test makes only the flags differ). Four-pass FP16/BF16: 3 of 3 flagged: the one-lane 16-bit compare blind to results (MCHECK response, LC_STATUS, syndrome); the 16-bit half of a pass taken from the copy bit (register file against the model); each unit written from the neighbouring element's pass with one lane (not flagged by the test as it then was, whose only register-file compare came at the end after later cases had overwritten the results; flagged once the test compared the register file after every armed case) | `python dv/tests/top/run.py --config 1 --tests test_lane_compare` on each copy |
| lane-compare random mix against a planted fault (a copy of the repository, CONFIG 1, RTL of commit 8c37353) | - | 1 of 1 flagged: LC_RESULT.PASSES saturating at 15 (`ogv_fma_lcmp`, the counter's saturation test on bits 3:0 only): `top::TestRandomMixLcmp` (seed 12) fails on LC_RESULT of LMUL 2 to 8 targets (for example 0x8040000f against 0x8040002c), while `top::TestLaneCompare` and `top::TestLaneCompare16` (LMUL 1 targets, at most 8 passes) pass on the copy | `python dv/tests/top/run.py --config 1 --tests test_lane_compare,test_lane_compare_16,test_random_mix_lcmp` on the copy |
| load control alone (`ogv_lsu_ld_ctl`: scan, burst generator, carried beats, slot table), CONFIG 0, synthesis (slow corner, post-synthesis) | 400 MHz | 50,922 cells, 6,819.8 um2, setup WS +639.8 ps (store-range input to a slot's outstanding-burst counter through the AR load decision), TNS 0, hold WS +48.3 ps | `bash syn/run_synth.sh edge ogv_lsu_ld_ctl` |
| store AXI side alone (`ogv_lsu_st_axi`: AWID per store, write order across IDs, B per ID), CONFIG 0, synthesis (slow corner, post-synthesis) | 400 MHz | 22,673 cells, 2,650.9 um2, setup WS +643.9 ps (store-range input through the AW load decision to the element-address read port), TNS 0, hold WS +50.5 ps | `bash syn/run_synth.sh edge ogv_lsu_st_axi` |
| load-store unit alone (`ogv_lsu`: load control and data path with the landing buffer, both index readers, store control with the store-data forwarding, store AXI side, MPU checks; CONFIG 0; flat-port wrapper `syn/wrap/ogv_lsu_syn.sv`; RTL of commit 8c37353), synthesis (slow corner, post-synthesis) | 400 MHz | 134,569 cells (44 macros: landing buffer 24 `fakeregfile_32x46`, store buffer 4 `fakeregfile_64x64`, element-address buffer 16 `fakeregfile_32x46`), 21,183.5 um2, setup WS +567.3 ps, TNS 0, hold WS +7.7 ps (worst path: the store index reader's queue head through the descriptor select, the index slot's written-flag select, the read request and the shared-port selection to the output `sb_st.evt_valid`, 1,432.7 ps against 2,000 ps); store-data forwarding data register +1,341.9 ps (+1,862.1 ps from the bus data inputs), its take (reader state) +875.7 ps, index readers +801.9 / +788.5 ps, worst register endpoint +650.6 ps (`ogv_lsu_st_axi`); per part in the load-store unit chapter, Timing | `bash syn/run_synth.sh edge ogv_lsu_syn` |
| load stream alone (LSU bench), CONFIG 0 | - | 91.0% aligned, 87.1% unaligned R beats busy | `make test` (lsu::test_throughput, lsu::test_throughput_unaligned) |
| store-data forwarding alone (LSU bench; the harness drives each result bus) | load-store unit chapter: data in the store buffer the cycle after the bus copy | read event in the bus cycle on each of the 5 buses (CONFIG 0) and 3 buses (CONFIG 1); completion 3 cycles after the bus copy of a store's last beat | `python dv/tests/lsu/run.py --tests test_store_fwd` |
| random FP32 LMUL-8 gather alone (LSU bench), read latency 100 / 10 cycles | no target (printed) | CONFIG 0: 0.155 / 0.968 elements per cycle (16 / 11 reads in flight); CONFIG 1: 0.039 / 0.306 (4 / 4) | `python dv/tests/lsu/run.py --tests test_gather_throughput` |
| safety-monitor configuration, synthesis (RTL of commit 88318fe: with the divide unit, before the history buffer) | 400 MHz / 100 MHz | 140,495 cells, 19,173 um2, setup WS +405.8 ps (divide lane round stage, residue check), TNS 0, hold WS +1.8 ps (post-synthesis, slow corner) | `bash syn/run_synth.sh safety` |
| safety-monitor configuration, synthesis (RTL of commit 8c37353: four-generation scoreboard, 16-bit lane compare, converter residue checks; the netlist of the gate-level test) | 400 MHz / 100 MHz | 260,865 cells, 34,800 um2, setup WS +193.0 ps (worst path: a register into the issue scoreboard's read counts `u_issue.u_sb.rdcnt`, the path the issue unit's later read-count change shortens; not re-run on that RTL), TNS 0, hold WS +1.4 ps (post-synthesis, slow corner); 2 h 24 min wall, most of it on the loaded 8-core machine | `bash syn/run_synth.sh safety` |
| safety-monitor configuration, synthesis (RTL of commit 085f92c) | 400 MHz / 100 MHz | 204,907 cells, 28,022 um2, setup WS +67.4 ps, TNS 0, hold WS +1.4 ps (post-synthesis, slow corner); 55 min wall on the loaded 8-core machine | `bash syn/run_synth.sh safety` |
| safety-monitor configuration, gate-level netlist test in Icarus (netlist of the RTL of commit 8c37353, 260,833 standard-cell instances, ASAP7 RVT cell models and the macro models of that commit, no delays) | netlist passes one top-level test; from X, every control output known after reset | both tests pass. X check: 13 of the 15 control outputs X before the first clock edge; 1,030 samples of the 15 control outputs over 64 `clk` cycles after both resets released, none X or Z. Command sequence: 10 responses and 32 stored bytes equal to the reference model; 73 cycles from the first command. Icarus compile 34 s, simulation 140 s wall (2 tests) | `make gls` (after `bash syn/run_synth.sh safety`) |
| safety-monitor configuration, gate-level netlist test in Icarus (netlist of the RTL of commit 085f92c, 204,875 standard-cell instances, ASAP7 RVT cell models and the macro models, no delays) | netlist passes one top-level test; from X, every control output known after reset | both tests pass. X check: 13 of the 15 control outputs X before the first clock edge; from the release of each reset (3 cycles of its clock) 1,030 samples of the 15 control outputs over 64 `clk` cycles, none X or Z. Command sequence (SETVL, 3 loads, MACC, vector-scalar MUL, 2 stores, GETFLAGS, FENCE): 10 responses and 32 stored bytes equal to the reference model, no payload output unknown while its valid is high; 72 cycles from the first command to the end of the check. Icarus compile 13 s, simulation 48 s wall (2 tests, 487 ns simulated) | `make gls` (after `bash syn/run_synth.sh safety`) |
| safety-monitor configuration, layout unit by unit | routed, 0 DRC, no negative slack WC/BC | units ogv_perf, ogv_safety, ogv_wb, ogv_regs, ogv_cmd: routed, 0 DRC, positive setup and hold slack at WC and BC; ogv_vrf, ogv_commit, ogv_lsu, ogv_fma_pipe, ogv_issue not finished when the run was last read (that run used an earlier revision of the RTL) | `make pnr` |
| divide lane core alone, synthesis (slow corner, post-synthesis) | 400 MHz | 16,645 cells, 1,956 um2, setup WS +367.9 ps (check cycle: the residue error bit of half 0, from the quotient register), TNS 0, hold WS +48.0 ps (rounders through the one `ogv_fp_round` module with `REG_CHK = 1`); the same figures again on the RTL of commit 8c37353 (`TMPDIR=/tmp nice -n 10 env NUM_CORES=1`); an earlier revision, with `ogv_fp_round_reg` (not re-run on the revision just before this change): 17,199 cells, +397.3 ps (unpack stage), the check cycle's residue error bit +425.3 ps (13,893 cells and +357.4 ps with the rounders' checks unconnected, -291.2 ps with them in the round stage) | `nice -n 10 env NUM_CORES=2 bash syn/run_synth.sh edge ogv_div_lane` |
| divide and square-root unit alone (`ogv_divsqrt`: unit queue, sequencer, 4 lane cores, completion and fault report; CONFIG 0; flat-port wrapper `syn/wrap/ogv_divsqrt_syn.sv`; RTL of commit 8c37353), synthesis (slow corner, post-synthesis; divide and square root chapter, Timing) | 400 MHz | 81,921 cells, 9,871.7 um2, setup WS +239.4 ps, TNS 0, hold WS +46.2 ps (worst paths: the four lanes' check cycles, from the quotient register through the recurrence residue check to the error bit of half 0, +239.4 to +278.1 ps; sequencer: input to output +886.2 ps, register to `wr_wdata_o` +774.9 ps) | `TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash syn/run_synth.sh edge ogv_divsqrt_syn` |
| main configuration, synthesis (RTL of commit 8c37353: four-generation scoreboard, divide, misc, residue, lane-compare and indexed-access changes; hierarchical synthesis, `SYNTH_HIERARCHICAL` of `syn/config.mk`) | 400 MHz | not met. 1,736,153 cells including submodules, 214,497.5 um2, setup WS -697.0 ps, TNS -5,171,693.5 ps, hold WS +7.7 ps (post-synthesis, slow corner). Worst path, one cycle across five units: a load-data token register (`u_lsu.u_ld_data`) through the load writer's bank grant (`u_wb`), the scoreboard's write event (`u_issue.u_sb`), the issue decision and the issue register's ready (`u_issue`, `u_issue.u_dec`) into the front end's dequeue, command-queue count and sequence number (`u_cmd`, 3,177.9 ps arrival against 2,480.9 ps required); the next four endpoints are the same chain into `u_cmd.u_cmdq.count_o` and `seq_q`. Yosys 3 h 03 min plus 35 min of reading, on the loaded 8-core machine; the timing run (`syn/sta.tcl` through the flow's `run` target on the same netlist) about 6 min | `make synth` |
| main configuration, synthesis (RTL of commit c5606a2: history buffer in, before the divide, misc, residue, lane-compare and indexed-access changes) | 400 MHz | 848,752 cells, 107,322 um2, setup WS -438.2 ps, TNS -270,106.5 ps, hold WS -1.9 ps (post-synthesis, slow corner; not met: see known issues) | `make synth` |
| units of `ogv_top` synthesized from the split of the elaborated top (`syn/run_units.sh`, each unit as elaborated in the top level with its `<interface>.<signal>` ports, flat; timed alone with `syn/constraints.sdc`, slow corner, post-synthesis), RTL of commit 6ab273f | every unit alone >= 250 ps setup slack (architecture chapter, Timing between units) | main configuration: `ogv_cmd` 20,623 cells, setup WS +1,380.7 ps, hold WS +46.3 ps; `ogv_regs` 8,659 cells, +1,648.4 / +47.4 ps; `ogv_safety` 8,309 cells, +1,018.7 / +59.8 ps; `ogv_wb` 4,463 cells, +852.1 / +49.9 ps; `ogv_perf` 755 cells, +1,684.8 / +58.0 ps. Safety-monitor configuration: `ogv_fma_pipe` 78,778 cells, +308.2 / +47.9 ps; `ogv_cmd` 7,557 cells, +1,318.1 / +48.2 ps; `ogv_regs` 4,280 cells, +1,571.7 / +47.6 ps; `ogv_safety` 2,224 cells, +1,431.7 / +49.4 ps; `ogv_wb` 1,458 cells, +930.0 / +49.9 ps; `ogv_perf` 735 cells, +1,690.4 / +57.9 ps. The other units were not synthesized this way (known issues) | `OGV_UNITS="ogv_perf ogv_wb ogv_regs ogv_safety ogv_cmd" bash syn/run_units.sh edge` (and `safety`); the FMA pipe from `bash syn/run_units.sh safety` |
| feed-through check (`syn/feedthrough.sh`: OpenSTA on each unit's netlist, every input-to-output path against the chapter's table), RTL of commit 6ab273f | no unlisted feed-through, no budget exceeded | `ogv_cmd`, `ogv_wb`, `ogv_safety`, `ogv_regs`, `ogv_perf` in both configurations: every path listed and within its budget (command front end 2 paths, writeback network 271 paths in the main and 238 in the safety-monitor configuration, the others none). The other units and the whole `ogv_top` not checked (known issues) | `OGV_UNITS="ogv_perf ogv_wb ogv_regs ogv_safety ogv_cmd" bash syn/feedthrough.sh edge safety` (PASS, 14 min wall on the loaded machine with the units already synthesized) |

## Known issues

Tests named as `suite::test` in the list "Failing tests" below fail today
and are expected to fail until the entry is resolved; `make test` accepts
them and fails on any other failure. Tests named in the other lists of this
section pass and are not accepted as failures.

Failing tests:
- None: every test of `make test` passes.

Features of the specification that this build does not contain:
- Divide and square root commands are not FMA-pipe commands: they never
  take the lane-compare diagnostic.
- Divide lane: the injection of a half (SAF_INJECT pipe 3, block BLK_DIV)
  flips the recurrence check and the rounder check of that half at once and
  the fault report names BLK_DIV for both, so an injection test cannot show
  which of the two checks fired; the rounder check's own firing was seen
  only in a probe, not in a test of the suite: in a copy with the
  recurrence check's injection removed, the lane bench's residue test
  (expected cycle moved by one) saw each of its 98 injections as
  one pulse on the injected half; with the rounders' injection removed too,
  it saw none and failed. The lane's `res_err_o` pulses one cycle after
  `out_valid_o` rises (divide and square root chapter, Residue check); the
  lane bench's residue test expects it there.
- Clock gating of idle pipes: `test_en_i` has no consumer.
- Mutants (`make mutants`, not in CI): two survivors are waived, the
  most the sign-off section allows, each argued from the code and not
  proved by eqy or mcy: m23 (`ogv_divsqrt`: the beat counter and pass bit
  cleared one cycle late, differing only in the idle state where every
  use is gated) and m25 (`ogv_cmd`: a front-end watchdog MCHECK uop keeps
  the previous result field, which commit never reads for an MCHECK
  entry). m01 (`ogv_fma_align`: the sticky extension's bit 0 cleared)
  survives the CI-mode FMA lane bench and is proved equivalent by a
  SymbiYosys proof of the addend path (`dv/formal/fma_align`), not by
  eqy or mcy; that the aligner's second-stage residue check ignores the
  extension of a far addend is read from the code, not proved. The
  mutant results are those of the RTL of main at 28aa4d8, except the ten
  mutants whose files changed after it (commit unit m17, m24, m26, m29;
  divide lane m02, m04, m07; converter slot m09; misc pipe m19; load AR
  path m21), run again on the RTL of commit c2e1e82 (`python
  dv/mutants/run_mutants.py --ids ...`: 10 of 10 killed). The issue-unit,
  LSU control and common-cell files that changed hold no mutant.

Weaknesses found by tests, probes and review:
- `lsu::test_random` checks that the memory returned a write response out
  of order but leaves it to the random 0 to 8 cycle hold, as
  `top::TestLdstUnit` did before: with the two outstanding writes of
  CONFIG 1 a seed could see none (by reasoning, not observed; the memory's
  `hold_next_b` could make it certain). `top::TestLdstUnit` guarantees one
  overtaken write response per run, on its last group of disjoint one-beat
  stores only; overlapping or multi-burst stores are reordered only by the
  random hold.
- Units under 90% line or branch coverage (`make coverage`, RTL of commits
  28aa4d8 and c5d1af4, the same units and figures; the whole of `rtl/` meets
  the 90%): divsqrt 79.4% of lines, pkg
  42.9% of lines (6 of 14), regs 89.7% of branch arms. In divsqrt and pkg
  the lines never counted are `case` items whose statement is a `return`
  in functions called at run time with signals (`ogv_div_tab_pkg`
  `qds_thr` and `sqrt_start`, `ogv_div_pkg` `div_digits` and
  `sqrt_digits`, `ogv_div_res_chk` `rot15`, `ogv_pkg` `fmt_exp_w` and
  `fmt_man_w`; the same in `ogv_cmd_pkg` `frame_scalars`, `ogv_fpu_pkg`,
  `ogv_issue_pkg`, `ogv_lsu_pkg` `acc_len` and `esz_log2`, `ogv_misc_pkg`),
  so they are not excluded. The top suite runs these items (for example
  every format is divided and square-rooted, and every FMA frame passes
  `frame_scalars`' FMA item), yet Verilator 5.052 counts none of them,
  while `case` items that assign (`ogv_lsu_pkg` `elem_of`, on the same
  SEW input as `esz_log2`) are counted: by this observation Verilator does
  not count a `case` item's `return` line. Not checked on a reduced
  example. Without these items divsqrt has 460 of 463 lines. In regs the
  arms never taken are the AXI_ATTR register's byte-strobe writes and an
  MPU register's `default` offset (`ogv_regs_file` lines 135 to 158) and
  the `else` arms of the AXI4-Lite response states (`ogv_regs_axil` lines
  100 and 112: no test holds BREADY or RREADY low); the lines never
  reached also hold reads of the shadowed AXI timeout, AXI_ATTR and
  performance registers (`ogv_regs_file` lines 332 to 355); no top-level
  test writes AXI_ATTR or reads those registers.
- Formal proofs without a concurrent twin run in Verilator (test plan,
  Formal proofs): the proofs' induction invariants on internal pointers
  (`a_rptr_range`, `a_wptr_range`, `a_ptr_count`, `a_trk_*`, `a_ptr_range`,
  `a_fair_inv`) are proof aids with no checker twin. The fixed-priority
  arbiter's concurrent twins run only in the common suite's arbiter
  harness, where a clock is at hand; in the design's instances (issue,
  history buffer, safety manager, inside the round-robin arbiter) the bound
  checker keeps them as deferred immediate assertions, as the cell has no
  clock.
- A cycle watchdog (`dv/tests/cycle_watchdog.py`: a test still running
  after a bound number of clock cycles fails) is in the register bench
  (20,000 `pclk` cycles per test); the top-level bench (`max_cycles`) and
  the commit bench have their own bounds. The cmd, vrf, issue, lsu,
  common, divsqrt, misc_cvt and fma_lane benches were not checked for one
  in this change: a hang there may still need a stop from outside.
- The gate-level netlist test (`make gls`) runs without delays (the cells'
  specify blocks unused) on the netlist before placement (no clock tree,
  no layout buffering): it checks function and reset, not timing, and the
  laid-out netlist is not simulated. With zero delays it relies on Icarus
  applying the cells' UDP outputs after the processes woken by the same
  clock edge (the macro models' `always_ff` blocks), as a probe of one
  flip-flop feeding a macro's write enable showed. It runs one command
  sequence (SETVL, loads, FMA, stores, GETFLAGS, FENCE): no trap, DIV,
  MISC, register access or error path on the netlist. It has been run on
  the netlists of the RTL of commits 085f92c and 8c37353 (the second with
  the four-generation scoreboard and the 16-bit lane-compare diagnostic),
  not on a netlist of the later RTL (issue-unit timing change, machine-check
  restore, shared macro-model bodies); the call from `make pnr` has not been
  run.
- The macro simulation models keep each macro's module name and pins
  around one model of the macro body (`ogv_fakeram7_model`,
  `ogv_fakeregfile_model`), one hierarchy level more than the flat models
  had. The gate-level test, whose zero-delay run relies on Icarus applying
  the cells' outputs after the macro models' clocked blocks, has not been
  run with them; a probe in Icarus (ASAP7 `DFFHQNx1` cells driving the
  enables, 16 addresses and 3 or 4 data bits of `fakeregfile_32x46` and of
  `fakeram7_64x21` with random values, 4,000 cycles each) gave the same
  read data and memory contents with the flat and the new models.
- The LSU bench's model (`dv/tests/lsu/lsu_env.py`, `Model`) moves each
  element as a byte slice of its memory image at the address modulo the
  image size: an element that straddles the end of the image (an
  unaligned unit-stride element at the wrap) would grow the image instead
  of wrapping. Found by reading; whether any test creates such an element
  was not checked.
- Store-data forwarding: a bus copy that arrives in a cycle the index
  reader of an indexed store is granted the store's read port is not taken
  (one read event per cycle); the beat then comes from a later copy or the
  VRF. That case is arranged by no test (load-store unit chapter,
  Verification).
- The load-store unit is timed alone (`bash syn/run_synth.sh edge
  ogv_lsu_syn`, load-store unit chapter, Timing) against the flow's I/O
  budget of 20% of the period on every port, not with its neighbours. Its
  read events (`sb_ld.evt_*`, `sb_st.evt_*`) leave at up to 1,432.7 ps and
  `st_rd.req` at 1,344.4 ps, while the issue unit's run takes the read
  events as inputs at 500 ps; the register file grants a shared read port
  in the request cycle, and the grant feeds the LSU's take and read events
  in the same cycle (about 220 ps to the event outputs). The chain from the
  LSU's shared-port request through the register file's arbiter and the
  LSU's take to the scoreboard's read counts has not been timed: only a
  synthesis of the whole top would time it.
- Loads are written to the register file in program order; their wait for a
  VRF write port is bounded (20 refused cycles, shared with the divide and
  misc writers; 16 before the four-pass lane-compare diagnostic of
  FP16/BF16, whose beats write 14 cycles after their first pass, raised the
  FMA drain from 10 to 14 cycles: a diagnosed 16-bit first pass could be
  held back instead while the bank's arbitrated writers are refused, which
  would keep 16, but that is not built), their wait for the scoreboard (older readers and writers of
  the beat) is not part of that bound. The bound is checked by assertion only
  in the whole unit (top-level tests): the register-file bench drives the FMA
  write ports without the bank hold.
- An FMA uop issues only when every FMA pipe queue has room, so one full
  queue stalls issue even when the other pipe could take the uop; with two
  pipes, while the push register holds an FMA uop, every queue needs two
  free entries (its pipe is chosen only in the push cycle).
- Misc and convert pipe: the scoreboard does not reserve its writes at a
  fixed latency as it does for the FMA pipes; the pipe checks WAW and WAR at
  write time (like the load path), so its latency is fixed only while its
  write is not held back.
- The divide unit runs one destination beat at a time: the source reads of
  beat j + 1 wait for the write of beat j, so a beat costs the lane latency
  plus 7 cycles (divide and square root chapter, Latency). No throughput is
  specified for the class; overlapping the reads with the recurrence would
  save about a fifth of an FP32 beat.
- Machine-check restore (commit chapter, Machine checks): with traps
  disabled, FMA kernels now reserve history-buffer entries (every
  instruction allocated behind an older entry saves its writes); the FP32
  kernel keeps 15.73 FMAs/cycle, but LMUL-8 streams can stall issue on the
  buffer's fit check (back-pressure, never overflow), which no test
  measures. An uncorrectable word found by the restore after a machine check
  can be reported a second time when the machine-checked instruction had
  saved that same damaged word; no test arranges that case.
- The FMA residue checks do not cover the exponent, sign and special-result
  logic, a far addend's alignment (sticky bit only), the adder, LZA and
  normalizer on beats with a special result, the rounder's exponent rounding
  and packing, the result multiplexers after the rounders or the pipe's
  operand and hold registers (FMA lane chapter, Residue checking). The LZA
  check is a leading-one position check, not a residue.
- The converter residue checks do not cover: in the integer-to-FP path the
  two's complement negation of a negative source, a leading-zero count too
  small (the leading one left below the top), the exponent and the sticky
  OR; in the FP-to-integer path the guard and sticky OR trees, the rounding
  decision, the range comparison (its own magnitude adder) and the
  saturation multiplexer (a saturated result is not checked for its
  increment); the rounder's exponent, overflow, packing and special-result
  multiplexers; the short operations of the misc pipe have no residue check
  (misc and convert pipe chapter, Residue checking). The converter
  injection was exercised only in probes, not in the suite: a stand-alone
  SystemVerilog bench of `ogv_misc_cvt` (one arming per block and slot gave
  one `res_err_o` pulse with `out_valid_o` and one `chk_err_o` pulse of that
  checker a cycle later), and a top-level probe in both configurations
  (SAF_INJECT into blocks 7, 10 and 11 at lane 0 slot 0 and at the last lane
  slot 1 before a CVT FP32 to FP32, int32 to FP32 or FP32 to int32: MCHECK
  RESIDUE with zero flags, SAF_SYND bit 0, SAF_FIRST as written, SAF_CNT(0)
  and SAF_RCNT(block) 1, fault level 2). The suite has no test of the
  convert checks yet, and no test of an injected convert check in the
  cycle of a flush.
- The residue logic takes the lane from 42,679 to 62,931 cells and its worst
  setup slack from +351.3 ps to +169.2 ps (a residue checker; the worst
  datapath register is at +200.0 ps) in the stand-alone lane synthesis.
- Divide unit and misc and convert pipe are timed alone only
  (`bash syn/run_synth.sh edge ogv_divsqrt_syn`, `... edge ogv_misc_syn`,
  RTL of commit 8c37353): both meet 400 MHz (setup WS +239.4 ps and
  +339.6 ps) with the SDC's 20% I/O budgets on every port; neither has been
  timed inside the whole design on this RTL. The misc pipe's shared-port
  read request `rd_req_o` leaves the unit at 1,660.4 ps; the register file
  grants in the request cycle, and the pipe uses the grant in that cycle
  (up to 325.5 ps into its registers, 63.6 ps to its read event, which the
  scoreboard counts in the same cycle), so request, arbitration and grant
  form one path across units that the unit runs split at the budgets: by
  these figures about 500 ps remain for the register file's slot decode and
  arbitration before placement, and less for the scoreboard's count of the
  read event (misc chapter, Timing). The divide unit's request arrives at
  998.9 ps at worst (from the scoreboard input at its 500 ps budget).
- The divide unit's tightest path is the lanes' check cycle (recurrence
  residue check into the error bit): +239.4 ps inside the unit against
  +367.9 ps in the lane synthesized alone on the same RTL (the larger
  netlist maps the same residue trees into a longer chain), about 10% of
  the period before placement and wiring (divide and square root chapter,
  Timing).
- `make synth` (main configuration unit by unit, `syn/run_units.sh`) has
  not been run end to end: on the loaded 8-core machine (load average 22 to
  29) the elaboration of `ogv_top` took 62 min, and only the command front
  end, register block, safety manager, writeback network and performance
  counters were synthesized in the main configuration (5 to 10 min each);
  the FMA pipes, register file, load-store unit, misc pipe, divide unit,
  issue and commit units were not, so the whole-design timing of the main
  configuration was not run and its figures above (RTL of 8c37353) stand.
  In the safety-monitor configuration the glue and every unit except the
  issue unit, load-store unit, misc pipe, divide unit, commit unit and
  register file were synthesized (the issue unit was still in ABC after
  80 min); the linking of the whole design was checked on those netlists
  with the six missing units as empty modules (OpenSTA linked 95,084
  instances, 83 crossing paths bounded, none unbounded), which is a check of
  the script, not a timing figure. Skipping SAT resource sharing (`synth
  -noshare`) was not measured: in the units synthesized, ABC took 55 to 81%
  of Yosys's time.
- `make feedthrough` fails today: the chapters of the issue, commit, register
  file, misc, divide, load-store and FMA pipe units have no feed-through
  table yet, and the top level's port-to-port table (`ogv_top`) is not
  measured; the check ran only on the five units listed in the measured
  results (and, outside the script, on the safety-monitor FMA pipe, whose
  16 paths have no table yet).
- Main configuration misses 400 MHz after synthesis (`make synth`), listed
  as a miss after two attempts at the whole design:
  - RTL of commit 8c37353 (hierarchical synthesis): setup WS -697.0 ps, TNS
    -5,171,693.5 ps, 1,736,153 cells. The worst path crosses five units in
    one cycle: the load data path's token register (`u_lsu.u_ld_data`),
    the load writer's bank grant (`u_wb`), the scoreboard's write event
    (`u_issue.u_sb`), the issue decision and the issue register's ready
    (`u_issue`, `u_issue.u_dec`), and the front end's dequeue into its
    command-queue count and sequence number (`u_cmd`). The ready of the
    front end's uop depends in the same cycle on this cycle's VRF write
    grants; a registered write event into the scoreboard, or a skid
    register between the front end's output stage and the issue register,
    would cut it. Neither is built. Only the five worst endpoints were
    reported (all on that chain); the other failing paths of this netlist
    were not listed.
  - RTL of commit c5606a2 (flat synthesis, before those units changed):
    setup WS -438.2 ps, TNS -270,106.5 ps. Its worst paths were the issue
    decision into `u_issue.load_q` and the history buffer's head pointer;
    both were restructured afterwards (issue register ahead of the
    decision; the retirement's free, release and clear registered).
  - The issue-unit change after 8c37353 (pipe choice on thermometer codes,
    read counts as one signed change; the unit alone +159.6 ps) and the
    machine-check restore have not been synthesized in the whole design: a
    `make synth` of commit 9b195ed was stopped in Yosys's ABC step (module
    66 of about 665) when this build was closed. The issue unit alone still
    has the write-event-to-ready path (its worst path ends at
    `perf_stall_o` and `uop_i.ready`), so the cross-unit chain above is
    expected to remain.
  - The figures are post-synthesis (no placement or wires), and the hold
    figure has no clock tree. Flat synthesis of the whole design was
    replaced by hierarchical synthesis because Yosys's SAT resource sharing
    pass had not ended after 75 minutes (`syn/config.mk`); nothing is
    optimized across the kept module boundaries, so the cell count is about
    twice the flat figure of c5606a2 (848,752 cells).
- Issue unit alone (`bash syn/run_synth.sh edge ogv_issue_syn`, scoreboard
  and issue chapter, Timing) meets 400 MHz after synthesis (RTL of commit
  5612914: setup WS +159.6 ps, TNS 0; RTL of commit a90c0c7: -175.6 ps),
  but only post-synthesis, with no placement or wires, and with the
  wrapper's 20% port budgets standing for the neighbouring units. Its worst
  paths end at the outputs `perf_stall_o` (+159.6 ps), `lc_take_o` and
  `uop_i.ready` after a buffer chain of the issue signal's fan-out, so
  placement may change them. The synthesis of the RTL just before the change
  (commit 8c37353) was stopped unfinished (69 minutes, in ABC, on the loaded
  machine): that RTL's figure was not measured. The unit has not been laid
  out, and the whole design with this RTL has not been synthesized.
- Pipe choice: the two pipes' start estimates are rounded to opposite
  parities (bank phase), so they never tie, and the chapter's tie rules
  (fewer queued lane cycles, then pipe 0) never apply; found by reasoning
  while proving the thermometer-code pipe choice equivalent to the logic it
  replaced, not by a test.
- Pipe choice: the half-result offset of a record (d - 4) appears unable to
  change which pipe is chosen (a record's offset in its own pipe stays below
  its offset in the other pipe, whose estimate has the opposite parity): a
  copy with the offset changed to d - 3 was not told apart by the
  equivalence miter of the pipe choice; by reasoning, no test covers it.
- Widening FMA: the addend format select lowers the lane's worst S1 slack
  from +475.9 ps to +351.3 ps (still met); the pipe operand stage with the
  16-to-32-bit addend converter meets in the pipe alone (+426.3 ps,
  post-synthesis, `bash syn/run_synth.sh edge ogv_fma_pipe_syn`, RTL of
  commit 8c37353).
- FMA pipe alone (`bash syn/run_synth.sh edge ogv_fma_pipe_syn`, RTL of
  commit 8c37353) meets 400 MHz after synthesis only, with +8.9 ps at its
  worst path, the S5 rounder and normalizer residue checks inside the lanes
  (+8.9 to +37.2 ps in the four lanes; the lane alone has +169.2 ps on the
  same logic): placement and wires may use up that margin, and no layout of
  the pipe was run. The VRF side of the operand stage (RAM read, SECDED
  decode, bank select, in `ogv_vrf`), `ctl.flush` and the other pipe's
  buses are input ports with the 20% budget (500 ps); the operand stage
  meets in the whole unit only if the VRF read data arrive within about
  1,145 ps (+645.3 ps from the VRF data ports), which the whole top has not
  been synthesized to show (FMA pipe chapter, Timing). The wrapper is only
  format-checked by `make lint`, as the other synthesis wrappers.
- `top::TestPerfStall` compares PERF_STALL with a stall count the test
  takes from two internal handshakes of the design (the front end's uop
  into the issue register, the allocation out of it), following the issue
  chapter's definition of a stall cycle; only its bounds (at least 15
  stalls for 16 dependent FP64 MACCs, fewer than PERF_CYCLES) come from the
  specification alone, so a wrong handshake would move both counts.
- `top::TestStoreFwd` sends its commands without pauses on `s_cmd`: the
  chapter's cycle relation assumes the store's data reader already waits for
  the beat, and with the random pauses (probability 0.2 per cycle) three
  pause cycles between an MVVV and its store (seed 12, CONFIG 1) decided the
  store one cycle after the misc result reached its queue head, which the
  relation does not cover (traced: front end and issue register take 3
  cycles from each frame's last beat to its decision; no cycle is lost in
  the RTL). Forwarding under command-stream pauses is exercised by the
  random mixes, whose stores are checked against the model but not timed.
- A lost AXI read or write response holds its load slot or store entry until
  reset (the AXI timeout reports it).
- A bus beat holding a byte the MPU forbids is never read, so a read error in
  that beat on a lower, permitted element is reported as the permission
  fault.
- Gathers and scatters issue one AXI request per element and never merge
  elements of one bus beat: a gather's rate is bounded by the read credits
  (about `nrd_out / latency` elements per cycle: 0.155 at a 100-cycle
  latency in CONFIG 0).
- The random mix programs no MPU region, so an MPU fault racing a read error
  inside one gather is covered by directed tests only (`top::TestGather`, the
  LSU bench's `test_gather_faults`); the mix races read errors against
  misaligned elements.
- An uncorrectable error in an index beat is reported (MCHECK ECC_UE) only
  when the beat is read before the instruction completes; a gather or scatter
  that faults earlier completes with its access fault.
- The carried boundary beat of consecutive unit-stride loads (LSU chapter,
  Loads) serves two streams and eight claimed beats in flight; a third
  interleaved unaligned stream reads the shared beat again. Its lookup on
  the AR load path and the read stage's carried-beat multiplexer in
  `ogv_lsu_ld_data` are timed in the whole unit (`bash syn/run_synth.sh
  edge ogv_lsu_syn`: +822.0 ps in the carried beats, +1,542.3 ps through
  the multiplexer; load-store unit chapter, Timing). Its
  store-acknowledge rule is tested by `lsu::test_carry_order` only (the
  other memories read at R time, so a stale carried beat would not show
  there).
- The long seeds of the top suite have been run in part only. On the RTL
  of commit 6bbf880 (no RTL change to d057a97), `python
  dv/tests/top/run.py --long --config N --reuse-build --jobs 1 --tests
  test_random_mix,test_random_mix_div_misc,test_random_mix_notrap,
  test_random_mix_lcmp,test_ldst_unit,test_fma_fp32,test_fma_fp64,
  test_div_fp,test_misc_cvt_fp,test_misc_cvt_int` for CONFIG 0 and 1 side
  by side, stopped after 40 min (the CONFIG 0 build, 1,903 s, before it;
  8-core machine at a load average of 10 to 17) ran 41 of the 400
  random-test simulations of `run.py --long`: CONFIG 0 seed 11 (all ten
  tests) and seed 21 (`test_random_mix`, `test_random_mix_div_misc`),
  CONFIG 1 seeds 12 and 22 (all ten) and 32 (all but
  `test_misc_cvt_int`). 40 passed; `top::TestLdstUnit` failed on
  CONFIG 1 seed 32: its check that the memory returned a write response out
  of order found none (a stimulus weakness; every response and the memory
  matched the model). The test now holds one write response until a younger
  one of another AWID has overtaken it (test plan, Memory order) and passes
  on that seed with `--long` and on 10 more seeds per configuration. The 2,000-command mixes took 160 to
  587 s in CONFIG 0 and 57 to 253 s in CONFIG 1; `test_random_mix` took
  118 and 131 traps (CONFIG 0) and 120 to 128 (CONFIG 1), each followed by
  a register-file comparison. Not run: seeds 31 to 201 and 42 to 202,
  the rest of seed 21 and `test_misc_cvt_int` on seed 32, and the
  non-random tests that `--long` runs once (they run as in `make test`).
  Earlier the random mix with gathers and scatters had been run on seeds
  41 and 42 (2,000 commands).
- A corrected VRF error is reported on every read of the word; corrected
  data is not written back.
- The VRF macros' behaviour on a read and a write of the same address in one
  cycle is assumed to return the old word (safety-monitor configuration).
- The register file, writeback network, command front end, safety
  manager and register block each meet 400 MHz alone after synthesis
  (results table, RTL of commit 8c37353), against the SDC's budget of 20%
  of the period on every port; the paths they share with their neighbours
  are timed together only for the bank write (`ogv_vrf_wb_syn`: writeback
  network and register file, from the writers' inputs at 500 ps into the
  arrays, slack +1,146.0 ps). The writers' registers in front of the write
  request, the round trip of a shared read port's request and grant
  between a client and the register file's arbiter, and the FMA operand
  stage behind the VRF read data (763.8 ps after the clock) are timed in
  no unit run; only a synthesis of the whole design covers them. The
  figures are post-synthesis, without placement or wires.
- Layout is checked unit by unit, each against its own I/O budget of 20% of
  the period; the paths between units are not laid out together.
- The history-buffer bench (`dv/tests/commit/run_hb.py`) checks the
  commit chapter's rules (reservation per bank, restore order and words,
  flush-cycle push, the restore of the younger entries on an MCHECK;
  `commit_hb_free`, `commit_hb_full` and `commit_hb_mcheck` predict save
  bits from the save decision: the instruction may trap, or the completion
  queue holds an entry in the allocation cycle, an entry retiring in that
  cycle counting; the bench takes the retirement cycle from the registered
  `ctl.commit_valid` pulse, so a retirement without one (TRAP, MCHECK,
  FLUSHED) whose response comes after the allocation leaves the bit
  unpredicted and unchecked); it does not model the exact cycle of each
  `alloc.ready` change. Its uops are FMAs, loads, stores, CLRTRAP and
  FLUSHED shortcuts: the reservations of DIV and MISC writers are not
  exercised by it. On an MCHECK it accepts any of the machine-checked
  instruction's own entries restored or left out (its destination is
  unspecified), in their youngest-first place. Two faults planted in a copy of the history buffer (entries never
  freed; reservation check off) were each caught by it. `commit_hb_odd`
  offers allocations only in settled states (it waits up to 40 cycles for
  each), so the one-cycle delay of freeing and release is not checked to
  the cycle.
- An uncorrectable word found by a restore is tested at the top level only
  for the trapping FMA's own destination (an FMA reports after its last
  write, so the damaged word is always saved); a damaged word overwritten by
  a younger FLUSHED writer depends on timing and is not arranged. After a
  machine check, such a word in a younger writer's saved old value is
  tested in the history-buffer bench only (`commit_hb_mcheck`: one `hb_ue`
  report, the MCHECK keeps its cause).
- A machine check on a store cannot be applied after the fact by the
  scoreboard (its memory writes are not undone); the tests arrange every
  machine check of a store in advance.
- The top-level fault-latency figures (`top::TestEccFault`,
  `top::TestResidueFault`) start at the stimulus as the testbench places it:
  the first granted VRF read of the corrupted slot after the injection was
  applied, plus the VRF's read-to-decode cycle, and the first FMA-pipe VRF
  read after arming plus the block's stage depth. Both starts are read from
  the design's read ports (upstream of the checkers); the residue start
  assumes the flip lands on the FMA's first beat (a later beat would add to
  the figure, not hide a delay). The flush-cycle sweep of
  `top::TestResidueFault` still places the check cycle one cycle before the
  safety manager's residue report. `top::TestLaneCompare` starts at the
  first FMA-pipe VRF read after arming plus the eight cycles to the
  writeback stage, where the compare runs; it assumes the flip lands on the
  first pass of beat 0 (which SAF_FIRST confirms: BLOCK 0, SUB 0).
- Verilator is two-state: the `$isunknown` checks of the protocol checkers
  cannot fire in these runs.
- History buffer: only one buffer bank has been synthesized and timed
  alone (post-synthesis, measured results); the allocation-time fit check
  on the issue-to-commit ready path and the commit unit with both banks
  have not been timed; the VRF's fifth (history) read port has been timed
  only in the register file alone (main configuration, flop arrays: write
  address to its read register, slack +1,471.7 ps), not with the macros of
  the safety-monitor configuration. The history read in the safety-monitor
  configuration relies on the same old-word assumption as the VRF macros.
- A watchdog expiry of a front-end stall completes the command MCHECK only
  when its uop is held in the front end's output stage; a command whose
  frame is still incomplete (scalar beats missing) gets the fault report
  and no response until its frame completes.
- Lane-compare diagnostic: the lane-input swizzle adds a 2:1 multiplexer
  at the end of the FMA operand stage, the merge of the passes a 2:1
  multiplexer per 16-bit unit at C7 and C8, and the pair compare sits at
  the writeback stage; they have been timed only in the FMA pipe alone
  (post-synthesis: operand stage +426.3 ps, pair compare +1,141.3 ps; FMA
  pipe chapter, Timing). The compare covers the
  pair's lane results and flags at the writeback stage, not the operand
  stage, the hold registers, the merge hold of the earlier passes or the
  tail merge after it (a fault there is common to both copies). The compare also runs on lanes wholly past VL (both copies
  have the same inputs). The data injection acts on the result at the
  writeback stage, so it does not exercise a fault inside a lane.
- Lane-compare diagnostic in traffic: `top::TestRandomMixLcmp` arms it at
  random points of the random mix (FMAs of every format, widening FP16/BF16,
  loads, stores, gathers, scatters, DIV, MISC), with a TARGET 3 flip on
  about one target in four. Before each arming it waits until the FMA
  command before the arming point has been allocated at issue (it counts
  the `alloc` handshake of `ogv_top`, an internal signal; a count that
  does not match the commands sent fails the test) and until the last
  diagnostic's registers have been read, so diagnostics never overlap and
  arming while one runs (ignored, registers chapter) is tested by no test.
  Older commands are in flight at only some of the armings, and widening
  targets are few: on seeds 11, 21, 31, 41, 51 (CONFIG 0) and 12 to 52
  (CONFIG 1), `python dv/tests/top/run.py --config N --seed S --tests
  test_random_mix_lcmp` on the RTL of commit 8c37353, older FMA responses
  were outstanding at 27 of 84 armings in CONFIG 0 and 3 of 96 in CONFIG 1,
  with 3 and 9 widening targets and 21 and 17 injected mismatches. The mix
  has no trap enables and no read errors: a diagnosed instruction with a
  trapping element is tested by no test, one flushed by an older trap only
  by `top::TestLaneCompare`. Every flip lands on the first pass of beat 0
  (a mismatch on a later beat or pass is not arranged); the fault latency
  is measured by the directed lane-compare tests only. The dependent
  distances of a diagnosed instruction (8 FP32, 9 FP64, 12 FP16/BF16) are
  derived from the pass timing, not measured. LC_PASSCNT's saturation at
  65,535 and a clear in the cycle of an increment are asserted by the
  safety checker but not run.
- `top::TestRandomMixLcmp` has been run on the quick command count only
  (400 mix commands; 76 to 182 s per simulation in CONFIG 0 and 49 to 89 s
  in CONFIG 1 on the loaded 8-core machine; `top::TestRandomMixDivMisc`
  took 84 and 35 s there in another run: the register accesses and the
  waits before each arming cost the difference). At 2,000 commands
  (`run.py --long`, RTL of commit 6bbf880) it has been run on CONFIG 0
  seed 11 (71 diagnostics, 16 injected mismatches, 531 s) and CONFIG 1
  seeds 12, 22 and 32 (85, 82 and 84 diagnostics; 89 to 253 s), all
  passing; its other long seeds have not been run.
- The FMA-kernel figures (traps disabled and a trap enabled) do not count
  history-buffer pushes; which destination beats save follows from the save
  decision (the commit and top-level trap tests check saves and restores,
  `ogv_commit_hb_ctl_chk.a_alloc_save` the save bit of every allocation).
- The testbench memories apply writes in W order, whatever their AWIDs, so
  a store that did not wait for an overlapping older store of another AWID
  (LSU chapter, Write order across IDs) would still leave the right data in
  them; `lsu::test_write_order` checks the wait itself (AW against B
  cycles), no data test can fail on it. The LSU bench's directed tests that
  use the latency subordinate without its end-of-test check (for example
  `lsu::test_load_errors`, `lsu::test_fault_race`) do not log how much their
  memory reordered.
- `make test` shares its job slots through a pipe: a suite stopped at its
  time-out loses the slots it held, so the suites still running go on with
  fewer (the run fails anyway on the time-out). A Verilator build holds one
  slot and compiles with two jobs, so during builds up to twice as many
  compile processes as slots can run.
- The reordering memory was probed beyond the CI seeds (these runs are not
  part of `make test` or `make test-long`): the LSU bench's random, strided,
  MPU, flush and outstanding-write tests on seeds 2 to 12 and its read-error
  and fault-race tests on seeds 3 and 8 to 12, with `LSU_NRAND=400`, and the
  top-level `TestLdstUnit`, `TestRandomMixNoTrap`, `TestLdstFmaChain`,
  `TestLdstStrided`, `TestStoreBuserr` and `TestResetTraffic` on seeds 21
  to 61 in both configurations (before the history buffer was built in). They found no LSU fault; they
  found three testbench
  errors of the LSU bench (fixed: a checker sampling random state at time
  zero, an access longer than VLMAX, a strided access larger than the test
  area).
- The bound checkers of the safety manager, the register file, the
  history-buffer control and the command watchdog register the expected next
  state in the checker and compare it one cycle later. Written first as
  `|=>` properties with `$past`, the history-buffer ones failed in Verilator
  at cycles where the design's registers behaved as specified (a reservation
  set by an allocation in the previous cycle was reported as changed without
  a push); the cause was not found. Other checkers of the design use `|=>`
  with `$stable` on handshakes and have not been reviewed for this.
- The safety-manager checker reads the manager's per-source report vector
  (each bit is its port's valid; the residue bit the OR of the residue
  ports) rather than the ports themselves; the lane-compare state is not
  checked by it.
- The 100-column check of `bash lint/run_lint.sh` covers the files under
  `rtl/` only; `doc/` has lines past 100 columns (tables and literal
  blocks).
- Faults planted in a copy of the repository against the new checkers: a
  watchdog reporting every cycle of a stall (cmd bench, CONFIG 1) fired
  `ogv_cmd_wdog_chk.a_report`; a source counter that wraps past 255 (regs
  bench `test_safety`, both configurations) fired
  `ogv_safety_chk.a_cnt_step`; a bank-1 reservation of `ceil(dst_beats / 2)`
  instead of the floor was caught by neither the bench nor
  `ogv_commit_hb_ctl_chk` before `commit_hb_odd` existed (no odd-beat
  allocation with a save reached the check). With `commit_hb_odd` it fails
  in both configurations: `ogv_commit_hb_ctl_chk.a_alloc_resv` fires, and in
  a second copy with that assertion removed the bench's own rule check
  fails (an allocation that fits by the rule waits: CONFIG 0 the 12th at
  89 / 110 of 128 entries per bank, CONFIG 1 the 2nd at 8 / 31 of 32).
  Both copies: `python dv/tests/commit/run_hb.py`. Two faults planted in
  copies of the commit unit (RTL of commit 0215b6a) against its checkers,
  each run with `python dv/tests/commit/run_hb.py --config 0`: the save
  decision without the queue occupancy (`save_new = self_mt`) fired
  `ogv_commit_hb_ctl_chk.a_alloc_save`; the restore skipped for an MCHECK
  head fired `ogv_commit_chk.a_trap_restored`. The first-error, reply-hold and
  apply checks have not been tried against a planted fault.
