# Ogive-VFU

Ogive-VFU is a multi-format vector floating-point unit IP for industrial edge
SoCs. A host core pushes commands over an AXI4-Stream subordinate and reads
responses from an AXI4-Stream manager; data moves through an AXI4 manager,
and registers sit behind an AXI4-Lite subordinate on a separate register
clock. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`); each unit chapter has the unit's timing, its budgets and
the figures of its runs.

## Release 1.0

This is release 1.0: the VERSION register reads `0x00010000` (major 1,
minor 0; registers chapter). Release 1.0 is commit **9bb7b96**: every
first-release feature below, and the sign-off figures of the first results
table belong to its RTL (the RTL logic of 9345be9, bb73575, 862765b, 8ab3438
and 395d90a is the same; the table names the commit each figure was run
on). Its sign-off is not complete (known issues): five units of the
safety-monitor layout, the long random seeds, coverage and mutants on this
RTL, and the main configuration's 400 MHz.

## Second release (on main after 9bb7b96)

Main carries second-release work after the release 1.0 commit. What is
built, and what of it passes, is below; the rest is in the known issues.

| feature (architecture, second release) | built | top-level tests against the model |
|---|---|---|
| ordered and tree reductions (sum, max, min, widening sums) | FMA pipe reduction sequencer, partial hold and swap network; issue, scoreboard, commit; both configurations | `test_red_*`, `test_random_mix_red`, `test_perf_red` |
| segmented and fault-only-first accesses, SEW 8 loads and stores | field distribution network in the LSU (load and store), front-end VL hold, commit VL broadcast; both configurations | `test_seg_*`, `test_fof*`, `test_ldst_sew8`, `test_random_mix_seg`, `test_perf_seg`, `test_perf_fof_hold` |
| register-file ECC scrubber | walk, bounded-wait read, lowest-priority write-back, read-correct queue, SCRUB registers; both configurations | `test_scrub_*`, `test_regs_scrub`, `test_perf_scrub` |
| clock gating and the quiesce handshake | seven gated regions through `ogv_clk_gate`, wake from the issue register, CG_CTRL, PERF_GATED, `quiesce_req_i` / `quiesce_ack_o`; both configurations | `test_cg_counts`, `test_quiesce_*`; the performance tests run with gating on |
| FP8 E4M3 / E5M2 and FDOT4 | specification; the FMA lane's FDOT4 datapath with residue checks, decoded and issued as an FP32 multiply-accumulate; FP8 part of the reference model | lane bench `lane_fdot4` only; no top-level FDOT4 test; FP8 conversions not built |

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

## Features of release 1.0

Each unit chapter of `doc/units/` holds the detail.

- Commands: a 64-bit word plus scalar beats; one response each, in order (OK,
  TRAP, MCHECK, FLUSHED), BUS_ERROR for a late store write error.
- Per-command VL, SEW 16/32/64, LMUL 1 to 8; five rounding modes, static or
  dynamic; trap enables, clear trap, fence.
- FMA pipes: fused multiply-add (four sign variants), add, subtract, multiply
  in FP64, paired FP32, FP16, BF16 and widening FP16/BF16 to FP32; hardware
  subnormals; one shared radix-4 Booth multiplier per lane; single rounding.
- Precise traps (lowest faulting element) and machine checks (ECC, AXI
  timeout, watchdog, residue, lane compare); a history buffer per VRF bank
  restores overwritten destinations youngest-first.
- Mod-15 residue checks with error injection on every FMA lane block, the
  divide recurrence and rounder, and the converters.
- Misc and convert pipe (compare, min/max, classify, sign injection, moves,
  conversions among FP64/32/16, BF16, int32/64, uint32/64); divide and square
  root on a radix-4 digit-recurrence core per lane with early exit and abort.
- Lane-compare diagnostic: the next FMA-pipe command runs in two passes (four
  for FP16/BF16) on lane pairs, compared at writeback.
- Scoreboard per register beat (RAW, WAW, WAR), in-order issue of one
  instruction per cycle, beat-level chaining and forwarding; writeback
  arbitration with bounded waits; 32 registers banked per lane, SECDED.
- Load-store unit: unit-stride (any byte base), strided and indexed, bursts
  of up to 8 beats within 4 KB, AXI IDs per load and store, chaining, stores
  released at commit, precise bus and MPU faults, AXI timeout.
- Safety manager (syndrome, first error, counters, injection, fault level and
  interrupt); register block on `pclk` with shadowed configuration; register
  header and driver in `sw/`.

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

`rtl/` (a folder per unit, `pkg/`, `common/`, file lists `ogv_top.f` and
`ogv_chk.f`), `dv/` (agents, reference model, checkers, formal, coverage,
mutants, tests with `tests/cases/`), `doc/`, `syn/` (SDC, flow settings,
wrappers), `lint/`, `sw/` (register header and driver), `Makefile`.

## How to run

Tools: Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys with
yices, Icarus Verilog (gate-level test), OpenROAD-flow-scripts with ASAP7
(`FLOW_HOME`), Python 3.11 with the packages of `dv/requirements.txt`
(cocotb, pyuvm, cocotbext-axi, softfloatpy, ml-dtypes; all served as named).

What CI runs: `.ci/run`, in a clean clone with an empty `HOME`, installs the
pinned packages into `build/venv`, checks the tools and runs

    make -j4 lint test elab formal

The four targets run side by side; each target's output is printed in one
piece when it ends, and any failing target fails the command.

| target | what it runs |
|---|---|
| `make lint` | `lint/run_lint.sh`: Verilator -Wall and slang per configuration, Verible format check |
| `make test` | `dv/run_tests.py`: every unit and top-level suite in CI mode, side by side (`TEST_JOBS=N` job slots); each suite's log in `build/logs/<suite>.log`; ends with `N passed, N failed` |
| `make elab` | `lint/run_elab.sh`: Yosys elaboration per configuration (no latch, loop, undriven or multiply driven net) |
| `make formal` | `dv/formal/run_formal.sh`: SymbiYosys and eqy proofs (19 tasks); a missing tool, an undecided or timed-out task fails |
| `make coverage` | top-level CI-mode tests on coverage builds, then `dv/coverage/report.py` (`build/coverage/summary.txt`, `uncovered.txt`); fails under 90% or on a cover bin never hit |
| `make mutants` | `dv/mutants/run_mutants.py` (`--ids m01,m02` runs some): each fault of `dv/mutants/mutants.tsv` in a copy under `build/mutants/` against its test |
| `make test-long` | the same suites with the full iteration counts and the long seeds |
| `make synth` | ASAP7 synthesis and timing of the main configuration unit by unit (`syn/run_units.sh edge`: the elaborated `ogv_top` split into its units and glue, each synthesized alone, OpenSTA on the linked netlists; `build/syn/edge-units/`) |
| `make feedthrough` | every unit's input-to-output paths on its netlist against its chapter's feed-through table, and the whole top's port-to-port paths against the integration guide's, both configurations (`syn/feedthrough.sh`; synthesizes the units; `--no-synth` and `OGV_UNITS` recheck named modules on the last netlists; not in CI) |
| `make pnr` | layout of the safety-monitor configuration, unit by unit (`syn/run_pnr.sh safety`), with the gate-level test after its synthesis |
| `make gls` | gate-level test alone, in Icarus, on the netlist of `bash syn/run_synth.sh safety` or `make pnr` |

`make coverage` and `make mutants` are not in the CI command (see known
issues). One suite alone: `python dv/tests/<suite>/run.py [--jobs N]`, or
`python dv/run_tests.py --suite NAME --jobs 2`; top-level tests: `python
dv/tests/top/run.py --config 0|1 --tests test_a,test_b`. One unit's
synthesis: `bash syn/run_synth.sh edge|safety <module or wrapper of
syn/wrap/>` (with `TMPDIR=/tmp`, `NUM_CORES=1` or 2 on a shared machine).

`make test` accepts a failing test only when the known issues' "Failing
tests" list names it (`suite::test`) and only test cases failed; a failed
build, a crashed simulator, a missing result, a suite with no test or past
its time-out (3,600 s) fails it. CI mode runs each top-level test once per
configuration (seeds 11, 12; mixes of 400 commands); `make test-long` adds 19
seeds for the random tests (2,000 commands) and the full bench volumes. The
testbench AXI memory reorders bursts, R beats and write responses across IDs
under random latency and back-pressure (the axpy tests: in order).

## Measured results of release 1.0

Only what was run is listed, each figure once, with its command and the
commit whose RTL it was measured on. Synthesis figures are post-synthesis
at the ASAP7 slow corner (no placement or wires); a unit alone is timed with
the SDC's 20% I/O budget on every port. Older per-unit runs and their worst
paths are in each unit chapter's Timing section. The RTL logic of
bb73575, 862765b, 8ab3438, 395d90a and 9345be9 is the same (later commits change
comments, tests and documents).

| figure | requirement | measured | command | RTL |
|---|---|---|---|---|
| lint | Verilator -Wall, slang, Verible format: clean | pass | `make lint` | 395d90a |
| self-checking tests, both configurations | every test passes | 437 passed, 0 failed, no accepted failure (top suite 158 tests, 1,905 s; 8 job slots) | `make test` | 395d90a |
| elaboration | no latch, loop, undriven or multiply driven net | pass | `make elab` | 395d90a |
| formal: FIFO, arbiters, credit counter, FMA addend path, residue path, m01 by eqy | every proof decided and passing | 19 of 19 tasks proved | `make formal` | 395d90a |
| CI command (clean clone, empty `HOME`, packages installed) | aim: half an hour | 37 min 54 s, exit 0, on the 8-core machine loaded by synthesis and layout runs (`make elab` most of it) | `.ci/run` | 395d90a |
| FP32 FMA kernel, 8 accumulators, 1,000 instructions, CONFIG 0 | >= 15 FMAs/cycle | 15.73 (1,017 cycles; the same with the DZ trap enabled) | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel` | 8ab3438 |
| dependent FMA issue distance, CONFIG 0 | FP32/FP16/BF16 <= 6, FP64 <= 7 cycles | 6 / 6 / 6, 7 | `... --tests test_perf_fma_latency` | 8ab3438 |
| FP32 axpy, 100-cycle read latency, CONFIG 0 | >= 85% of R beats busy | 88.6% (1,024 R beats in 1,156 cycles) | `... --tests test_perf_axpy` | 8ab3438 |
| ECC, residue and lane-compare error to fault level / interrupt, both configurations | within 8 cycles | 2 / 4 cycles each | `... --tests test_ecc_fault,test_residue_fault,test_lane_compare` | 8ab3438 |
| dependent MISC chain, CONFIG 0 | misc chapter: MVVV, SGNJX <= 5, CVT <= 8 cycles per link | 5, 5, 8 | `... --tests test_perf_misc_latency` | 8ab3438 |
| dependent DIV chain, CONFIG 0 (division / square root) | divide chapter: L + 10, 2 L + 12 | FP64 41 / 38, FP32 27 / 23, FP16 33 / 27, BF16 31 / 23 | `... --tests test_perf_div_latency` | 8ab3438 |
| FMA lane against SoftFloat and ml-dtypes | 0 mismatches | 624,923 element triples, 0 mismatches | `python dv/tests/fma_lane/run.py` | 961144d |
| divide lane / converter against SoftFloat, full volume | 0 mismatches, >= 100,000 per format and operation or type pair | 822,582 / 4,817,090 elements, 0 mismatches | `python dv/tests/divsqrt/run.py --full`, `dv/tests/misc_cvt/run.py --full` | 545dd74 |
| line and branch coverage of `rtl/` (exclusions with reasons in `dv/coverage/exclusions.txt`) | 90% lines and branches, every cover bin | lines 94.9%, branch arms 97.9%; under 90%: divsqrt and pkg lines, regs branches (known issues); cover properties 6 of 6, test-plan points 14 of 14 | `make coverage` | c5d1af4 |
| mutants: 30 one-line faults (18 control, 12 datapath) | killed or proved equivalent by eqy or mcy, at most two waived | 27 killed, m01 proved equivalent by eqy (in `make formal`), 2 waived (m23, m25) | `make mutants` | 28aa4d8, c2e1e82 |
| main configuration, whole design (units synthesized alone, OpenSTA on the linked netlists) | 400 MHz, no negative setup slack | not met: setup WS -430.1 ps, TNS -762,637.2 ps, hold WS +7.5 ps (WC; BC setup +1,076.2); was -681.8 ps on 9c09c29; worst path an FMA pipe's stage record (C2..C8 in-flight view through a 20-buffer chain, 1.29 ns) through the issue unit's launch (one feed-through) into the VRF read register; 83 crossing paths bounded, none unbounded; link clean; 2 h 18 min with elaboration (37 min) | `make synth` | bb73575 |
| units alone within `make synth`, CONFIG 0 | >= 250 ps setup slack each | ogv_fma_pipe +272.1, ogv_fma_pipe_1 +244.4 (miss: the lane's FP64 rounder residue check, S6), ogv_misc +516.0, ogv_divsqrt +454.4, ogv_lsu +701.0, ogv_commit +770.1, ogv_vrf +1,105.7, ogv_cmd +1,168.5, ogv_wb +852.1, ogv_safety +1,018.7, ogv_regs +1,648.4, ogv_perf +1,684.8, ogv_issue +351.1 ps (hold WS +7.5 to +59.8 ps) | `make synth` | bb73575 |
| feed-through check of every unit and of `ogv_top` | every path listed, within its budget | CONFIG 0: every path of every unit listed, ogv_top no port-to-port path; twelve units within budget (FMA pipe C1 view outputs at 131 to 284 ps, were 1,432 ps), ogv_issue 22 of 229 paths over budget (known issues); CONFIG 1 (`bash syn/feedthrough.sh safety`, 8ab3438): every path of every unit and of ogv_top listed (ogv_top: none), 8 of ogv_issue's 91 over budget | `bash syn/feedthrough.sh --no-synth edge` | bb73575 |
| FMA lane alone with FDOT4, behind an input register stage (`syn/wrap/ogv_fma_lane_syn.sv`) | >= 250 ps setup slack | 91,097 cells, 10,530.4 um2, setup WS +298.6 ps (FP64 rounder residue check, S6), TNS 0, hold WS +48.8 ps; the FDOT4 paths from +415.5 ps (narrow path's sum residue prediction, S3); the FMA pipes were not synthesized with FDOT4 | `TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge ogv_fma_lane_syn` | 561e12f |
| safety-monitor configuration, flat synthesis | 400 MHz / 100 MHz | 264,043 cells, 35,331.6 um2, setup WS +375.2 ps, TNS 0, hold WS +1.4 ps, no unbounded crossing | `bash syn/run_synth.sh safety` | 862765b |
| safety-monitor netlist in Icarus (no delays) | one top-level sequence equal to the model; from X, every control output known after reset | pass on the netlist of that synthesis: 27 frames (a trap and its restore, a DIV and a MISC command among them), 27 responses and 112 stored bytes equal to the model; the control outputs known after reset (145 s) | `make gls` | 862765b |
| safety-monitor layout, unit by unit | every net routed, 0 DRC, no negative slack at WC and BC | ogv_commit (16,438 cells; RTL of d175d5c): routed, 0 DRC, setup WS +512.4 / +1,041.4 ps, hold WS +69.1 / +8.7 ps (WC / BC); ogv_perf, ogv_regs, ogv_safety, ogv_wb, ogv_vrf (4276cc4): routed, 0 DRC, setup WS from +546.4 ps, hold WS from +13.2 ps; these six units' elaborated netlists are identical on the candidate. ogv_cmd (7,523 cells): routed, 0 DRC, setup WS +1,027.9 / +1,445.1 ps, hold WS +92.1 / +45.7 ps. Not passed: ogv_divsqrt, ogv_misc, ogv_issue, ogv_lsu, ogv_fma_pipe (known issues) | `bash syn/run_pnr.sh safety <units>` | d175d5c, 4276cc4, 9bb7b96 (ogv_cmd) |

## Measured results of the second-release work

Rows on b789786 are of the merged work in `make test` (the last full run);
the others were run on the feature branches before the merge (the commit
named is the branch's, an ancestor of main). CONFIG 0 is the main
configuration.

| figure | requirement | measured | command | RTL |
|---|---|---|---|---|
| tree FP32 sum, CONFIG 0, command to response | one register <= 60, LMUL-8 group <= 100 cycles | 44, 76 | `python dv/tests/top/run.py --config 0 --tests test_perf_red` (in `make test`) | b789786 |
| ordered FP32 sum, CONFIG 0 | <= 6 x VL + 20 cycles | VL 1, 2, 16, 64, 128: 18, 24, 108, 396, 780 cycles (met) | same | b789786 |
| segmented FP32 loads, 100-cycle read latency, CONFIG 0 | >= 70% of R beats busy | NF 2: 71.5%, NF 4: 70.9% (the test's stream allows at most 71.9%) | `... --tests test_perf_seg` | b789786 |
| segmented FP32 stores, CONFIG 0 | >= 70% of W beats busy | NF 2: 99.6%, NF 4: 99.6% | same | b789786 |
| fault-only-first decode hold, CONFIG 0 | measured (no target) | 120 cycles (124 when trimmed), from the load's AR to the dependent FMA's write | `... --tests test_perf_fof_hold` | b789786 |
| FP32 kernel with the scrubber at its shortest interval (16 cycles), CONFIG 0 | >= 15 FMAs/cycle | 15.73 | `... --tests test_perf_scrub` | b789786 |
| full scrub pass, CONFIG 0 | <= words x interval + wait bound (1,032 cycles) | 1,024 idle and under a load/store stream | same | b789786 |
| first-release performance tests, CONFIG 0, clock gating on (its reset state) | targets unchanged | FP32 kernel 15.73 FMAs/cycle, dependent FMA 6 / 6 / 6 / 7, axpy 88.6%; every `test_perf_*` passes | `make test` | b789786 |
| clock-gate cells | the platform's integrated clock gate through `ogv_clk_gate` | `ogv_cg` alone: 7 `ICGx1_ASAP7_75t_R` (one per region), setup WS +709.8 ps | `bash syn/run_synth.sh edge ogv_cg` | 8e60e08 |
| FMA lane alone with FDOT4 (behind an input register stage) | >= 250 ps setup slack | 91,097 cells (61,775 before), setup WS +298.6 ps (FP64 rounder residue check), FDOT4 paths from +415.5 ps, hold +48.8 ps | `bash syn/run_synth.sh edge ogv_fma_lane_syn` | 561e12f |
| FDOT4 in the lane bench against the exact model (`dv/model/fp8.py`) | 0 mismatches | CI volume in `make test`: 0 mismatches (b789786); full volume (every operand byte pair, 100,000 random per format pair; 665,744 elements): 0 mismatches (c595673) | `python dv/tests/fma_lane/run.py [--full]` | b789786, c595673 |
| scrubber alone; writeback network with the scrubber's writer | >= 250 ps setup slack | +1,504.0 ps (1,874 cells); +836.0 ps (5,112 cells) | `bash syn/run_synth.sh edge ogv_vrf_scrub`, `... ogv_wb_syn` | 9d4e9a0, 95d1bfe |
| command front end alone, CONFIG 0 | >= 250 ps | +1,202.8 ps | `bash syn/run_synth.sh edge ogv_cmd_syn` | 8e60e08 |
| `.ci/run` on main (clean clone, empty `HOME`) | every target passes; aim: half an hour | pass, 37 min 10 s: lint pass, `make test` 510 passed, 0 failed, no accepted failure (top suite 226 tests, 2,212 s; 8 job slots), elab pass (7 and 6 clock-gate latches allowed), formal 19 of 19 | `.ci/run` | d6a0af6 |
| `.ci/run` on the merged second-release work | every target passes | not met on b789786 (55 min 41 s, machine loaded by layout runs; top suite 226 tests, 3,317 s): formal 19 of 19, lint pass; `make test` 502 passed, 7 failed; `make elab` failed on the clock-gate latches. All eight were defects of tests, of one checker or of the elaboration filter, fixed after it (known issues) | `.ci/run` | b789786 |

## Known issues

Tests named `suite::test` in "Failing tests" fail today and `make test`
accepts them, failing on any other failure; tests named in the other lists
pass and are not accepted as failures.

Failing tests:
- None known. The last full run (b789786) failed seven tests and the
  elaboration check; each was a defect of the test side or of the check,
  fixed on main and rerun alone: the front-end bench's legality test (FMA
  function 12 is now REDUSUM); the issue bench's flush, mix and random tests
  (the FDOT4 checker ran before the first reset, on random initial state);
  the LSU bench's segmented-fault test (a load above VLMAX in the
  safety-monitor configuration); the top-level quiesce back-pressure test
  (it waited for its own send before releasing R) and the scrub newer-write
  test (with one lane it took the scrubber's legal write-back for the FMA's
  write); the elaboration filter now recognizes the clock-gate latch by its
  source file. `.ci/run` on d6a0af6, after these fixes, passes (results
  table).

Release 1.0 sign-off, not complete:
- `make pnr` (safety-monitor configuration, unit by unit): passed for
  ogv_commit, ogv_perf, ogv_regs, ogv_safety, ogv_wb and ogv_vrf (netlists
  identical on 9bb7b96). ogv_cmd passed on 9bb7b96 (7,523 cells; results table). ogv_misc (35,283 cells) was stopped in global routing and ogv_divsqrt (25,583) in its first steps at the end of the stop; ogv_issue, ogv_lsu (56,325 cells) and
  ogv_fma_pipe (about 79,000 cells) were not laid out: the layouts that ran
  beside the second-release work on this 23 GiB machine were stopped by the
  kernel's out-of-memory killer or by time (the tool notes give 18 GB for
  60,000 cells).
- `make test-long` did not run in full: its 480 random-test simulations
  (12 random tests, 20 seeds, 2 configurations) need about 22 slot-hours;
  45 ran and passed on fd61e68, none on 9bb7b96.
- Coverage (c5d1af4) was not run again on 9bb7b96; it is under 90% in
  divsqrt and pkg lines (79.4%, 42.9%: Verilator 5.052 appears not to count
  a `case` item's `return`) and regs branches (89.7%: no test writes
  AXI_ATTR byte strobes, holds BREADY or RREADY low, or reads the shadowed
  registers).
- Mutants on 9bb7b96: m02 and m06 to m22 killed (18 mutants), m01 survives as before (proved equivalent by eqy in `make formal`); m03, m04 and m05 were stopped before their verdict and m23 to m30 were not run. The table's figure (27 killed, m01
  proved by eqy, m23 and m25 waived, argued from the code, not proved) is of
  28aa4d8 and c2e1e82.
- Main configuration at 400 MHz (`make synth`), missed after two attempts
  with the unit-boundary cuts: best figure setup WS -430.1 ps (bb73575).
  Every violating endpoint lies on the FMA launch family: an FMA pipe's
  C2..C8 in-flight view, decoded from the datapath's stage records (a
  20-buffer chain, 1.29 ns), the issue unit's launch checks, the VRF read
  register. Next cut: a view shift register beside the stage records, or
  the launch checks a cycle ahead.
- Unit margin of 250 ps: ogv_fma_pipe_1 +244.4 ps (the lane's FP64 rounder
  residue check in S6).
- Feed-through budgets of the issue unit (`make feedthrough` fails): CONFIG
  0, 22 of 229 paths over (the flush net into `alloc.valid`, the FMA launch
  outputs and `fma_rd[*].req`, 447.5 to 776.0 ps against 250 and 400; the
  units' ready inputs into `alloc.valid`, up to 599.9 ps against 350);
  CONFIG 1, 8 of 91. The budgets are kept as written.
- `make elab` spends about 20 min (40 min loaded) in slang reading CONFIG 0.

Second release, not built, not met or not shown:
- FP8: the FP8 conversions (encodings specified, commands illegal), the
  instruction-level model's FDOT4, top-level FDOT4 tests, the FDOT4
  performance targets (60 FP8 products per cycle, dependent FDOT4 within 6
  cycles) and the FMA pipes' synthesis with FDOT4 were not done; the
  lane's full FDOT4 volume (100,000 per format pair) was not run. FDOT4's
  exponents, shift amounts, special cases, exact-zero test and addend pass
  have no residue check; the product and sum checks share the multiplier's
  injection slot.
- Reductions: the FMA pipe's synthesis with the reduction
  operand stage did not finish (no 250 ps figure). No top-level test
  injects an ECC or residue error or runs the lane-compare diagnostic on a
  reduction. Widening reductions are limited to LMUL 4, like the other
  widening operations.
- Segmented accesses: strided segmented loads and stores move one element
  per single-beat burst (the fields of a segment are not merged into one
  burst). A fault-only-first load trims at the first bus beat that holds a
  faulting byte, so VL can end below the first faulting element. The front
  end holds every VL-dependent command (every vector command) behind a
  fault-only-first load until it commits (120 cycles measured). The LSU's
  synthesis with the segmented paths did not finish (no 250 ps figure).
- Scrubber: the register file with the scrubber inside (about 263,000
  cells) was not timed; the feed-through check was not rerun.
- Clock gating: the changed units other than the front end and `ogv_cg` were not
  synthesized alone; `make pnr` with gated clocks in the clock tree and the
  gate-level test with the clock-gate cells were not run. The wake-up is a
  registered flag from the issue register, so no cycle is added to the
  scoreboard's chaining rules; both FMA pipes wake on any FMA uop. While
  the AXI-timeout syndrome bit is set the drain does not wait for the LSU
  data paths to gate (a lost transaction holds its slot until reset).
- The front-end bench's own model (dv/tests/cmd) has no rules for the
  reductions and FDOT4 (its fixed seeds draw none of functions 12 to 16).
- The random mixes draw reductions and segmented accesses only in the new
  mix tests (`test_random_mix_red`, `test_random_mix_seg`), so that the
  first release's mixes keep their command streams; no mix draws FDOT4.

Weaknesses and untested areas:
- Post-synthesis timing has no wires, and ABC maps high-fanout nets as
  linear chains of fanout-10 buffers (62% of the old worst path's delay was
  such chains); the units are laid out alone against 20% I/O budgets, so
  paths between units are not laid out together.
- Residue checks miss FMA exponent, sign and special results, a far addend
  past its sticky bit, rounder exponent and packing, result muxes, operand
  and hold registers, converter negation, exponent, sticky, rounding
  decision, range and saturation, and the short misc operations.
- Lane compare covers results and flags at writeback (not operand stage,
  holds or merges); `top::TestRandomMixLcmp` never overlaps diagnostics and
  uses no trap enables or read errors; LC_PASSCNT saturation not run.
- Gate-level test: no delays, netlist before placement; no register or error
  path; relies on Icarus ordering cell outputs after macro-model blocks.
- Unit-boundary checkers (`rtl/top/ogv_top_*_chk.sv`): `a_ready_occ` and
  `a_evt_after_take` fired on planted faults; the others were never shown to
  fire on a fault.
- The registered shared-port requests cost a cycle per dependent misc link
  (MVVV and SGNJX 5, CVT 8 cycles, was 4 and 7); a single MISC instruction
  takes a cycle more than the misc chapter's figure (cause not traced); a
  load beat is written one cycle later behind its write register; store data
  read through the VRF and index chaining one cycle later (chapters).
- Machine-check restore: LMUL-8 stalls on the fit check are unmeasured; a
  damaged word may be reported twice, or sit under a younger FLUSHED writer
  (neither arranged); a store cannot be undone, so tests arrange its checks.
- History-buffer bench: a retirement without `ctl.commit_valid` leaves its
  save bit unchecked; `alloc.ready` cycles, DIV and MISC reservations and the
  one-cycle freeing delay are not checked.
- Issue: an FMA uop waits for room in every FMA queue; misc writes are not
  reserved at a fixed latency (WAW, WAR at write time); the pipe choice's tie
  rules appear never to matter (reasoning, no test).
- The divide unit runs one destination beat at a time (beat j + 1 reads wait
  for the write of beat j); no throughput is specified for the class.
- The load write-port bound (20 refused cycles) excludes the scoreboard wait
  and is asserted only at the top level.
- LSU: a lost AXI response holds its slot until reset (the timeout reports
  it); a read error in a beat holding an MPU-forbidden byte reports the
  permission fault; gathers and scatters issue one request per element; a UE
  in an index beat counts only if read before completion.
- LSU tests: MPU-against-read-error races are directed only; B reordering is
  forced on `top::TestLdstUnit`'s last group only; memories apply writes in
  W order; the carried beat's acknowledge rule has one test.
- The flush-write tests (`top::TestFlushWr*`) find a write in the flush cycle
  only through the register comparison and their own bank-write monitor; the
  divide writer meets the flush in the cycle before it in one case per kind.
- `top::TestPerfStall` takes its stall count from internal handshakes;
  fault-latency tests start at the stimulus as the testbench places it.
- A front-end watchdog expiry completes MCHECK only when the uop is in the
  output stage; an incomplete frame gets the report, no response.
- VRF macros and the history read assume a same-cycle read and write of one
  address return the old word (safety-monitor configuration).
- Verilator is two-state (`$isunknown` cannot fire); several checkers
  compare a registered expected state, as `|=>` with `$past` failed there
  without a design fault (cause not found).
- Formal induction invariants on internal pointers have no concurrent twin.
- `make test`: a suite stopped at its time-out loses its job slots; a
  Verilator build holds one slot but compiles with two jobs.
- The 100-column check covers `rtl/` only; `doc/` has longer lines.
