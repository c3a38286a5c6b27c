# Ogive-VFU

Ogive-VFU is a multi-format vector floating-point unit IP for industrial edge
SoCs. A host core pushes commands over an AXI4-Stream subordinate and reads
responses from an AXI4-Stream manager; data moves through an AXI4 manager,
and registers sit behind an AXI4-Lite subordinate on a separate register
clock. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`).

## Release 1.0

This is release 1.0: the VERSION register reads `0x00010000` (major 1,
minor 0; registers chapter).

Release 1.0 candidate: the RTL of commit 9c09c29 (later, one package function
replaces three copies of the FLUSHED rewrite, with the same logic). Its sign-off is not complete
(known issues), so no commit is named as signed off yet.

Release 1.0 contains every feature listed under Features below: front end
with watchdog, scoreboard and issue, register file with SECDED, FMA pipes,
forwarding and writeback, divide and square root, misc and convert pipe,
load-store unit with MPU, commit with precise traps and history buffer,
residue checks, safety manager with lane compare, register block with CDC.
The second-release features are not built yet (known issues): FP8 (E4M3,
E5M2) with the four-way dot product FDOT4, ordered and tree reductions,
segmented and fault-only-first accesses, the register-file ECC scrubber, and
clock gating of idle pipes with the quiesce handshake.

The figures below were measured on the RTL commits each row names; the
cuts of the architecture chapter's "Timing between units" are in the RTL
from 9c09c29 on. Not every sign-off check is met (results table and known
issues).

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
| `make formal` | `dv/formal/run_formal.sh`: SymbiYosys proofs (15 tasks); a missing tool, an undecided or timed-out task fails |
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

## Measured results

Only what was run is listed, each figure once, with its command and the
commit whose RTL it was measured on. Synthesis figures are post-synthesis
at the ASAP7 slow corner (no placement or wires; units alone with the SDC's
20% I/O budget on every port). Every suite passes on the RTL of 9c09c29
(CI run); a figure that a test prints names the commit it was read on.

| figure | requirement | measured | command | RTL |
|---|---|---|---|---|
| lint | Verilator -Wall, slang, Verible format: clean | pass | `make lint` | 9c09c29 |
| self-checking tests, both configurations | every test passes | 421 passed, 0 failed, no accepted failure (top suite 2,148 s) | `make test` | 9c09c29 |
| elaboration | no latch, loop, undriven or multiply driven net | pass | `make elab` | 9c09c29 |
| formal proofs: FIFO, round-robin and fixed-priority arbiters, credit counter, FMA addend path | every proof decided and passing | 15 of 15 tasks proved | `make formal` | 9c09c29 (proof file list of a03960b) |
| CI command time (clean clone, empty `HOME`, package installation included) | aim: half an hour | not met: 48 min 40 s, exit 0 (`make test` 2,148 s; `make elab` about 40 min, most of it in slang reading CONFIG 0), on the 8-core machine loaded by synthesis and layout runs | `.ci/run` | a03960b |
| line and branch coverage of `rtl/` (exclusions in `dv/coverage/exclusions.txt`, each with its reason) | 90% of lines and branches | lines 94.9% (4,347 of 4,581), branch arms 97.9% (1,782 of 1,820); units under 90%: divsqrt lines 79.4%, pkg lines 42.9%, regs branches 89.7% | `make coverage` (45 min 46 s, `TEST_JOBS=4`, loaded machine) | c5d1af4 |
| test plan cover points | every bin hit | SystemVerilog cover properties 6 of 6; scoreboard and port-monitor points 14 of 14, every bin hit | `make coverage` | c5d1af4 |
| mutants: 30 one-line faults (18 control, 12 datapath) | each killed or proved equivalent by eqy or mcy, at most two waived | 27 killed, 1 proved equivalent (m01, by eqy: `dv/formal/fma_m01/run_eqy.sh p53\|p24`, in `make formal`), 2 waived (m23, m25) | `make mutants` | 28aa4d8; the ten whose files changed since, on c2e1e82 (10 killed) |
| main configuration, synthesis (unit by unit, OpenSTA on the linked netlists) | 400 MHz, no negative setup slack | not met: setup WS -681.8 ps, TNS -1,689,649.4 ps, hold WS +7.5 ps (WC; BC setup +969.1); worst path FMA pipe 0 stage record, issue unit's pipe-1 launch, pipe 1 read request, register-file read register; 83 crossing paths bounded, none unbounded; 2 h 0 min from elaboration (44 min) on the loaded machine | `make synth` | 9c09c29 |
| main configuration, synthesis (hierarchical), before the cuts | 400 MHz, no negative setup slack | not met: setup WS -697.0 ps, TNS -5,171,693.5 ps; worst path across five units (architecture chapter, Timing between units) | `make synth` (then `syn/run_synth.sh edge`) | 8c37353 |
| safety-monitor configuration, synthesis | 400 MHz / 100 MHz | 260,865 cells, 34,800 um2, setup WS +193.0 ps, TNS 0, hold WS +1.4 ps | `bash syn/run_synth.sh safety` | 8c37353 |
| safety-monitor configuration, layout unit by unit | every net routed, 0 DRC, no negative slack at WC and BC | not passed (known issues): ogv_perf (735 cells), ogv_regs (4,280), ogv_safety (2,224), ogv_wb (1,458), ogv_vrf (5,285 cells and its macros), ogv_cmd (7,557): every net routed, 0 DRC violations, setup WS at WC / BC +1,724.6 / +1,871.7, +1,375.3 / +1,703.4, +1,281.6 / +1,666.8, +546.4 / +1,073.0, +668.8 / +1,233.2, +1,201.6 / +1,440.1 ps, hold WS +128.4 / +59.1, +87.7 / +43.1, +102.7 / +50.5, +103.2 / +51.3, +97.9 / +13.2, +99.3 / +49.4 ps, TNS 0 (ogv_regs with the SDC of 4276cc4, before the crossing bounds); ogv_commit not finished; ogv_issue, ogv_lsu, ogv_misc, ogv_divsqrt, ogv_fma_pipe changed since and not laid out | `bash syn/run_pnr.sh safety <units>` (`make pnr` with units named) | 4276cc4 (these units' elaborated netlists are identical on the release candidate) |
| safety-monitor netlist in Icarus (no delays) | one top-level test passes; from X, every control output known after reset | pass: 10 responses and 32 stored bytes equal to the model; 1,030 samples of the 15 control outputs after reset, none X or Z | `make gls` (after `bash syn/run_synth.sh safety`) | 8c37353 |
| FP32 FMA kernel, 8 accumulators, 1,000 instructions, CONFIG 0 | >= 15 FMAs/cycle | 15.73 FMAs/cycle (1,017 cycles) | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel` | 9c09c29 |
| the same kernel with the DZ trap enabled (every destination beat saved) | no target (printed) | 15.73 FMAs/cycle | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_kernel` | 9c09c29 |
| dependent FMA issue distance, CONFIG 0 | FP32/FP16/BF16 <= 6, FP64 <= 7 cycles | 6.00 / 6.00 / 6.00, 7.00 cycles | `python dv/tests/top/run.py --config 0 --tests test_perf_fma_latency` | 9c09c29 |
| FP32 axpy, 100-cycle read latency, CONFIG 0 | >= 85% of R beats busy | 88.7% (1,024 R beats in 1,154 cycles) | `python dv/tests/top/run.py --config 0 --tests test_perf_axpy` | 9c09c29 |
| ECC, residue and lane-compare error to fault level / fault interrupt, both configurations | within 8 cycles | 2 / 4 cycles each, from the checker (lane compare: from its compare cycle) | `python dv/tests/top/run.py --tests test_ecc_fault,test_residue_fault,test_lane_compare` | 15e8b0f, 961144d, 4b02c05 |
| dependent MISC chain, cycles per link, CONFIG 0 | misc chapter: MVVV, SGNJX <= 5, CVT <= 8 (registered read request) | 5, 5, 8 | `python dv/tests/top/run.py --config 0 --tests test_perf_misc_latency` | 9f341db |
| dependent DIV chain, cycles per link (division / square root) | divide chapter: L + 10 (one pass), 2 L + 12 (two passes) | FP64 41 / 38, FP32 27 / 23, FP16 33 / 27, BF16 31 / 23 | `python dv/tests/top/run.py --tests test_perf_div_latency` | 545dd74 |
| write-port wait of load, divide and misc writers, both FMA pipes saturated, CONFIG 0 | writeback chapter: at most 20 refused cycles | longest 12 refused cycles for each | `python dv/tests/top/run.py --config 0 --tests test_wb_wait,test_wb_wait_div_misc` | 268a8ae, cbe4f41 |
| load stream alone (LSU bench), CONFIG 0 | - | 91.0% aligned, 87.1% unaligned R beats busy | `python dv/tests/lsu/run.py --tests test_throughput,test_throughput_unaligned` | 5b3a45f |
| store-data forwarding (LSU bench) | LSU chapter: data in the store buffer the cycle after the bus copy | read event in the bus cycle on each of the 5 (CONFIG 0) and 3 (CONFIG 1) buses | `python dv/tests/lsu/run.py --tests test_store_fwd` | 93e623c |
| random FP32 LMUL-8 gather (LSU bench), read latency 100 / 10 cycles | no target (printed) | CONFIG 0: 0.155 / 0.968 elements per cycle; CONFIG 1: 0.039 / 0.306 | `python dv/tests/lsu/run.py --tests test_gather_throughput` | 7337ab2 |
| FMA lane against SoftFloat and ml-dtypes | 0 mismatches | 624,923 element triples, 0 mismatches, 0 residue checker errors | `python dv/tests/fma_lane/run.py` | 961144d |
| divide lane against SoftFloat: CI volume / full volume | 0 mismatches; full: >= 100,000 random pairs per format and operation | 46,880 / 822,582 elements, 0 mismatches; latencies as the chapter's table (full run before the reset test was added) | `python dv/tests/divsqrt/run.py` / `... --full` | 81e9bb1 / 545dd74 |
| converter against SoftFloat: CI volume / full volume | 0 mismatches; full: >= 100,000 per type pair | 113,090 / 4,817,090 conversions over 48 pairs, 0 mismatches (full run before slot 1's `act_i` was driven at random) | `python dv/tests/misc_cvt/run.py` / `... --full` | 545dd74 |
| FMA residue checks against planted faults (copies of the repository) | - | 5 of 6 flagged; the sixth changed no result and no residue | `python dv/tests/fma_lane/run.py --quick` on each copy | 782860c |
| lane-compare tests against planted faults (copies, CONFIG 1) | - | 5 of 5 flagged (2 two-pass, 3 four-pass); 1 of 1 in the random mix (LC_RESULT.PASSES saturating at 15) | `python dv/tests/top/run.py --config 1 --tests test_lane_compare,test_lane_compare_16,test_random_mix_lcmp` on each copy | 6403be3, 9f94baf |
| units of `ogv_top` as elaborated in the top level, each synthesized alone (`make synth` step 3; SDC I/O budget 20% on every port), CONFIG 0 | 400 MHz, >= 250 ps margin each | ogv_fma_pipe 295,735 cells, +252.5 ps; ogv_fma_pipe_1 295,165, +285.1; ogv_vrf 265,286, +1,105.7; ogv_lsu 137,457, +625.5; ogv_misc 111,601, +545.1; ogv_divsqrt 86,721, +468.0; ogv_commit 58,768, +770.1; ogv_cmd 20,623, +1,380.7; ogv_regs 8,659, +1,648.4; ogv_safety 8,309, +1,018.7; ogv_wb 4,463, +852.1; ogv_perf 755, +1,684.8 (setup WS; hold WS +10.5 to +59.8 ps); ogv_issue 85,357, +424.7 (hold +46.3), so the glue and the whole-design timing did not run | `make synth` (`bash syn/run_units.sh edge`) | 9c09c29 |
| feed-through check on the unit netlists of `make synth`, CONFIG 0 | no unlisted path, none over its budget | pass: ogv_commit (alloc.uop to alloc.ready 729.9 ps, budget 750), ogv_vrf (22 paths), ogv_cmd, ogv_wb (271), ogv_safety, ogv_regs, ogv_perf; fail: ogv_misc (ctl.flush to wr.req 230.7 ps and to fwd_pend_o 205.9 ps, budget 200), ogv_divsqrt (ctl.flush to wr.req 202.1 ps, budget 200); ogv_fma_pipe and ogv_fma_pipe_1 (16 paths each, all listed; `beat.valid` to `perf_beat_o` 117.7 ps, budget 100); ogv_lsu (8 paths, all listed; `ctl.flush` to `ld_wr.req` 387.3 ps, budget 250); ogv_issue (121 paths, all listed, 16 over their budgets); the whole ogv_top (glue and units linked, top-level port to port): no path, as its table lists (`OGV_UNITS=ogv_top bash syn/feedthrough.sh --no-synth edge`) | `OGV_UNITS="..." bash syn/feedthrough.sh edge` | 9c09c29 |
| FMA lane alone, synthesis | 400 MHz, >= 250 ps margin | not met: 61,214 cells, 7,113 um2, setup WS +105.2 ps (S1 control registers from the format input), TNS 0, hold WS +47.5 ps; the S1 rewrite of 9292a39 not synthesized | `bash syn/run_synth.sh edge ogv_fma_lane` | 7d3550e |
| FMA pipe alone (pipe 0 of CONFIG 0) | 400 MHz, >= 250 ps margin | 289,442 cells, 34,061 um2, setup WS +8.9 ps, TNS 0, hold WS +46.5 ps; not synthesized alone since the residue checks moved to S6 | `bash syn/run_synth.sh edge ogv_fma_pipe_syn` | 8c37353 |
| issue unit alone | 400 MHz, >= 250 ps margin | 79,767 cells, 9,569 um2, setup WS +159.6 ps, TNS 0, hold WS +46.3 ps; not synthesized alone since the two-entry issue register and the registered write events | `bash syn/run_synth.sh edge ogv_issue_syn` | 5612914 |
| divide unit alone / its lane core alone | 400 MHz, >= 250 ps margin | 86,035 cells, 10,361.1 um2, setup WS +538.8 ps, TNS 0, hold +47.4 ps / 16,645 cells, +367.9 ps, hold +48.0 ps (lane core on 8c37353) | `bash syn/run_synth.sh edge ogv_divsqrt_syn` / `... edge ogv_div_lane` | 9f341db |
| misc and convert pipe alone | 400 MHz | 109,077 cells, 13,150.0 um2, setup WS +339.6 ps, hold WS +46.8 ps | `bash syn/run_synth.sh edge ogv_misc_syn` | 8c37353 |
| load-store unit alone | 400 MHz, >= 250 ps margin | 137,272 cells (44 macros), 21,509.4 um2, setup WS +717.0 ps, TNS 0, hold WS +7.5 ps | `bash syn/run_synth.sh edge ogv_lsu_syn` | e207822 |
| commit unit alone (completion queue, history buffer) | 400 MHz | 58,978 cells, setup WS +852.2 ps, TNS 0, hold WS +10.5 ps | `bash syn/run_synth.sh edge ogv_commit_syn` | 0215b6a |
| writeback network alone / with the register file | 400 MHz | 5,093 cells, setup WS +781.5 ps / 270,480 cells, +1,010.4 ps; hold +49.9 ps | `bash syn/run_synth.sh edge ogv_wb_syn` / `... edge ogv_vrf_wb_syn` | 8c37353 |
| register file alone | 400 MHz | 262,917 cells, 30,061.6 um2, setup WS +1,068.3 ps, hold WS +48.5 ps | `bash syn/run_synth.sh edge ogv_vrf_syn` | 8c37353 |
| safety manager alone | 400 MHz | 8,010 cells, setup WS +1,011.1 ps, hold WS +52.5 ps | `bash syn/run_synth.sh edge ogv_safety_syn` | 8c37353 |
| command front end alone | 400 MHz | 20,607 cells, setup WS +1,395.9 ps, hold WS +48.2 ps | `bash syn/run_synth.sh edge ogv_cmd_syn` | 8c37353 |
| register block alone (`clk` / `pclk`) | 400 MHz / 100 MHz | 8,582 cells, setup WS +1,643.0 / +7,792.9 ps, hold WS +47.4 ps; crossings not timed | `bash syn/run_synth.sh edge ogv_regs_syn` | 8c37353 |

Each unit chapter's Timing section gives the worst paths of its run.

## Known issues

Tests named `suite::test` in "Failing tests" fail today and `make test`
accepts them, failing on any other failure; tests named in the other lists
pass and are not accepted as failures.

Failing tests:
- None: every test of `make test` passes.

Targets and sign-off checks not met or not shown:
- Main configuration at 400 MHz: the last whole-design figure is a miss
  (`make synth`, 8c37353, -697.0 ps: a path across five units, load-data
  token to the front end's dequeue). The architecture chapter's cuts are in
  the RTL from 9c09c29, and that path is gone; `make synth` on it: setup WS
  -681.8 ps, TNS -1,689,649.4 ps, hold WS +7.5 ps (slow corner,
  post-synthesis). The worst path now crosses three units: an FMA pipe's
  in-flight stage record (`flt_*`) through the issue unit's other-pipe
  sequencer launch (`fma_beat.valid`, `rd_en`) and that pipe's read request
  into the register file's read register (two listed feed-throughs, issue
  and FMA pipe, on one path). The run's link check also failed on Liberty
  warnings of the fast-corner cells (Warning 1111), which the script took
  for a link fault; the figures were read from its report. The check is now
  `syn/sta_log_check.sh` (link faults, errors and unknown warnings fail; the
  three Liberty warnings it accepts are listed in it with their reasons);
  on that run's log it finds no link fault.
- `make elab` spends about 40 min (18 to 21 min of CPU) in slang reading
  CONFIG 0 (13 min for CONFIG 1), so the CI command took 48 min 40 s on the
  loaded machine (aim: half an hour); the cause in the front end was not
  looked into.
- Feed-through check, CONFIG 0 (`syn/feedthrough.sh`): the misc pipe's
  `ctl.flush` to `fwd_pend_o` (205.9 ps) and to `wr.req` (230.7 ps) and the
  divide unit's `ctl.flush` to `wr.req` (202.1 ps) exceed the 200 ps budget
  of their chapters, and so does the FMA pipes' `beat.valid` to
  `perf_beat_o` (117.7 ps, budget 100) and the LSU's `ctl.flush` to
  `ld_wr.req` (387.3 ps, budget 250), and 16 of the issue unit's 121 paths
  (its flush, VRF-clear and unit-ready inputs into `alloc.valid`, the unit
  valids and the FMA launch, up to 851.5 ps against budgets of 150 to 400
  ps written before any measurement); every path found is listed. The
  whole top's port-to-port check (table `ogv_top`, integration guide) passes
  in CONFIG 0; the check was not run on CONFIG 1 with the new RTL (CONFIG 1
  ran on the front end, writeback network, safety manager, register block
  and performance counters of 6ab273f only), so `make feedthrough` fails. The
  misc pipe's and the divide unit's `ctl.flush` paths to `wr.req` and
  `fwd_pend_o` were removed from the RTL later; the check has not been run
  on that RTL.
- The architecture chapter's 250 ps margin per unit alone: met by the divide
  unit (+538.8 ps, 9f341db) and the load-store unit (+717.0 ps, e207822)
  after their changes; the FMA lane alone is at +105.2 ps (7d3550e, S1
  exponent sums from the format input; the carry-save rewrite of 9292a39
  that aims at it is not synthesized); the FMA pipes (+252.5 and +285.1
  ps), misc pipe (+545.1), register file (+1,105.7) and the units that did
  not change keep it (`make synth` step 3, results table); the issue unit
  too (+424.7 ps, was +159.6).
- The feed-through rule is broken on the VRF write path of the load data:
  the load path's write request comes from its scoreboard-view check and
  its flush gate, in the cycle in which the writeback network grants and
  writes it (a second feed-through after the writer's own); cutting it
  needs the write request decided a cycle ahead (a second realigned-beat
  entry). Listed in the LSU chapter's Timing budget. The misc pipe (a write
  register entered after its check), the divide unit and the FMA pipes
  drive `wr.req` from flops without the flush gate, and the misc pipe's
  `fwd_pend_o` leaves its write register without it (misc, divide and FMA
  pipe chapters); `syn/feedthrough.sh` has not been run on that RTL.
- `make pnr` not passed: units whose elaborated netlist is unchanged since
  4276cc4 were laid out on that RTL (results table); the issue unit, LSU,
  misc pipe, divide unit and FMA pipe changed for the unit-boundary cuts and
  were not laid out; its gate-level test call not run; units are laid out
  alone against 20% I/O budgets, so paths between units are not laid out
  together.
- Mutants: m01 is proved equivalent by eqy (`dv/formal/fma_m01/`, in
  `make formal`, both path widths) on the aligner with its inputs constrained
  as the formatter drives them and its extension observed as the residue path
  reads it, each fact proved by SymbiYosys (`dv/formal/fma_align`,
  `dv/formal/fma_res_far`, no concurrent twin in Verilator: proof wrappers,
  not checker properties); that the extension reaches only the residue path
  is read from the lane's connections; m23 and m25 are waived, argued from
  the code, not proved.
- Coverage under 90% in divsqrt and pkg (lines 79.4%, 42.9%: Verilator 5.052
  appears not to count a `case` item's `return`; not checked on a reduced
  example) and regs (branches 89.7%: no test writes AXI_ATTR byte strobes,
  holds BREADY or RREADY low, or reads the shadowed and performance registers).
- CI time on the newest RTL was measured on a loaded machine only (31 min
  46 s, aim half an hour); `make coverage` (45 min 46 s) and `make mutants`
  (about 4 min per top-level mutant) stay out of CI for their time.
- Long seeds of the top suite ran in part: 41 of 400 random-test simulations
  (RTL of 6bbf880, stopped after 40 min), 40 passed; the failure
  (`top::TestLdstUnit`, CONFIG 1 seed 32) was a stimulus weakness, mended;
  the other seeds were not run, and none on the release candidate.
- Coverage (c5d1af4) and mutants (28aa4d8, c2e1e82) were not run again on
  the release candidate.

Features not built:
- Second release, not in release 1.0: FP8 E4M3 and E5M2 with FDOT4, ordered
  and tree reductions, segmented and fault-only-first accesses, the
  register-file ECC scrubber (a corrected word is reported on every read and
  not written back), clock gating with quiesce (`test_en_i` unused).
- Divide and square root never take the lane-compare diagnostic: they are
  not FMA-pipe commands, and the diagnostic arms the next FMA-pipe command.
- Divide lane injection flips its recurrence and rounder checks together
  (both reported as BLK_DIV); the rounder check alone fired only in a probe.

Weaknesses and untested areas:
- Paths between units are timed only in a whole-design synthesis (the last,
  on 8c37353, fails): the shared read-port round trip to the scoreboard, the LSU read events (1,432.7 ps)
  and the misc `rd_req_o` (1,660.4 ps) against 500 ps budgets, the writers'
  registers before the write request, the FMA operand stage behind the VRF
  read data, the history-buffer fit check; the VRF history port is timed
  with flop arrays only. Synthesis wrappers are only format-checked by lint.
- Residue checks miss FMA exponent, sign and special results, a far addend
  past its sticky bit, rounder exponent and packing, result muxes, operand
  and hold registers (LZA: leading-one check), converter negation, exponent,
  sticky, rounding decision, range and saturation, and the short misc
  operations; no suite test injects a convert check (probes only).
- Lane compare covers results and flags at writeback (not operand stage,
  holds or merges; injection at writeback). `top::TestRandomMixLcmp` never
  overlaps diagnostics, uses no trap enables or read errors, flips only the
  first pass of beat 0, has few widening targets and ran long on four seeds;
  diagnosed dependent distances are derived; LC_PASSCNT saturation not run.
- Gate-level test: no delays, netlist before placement; the sequence with a
  trap and its restore, a DIV and a MISC command ran on the Yosys-flattened
  RTL in Icarus only (`bash syn/run_gls.sh safety --rtl`, 28ae3e1), not on a
  netlist (last netlist run: 8c37353, the shorter sequence); no register or
  error path; relies on Icarus ordering cell outputs after macro-model
  blocks.
- Unit-boundary checkers (`rtl/top/ogv_top_*_chk.sv`): `a_ready_occ` and
  `a_evt_after_take` fired on planted faults; `a_req_after_flush` and the
  other uop-checker assertions were never shown to fire on a fault.
- The registered shared-port requests cost a cycle per dependent misc link
  (MVVV and SGNJX 5, CVT 8 cycles, was 4 and 7) and one on a single DIV
  instruction (cause of the single-instruction cycle not traced); store data
  read through the VRF and index chaining one cycle later (chapters).
- Machine-check restore: LMUL-8 stalls on the fit check are unmeasured; a
  damaged word may be reported twice, or sit under a younger FLUSHED writer
  (neither arranged); a store cannot be undone, so tests arrange its checks.
- History-buffer bench: a retirement without `ctl.commit_valid` leaves its
  save bit unchecked; `alloc.ready` cycles, DIV and MISC reservations and the
  one-cycle freeing delay are not checked. FMA-kernel figures do not count
  history pushes (checked by `ogv_commit_hb_ctl_chk.a_alloc_save`).
- Issue: an FMA uop waits for room in every FMA queue; misc writes are not
  reserved at a fixed latency (WAW, WAR at write time); the pipe choice's tie
  rules and its d - 4 offset appear never to matter (reasoning, no test).
- The divide unit runs one destination beat at a time (beat j + 1 reads wait
  for the write of beat j: lane latency plus 7 cycles); no throughput is
  specified for the class.
- The load write-port bound (20 refused cycles; 16 before the four-pass
  FP16/BF16 diagnostic lengthened the FMA drain) excludes the scoreboard
  wait and is asserted only at the top level (the VRF bench has no hold).
- LSU: a lost AXI response holds its slot until reset (the timeout reports
  it); a read error in a beat holding an MPU-forbidden byte reports the
  permission fault; gathers and scatters issue one request per element; a UE
  in an index beat counts only if read before completion; a third unaligned
  stream re-reads the carried beat.
- LSU tests: MPU-against-read-error races are directed only (the mix sets no
  region); B reordering is left to chance in `lsu::test_random` and forced on
  `top::TestLdstUnit`'s last group only; memories apply writes in W order
  (only `lsu::test_write_order` sees the cross-ID wait); a bus copy while an
  indexed store's reader holds the port, and an element wrapping the bench
  model's image, are arranged by no test; the carried beat's acknowledge rule
  has one test (`lsu::test_carry_order`); directed tests do not log reordering.
- `top::TestPerfStall` takes its stall count from internal handshakes;
  `top::TestStoreFwd` sends without `s_cmd` pauses; fault-latency tests start
  at the stimulus as the testbench places it and assume the first beat.
- A front-end watchdog expiry completes MCHECK only when the uop is in the
  output stage; an incomplete frame gets the report, no response.
- VRF macros and the history read assume a same-cycle read and write of one
  address return the old word (safety-monitor configuration).
- Verilator is two-state (`$isunknown` cannot fire). The safety, VRF,
  history-buffer and watchdog checkers compare a registered expected state,
  as `|=>` with `$past` failed there without a design fault (cause not
  found; other `|=>` checkers not reviewed); the safety checker reads the report vector, not the ports or the
  lane-compare state; first-error, reply-hold and apply checks were never
  tried against a planted fault.
- Formal induction invariants on internal pointers have no concurrent twin;
  the fixed-priority arbiter's twins run only in the common suite's harness.
- A cycle watchdog is in the register bench; top and commit benches have
  their own bounds; the other benches were not checked for one.
- `make test`: a suite stopped at its time-out loses its job slots; a
  Verilator build holds one slot but compiles with two jobs.
- The 100-column check covers `rtl/` only; `doc/` has longer lines.
