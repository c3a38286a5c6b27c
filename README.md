# Ogive-VFU

Ogive-VFU is a multi-format vector floating-point unit IP for industrial edge
SoCs. A host core pushes commands over an AXI4-Stream subordinate and reads
responses from an AXI4-Stream manager; data moves through an AXI4 manager,
and registers sit behind an AXI4-Lite subordinate on a separate register
clock. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`); each unit chapter has the unit's timing, its budgets and
the figures of its runs.

## Releases

- **Release 1.0** is commit **9bb7b96** (VERSION `0x00010000`). Its figures
  and the parts of its sign-off that did not run are in the chapter
  "Measured results of earlier commits" (`doc/results.rst`); no more runs go
  to its RTL.
- **Release 2.0 candidate** is commit **c015353** (VERSION `0x00020000`): the
  first- and second-release features on one commit, with FP8 (FDOT4 and the
  FP8 conversions) at the top level, the FMA lane's stage blocks and narrow
  path, the FMA pipe's in-flight view shift register and the flush copies.
  Its sign-off has not run in full: what ran is in the results table, what
  did not is in the known issues. The release is not signed off, and it
  cannot be on that commit: it carries the defects listed below, among them
  a store hang and a silent data corruption, which are mended on main only.
- **Mended on main after c015353** (each with top-level tests in both
  configurations that fail on the candidate's RTL):
  - an uncorrectable error in an index beat machine-checked every later
    clean load or store of that load slot or store entry
    (`test_idx_ue_*`);
  - the AXI4 W channel waited for AWREADY, so stores hung against a
    subordinate that waits for a burst's write data before it raises
    AWREADY; W is now offered once its AW is presented (`test_axi_aw_after_w`, `test_axi_w_after_aw`);
  - a reset of one clock domain alone replayed the last register access or
    delivered a stale reply; the register crossing is now a four-phase
    handshake (`test_rst_alone_*`, `test_prst_alone_lc`,
    `test_reset_alone_even`, register bench `test_regs_*rst_*`);
  - the misc pipe wrote an uncorrectable tail-merge word back under new
    check bits; it is now a machine check (`test_misc_merge_ue*`);
  - tree reductions raised the flags and traps of combines the tree order
    does not perform (`test_red_tree_flags*`);
  - an uncorrectable word that a read had already reported (the
    machine-checked instruction's own merge or source read, a store's data
    read, an older or a flushed reader, the scrubber) was reported again by
    the history buffer's restore of its saved copy; the VRF now marks each
    lane word that a read reported since its last write, the mark is saved
    with the word, and the restore does not report a marked word
    (`test_ecc_report_once`, `test_ecc_report_other_reader`,
    `test_ecc_report_trap_restore`, history-buffer bench
    `test_commit_hb_rep`, VRF bench `test_vrf_ue_mark`);
  - the same upset was still reported twice when a read came after the
    save of a lane word that the saving write left unwritten, when a word
    that a read had reported was restored twice, and when one instruction
    read the word in two cycles (VS1 = VS2, a merge and a source read, a
    widening source beat). The VRF now reports once per reading
    instruction (the read ports carry its tag), counts reports instead of
    cycles, reports nothing for a read held past its instruction's flush,
    a restore write puts back the marks of the save, and the restore takes
    the mark of a lane word the saving write left unwritten from the VRF
    (`test_ecc_report_after_save`, `test_ecc_report_save_nx`,
    `test_ecc_report_twice`, `test_ecc_report_fma_rd`,
    `test_ecc_report_restore2`, `test_ecc_report_again`; VRF bench
    `test_vrf_ue_*`, history-buffer bench `test_commit_hb_rep_*`).
- **Third-release work on main after c015353:** the overlapped divide and
  square-root unit. Element masking, ECC on the load-store buffers and
  coalesced indexed accesses are not built.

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

First release:
- Commands: a 64-bit word plus scalar beats; one response each, in order (OK,
  TRAP, MCHECK, FLUSHED), BUS_ERROR for a late store write error.
- Per-command VL, SEW 8/16/32/64, LMUL 1 to 8; five rounding modes, static
  or dynamic; trap enables, clear trap, fence.
- FMA pipes: fused multiply-add (four sign variants), add, subtract,
  multiply in FP64, paired FP32, FP16, BF16 and widening FP16/BF16 to FP32;
  hardware subnormals; one shared radix-4 Booth multiplier per lane; a wide
  (FP64) and a narrow (32-bit formats and FDOT4) path; single rounding.
- Precise traps (lowest faulting element) and machine checks (ECC, AXI
  timeout, watchdog, residue, lane compare); a history buffer per VRF bank
  restores overwritten destinations youngest-first.
- Mod-15 residue checks with error injection on every FMA lane block, the
  divide recurrence and rounder, and the converters.
- Misc and convert pipe (compare, min/max, classify, sign injection, moves,
  conversions among FP64/32/16, BF16, FP8, int32/64, uint32/64); divide and
  square root on a radix-4 digit-recurrence core per lane with early exit
  and abort.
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

Second release (all in both configurations, wired into `ogv_top`):

| feature | built | top-level tests against the model |
|---|---|---|
| FP8 E4M3 / E5M2: FDOT4 (vector-vector and vector-scalar) | the FMA lane's FDOT4 datapath (products from the shared Booth array, exact fixed-point sum, the narrow path's adder, normalizer and rounder) with residue checks; issued as an FP32 multiply-accumulate | `test_fdot4_*`, `test_random_mix_fp8`, `test_perf_fdot4` |
| FP8 conversions to and from FP32, FP16, BF16, with saturation | the converter's FP8 unpacker and the single-rounding rounder's FP8 mode; front-end legality | `test_cvt_fp8*` |
| ordered and tree reductions (sum, max, min, widening sums) | FMA pipe reduction sequencer, partial hold and swap network | `test_red_*`, `test_random_mix_red`, `test_perf_red` |
| segmented and fault-only-first accesses, SEW 8 loads and stores | field distribution network in the LSU, front-end VL hold, commit VL broadcast | `test_seg_*`, `test_fof*`, `test_ldst_sew8`, `test_random_mix_seg`, `test_perf_seg`, `test_perf_fof_hold` |
| register-file ECC scrubber | walk, bounded-wait read, lowest-priority write-back, read-correct queue, SCRUB registers | `test_scrub_*`, `test_regs_scrub`, `test_perf_scrub` |
| clock gating and the quiesce handshake | seven gated regions through `ogv_clk_gate`, CG_CTRL, PERF_GATED, `quiesce_req_i` / `quiesce_ack_o` | `test_cg_counts`, `test_quiesce_*`; the performance tests run with gating on |

Third release, on main after the candidate:

| feature | built | tests |
|---|---|---|
| overlapped divide and square root | a five-stage lane pipeline that takes the next element with two digits left; operand buffer, context FIFO and write buffer in the unit | lane bench `test_div_overlap*`, top level `test_div_stream*`, `test_perf_div_stream` |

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
| `make test` | `dv/run_tests.py`: every unit and top-level suite in CI mode, side by side (`TEST_JOBS=N` job slots; the top-level simulations longest first, from `dv/tests/top/durations.tsv`); each suite's log in `build/logs/<suite>.log`; ends with `N passed, N failed` |
| `make elab` | `lint/run_elab.sh`: Yosys elaboration per configuration (no latch, loop, undriven or multiply driven net); prints each configuration's wall time |
| `make formal` | `dv/formal/run_formal.sh`: SymbiYosys and eqy proofs (25 tasks); a missing tool, an undecided or timed-out task fails |
| `make coverage` | top-level CI-mode tests on coverage builds, then `dv/coverage/report.py` (`build/coverage/summary.txt`, `uncovered.txt`); fails under 90% or on a cover bin never hit |
| `make mutants` | `dv/mutants/run_mutants.py` (`--ids m01,m02` runs some): each fault of `dv/mutants/mutants.tsv` in a copy under `build/mutants/` against its test |
| `make test-long` | the same suites with the full iteration counts and the long seeds |
| `make synth` | ASAP7 synthesis and timing of the main configuration unit by unit (`syn/run_units.sh edge`) |
| `make feedthrough` | every unit's input-to-output paths on its netlist against its chapter's feed-through table, and the whole top's port-to-port paths against the integration guide's, both configurations (`syn/feedthrough.sh`; not in CI) |
| `make pnr` | layout of the safety-monitor configuration (`syn/run_pnr.sh safety`): the unit-by-unit synthesis (`syn/run_units.sh safety netlists`), the gate-level test on the glue's netlist linked with every unit's, then each unit module laid out from that same netlist in its synthesis folder; the glue is not laid out |
| `make gls` | gate-level test alone, in Icarus, on the glue's netlist linked with the unit netlists of `bash syn/run_units.sh safety netlists` or `make pnr`; `bash syn/run_gls.sh safety --flat` runs it on the flat netlist of `bash syn/run_synth.sh safety` (laid out nowhere), `--rtl` on the RTL |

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
commit whose RTL it ran on. Rows on 9d231fc come from the `.ci/run` of
main, whose RTL is the candidate's (c015353) with the overlapped divide
unit; the other rows were run on the feature's own commit before the merge,
with the same RTL of that unit unless the row says otherwise. Synthesis figures are
post-synthesis at the ASAP7 slow corner (no placement or wires); a unit
alone is timed with the SDC's 20% I/O budget on every port. CONFIG 0 is
the main configuration. Figures of release 1.0 and of the second-release
work before the candidate are in `doc/results.rst`.

| figure | requirement | measured | command | RTL |
|---|---|---|---|---|
| `.ci/run` on main (clean clone, empty `HOME`) | every target passes; aim: half an hour | passes in 55 min 54 s on 03784e5 beside a unit layout (two cores): lint, elab (CONFIG 0 274 s, CONFIG 1 103 s) and formal (25 of 25, 228 s) pass; `make test` 646 passed, 0 failed, no known failure (the top suite 316 simulations in 3,331 s on 8 job slots, against its 3,600 s time-out; CONFIG 0 build 1,099 s); the later commits change only the durations table and this README | `.ci/run` | 03784e5 |
| elaboration time, `make elab` | a few minutes per configuration | CONFIG 0 146 s, CONFIG 1 50 s, side by side, load average about 28 (were 42 min 53 s and 8 min 10 s on 1ff9df1 at a load of about 24); the construct was a constant function in the residue generator's untaken generate branch, run to the elaborator's step limit in every instance, and the SECDED column search per bit; the netlist's `stat` is identical | `bash lint/run_elab.sh` | 43566f4 |
| formal | every proof decided and passing | 25 of 25 tasks proved (211 s), the clock-gate region's hold counter, the quiesce sequencer and the scrubber's read-wait bound among them | `make formal` | df05620 |
| FDOT4 kernel, 8 accumulators, 1,000 instructions, CONFIG 0 | >= 60 FP8 products/cycle | 62.93 (1,000 instructions in 1,017 cycles; 31.7 vector-scalar, two stream beats per command) | `python dv/tests/top/run.py --config 0 --tests test_perf_fdot4` | 9d231fc |
| dependent FDOT4 accumulation, CONFIG 0 | <= 6 cycles | 6.00 cycles | same | 9d231fc |
| FP32 FMA kernel, CONFIG 0 | >= 15 FMAs/cycle | 15.73 (the same with the DZ trap enabled) | `... --tests test_perf_fma_kernel` | 9d231fc |
| dependent FMA issue distance, CONFIG 0 | FP32/FP16/BF16 <= 6, FP64 <= 7 cycles | 6 / 6 / 6, 7 | `... --tests test_perf_fma_latency` | 9d231fc |
| FP32 axpy, 100-cycle read latency, CONFIG 0 | >= 85% of R beats busy | 88.6% | `... --tests test_perf_axpy` | 9d231fc |
| tree / ordered FP32 sums, CONFIG 0 | 16 elements <= 60, 128 <= 100; ordered <= 6 VL + 20 cycles | tree 44, 76; ordered VL 1, 2, 16, 64, 128: 18, 24, 108, 396, 780 cycles | `... --tests test_perf_red` | 9d231fc |
| segmented FP32 loads / stores, CONFIG 0 | >= 70% of R / W beats busy | loads NF 2 71.5%, NF 4 70.9%; stores 99.6%, 99.6% | `... --tests test_perf_seg` | 9d231fc |
| FP32 kernel with the scrubber at 16 cycles, CONFIG 0 | >= 15 FMAs/cycle | 15.73; a full pass 1,024 cycles idle and under a stream (bound 1,032) | `... --tests test_perf_scrub` | 9d231fc |
| residue / ECC error to fault level and interrupt | within 8 cycles | residue 2 / 4 cycles for every block, the FP64 rounder's check 3 / 5 (it compares a cycle later, in S7; CONFIG 1, ff812e3); FDOT4 checkers 2 / 4 in every slot (1ff9df1) | `... --tests test_residue_fault,test_fdot4_residue` | ff812e3, 1ff9df1 |
| FMA lane against SoftFloat, ml-dtypes and the exact FP8 model, full volume | 0 mismatches; >= 100,000 FDOT4 per format pair | 658,261 FMA triples, 665,744 FDOT4 elements (166,436 per format pair), 0 mismatches, 0 residue errors | `python dv/tests/fma_lane/run.py --full` | ff812e3 |
| FMA lane alone with FDOT4 (behind an input register stage) | FDOT4 adds <= 20% to 61,775 cells (<= 74,130); >= 250 ps setup slack | not met on cells: 86,094 cells (90,449 on 1ff9df1; the narrow path's 119-bit field saved 5,860), 10,091.5 um2, setup WS +308.6 ps (the lane's `res_err_o` output), hold WS +48.7 ps | `bash syn/run_synth.sh edge ogv_fma_lane_syn` | ff812e3 |
| converter against SoftFloat, ml-dtypes and the exact FP8 model | 0 mismatches, every FP8 pair, mode and SAT | CI volume 470,663 conversions (66 pairs, 18 of them FP8), full volume 12,064,853, 0 mismatches | `python dv/tests/misc_cvt/run.py [--full]` | 8fe991d |
| misc and convert pipe alone, CONFIG 0 | >= 250 ps setup slack | 116,103 cells (112,124 before FP8), 14,052.2 um2, setup WS +528.8 ps, hold WS +47.3 ps | `bash syn/run_synth.sh edge ogv_misc_syn` | 8fe991d |
| commit unit alone with the flush copies, CONFIG 0 | >= 250 ps setup slack | 59,225 cells, setup WS +805.1 ps, hold WS +10.5 ps; the netlist keeps the 11 flush flops apart | `bash syn/run_synth.sh edge ogv_commit_syn` | 68458e9 |
| issue unit's feed-through paths, CONFIG 1 | every path listed and within its budget | not met: of 112 paths every listed one is within budget (the flush into `alloc.valid` 8.1 ps against 250; no ready input reaches `alloc.valid`), 25 paths into `fma_beat[0].nocnt` and `.ldec` are not listed | `OGV_UNITS=ogv_issue bash syn/feedthrough.sh safety` | 68458e9 |
| gate-level test sequence on the RTL (Icarus) | from X every control output known after reset; the sequence equal to the model | 3 of 3 pass: FDOT4, FP8 conversions, segmented and fault-only-first accesses, a scrubber correction, quiesce and resume, tree and ordered reductions (Icarus compile 290 s, simulation 42 s) | `bash syn/run_gls.sh safety --rtl` | 510d2f0 |
| safety-monitor layout of ogv_cg, ogv_perf, ogv_safety, ogv_regs, ogv_cmd (unit netlists of the gate-level test; their RTL is unchanged on main) | every net routed, 0 DRC, no negative slack at WC and BC | each routed, 0 DRC; setup WS WC / BC, hold WS WC / BC (ps): ogv_cg (183 cells) +624.7 / +691.6, +98.1 / +48.0; ogv_perf (1,778) +1,500.0 / +1,500.0, +110.8 / +50.2; ogv_safety (2,224) +1,281.6 / +1,666.8, +102.7 / +50.5; ogv_regs (5,056) +1,361.7 / +1,709.6, +94.3 / +45.4; ogv_cmd (8,150) +974.1 / +1,421.0, +94.7 / +47.5 | `make pnr` | 9e98660 |
| safety-monitor layout of ogv_wb, ogv_vrf, ogv_commit, ogv_divsqrt (unit netlists of the gate-level test of e23a6f5) | every net routed, 0 DRC, no negative slack at WC and BC | each routed, 0 DRC; setup WS WC / BC, hold WS WC / BC (ps): ogv_wb (1,624 cells, 20% utilization) +552.4 / +1,065.8, +104.1 / +51.3; ogv_vrf (8,735) +493.2 / +1,156.0, +100.4 / +9.1; ogv_commit (17,206) +602.5 / +1,081.3, +97.7 / +29.8; ogv_divsqrt (29,316; resumed from global routing on eight cores, 10 GB) +183.7 / +1,381.3, +91.0 / +43.9 | `bash syn/run_pnr.sh safety ogv_wb,ogv_vrf,ogv_commit`, then `... safety ogv_divsqrt` | e23a6f5 |
| gate-level test on the safety-monitor unit netlists (the netlists `make pnr` lays out) | from X every control output known after reset; the sequence equal to the model | 3 of 3 pass on the glue's netlist linked with the 13 unit netlists, 364,974 cells (unit synthesis 1,976 s with two jobs, then 276 s for the units the restore-mark change touched; Icarus compile 59 s, simulation 145 s); on 9e98660, 362,053 cells, the same 3 of 3 passed, and on cab4ad1 a copy of the glue netlist with the core reset synchronizer's reset pins tied high fails all three (outputs X from 9.75 ns) | `bash syn/run_units.sh safety netlists`, then `make gls` | e23a6f5, 9e98660, cab4ad1 |
| overlapped divide: recurrence busy from first to last iteration, LMUL-8 streams, CONFIG 0 | >= 90% per lane | 100.0% on every lane (FP64 1,696 of 1,696 cycles, FP32 768 of 768, mixed 1,232 of 1,232); 70.8% / 52.4% on the unit before it | `... --tests test_perf_div_stream` | 48dfa4d |
| dependent DIV chain, CONFIG 0 (division / square root) | divide chapter: L + 10, 2 L + 12 | FP64 38 / 35, FP32 24 / 20, FP16 24 / 18, BF16 22 / 14 | `... --tests test_perf_div_latency` | 48dfa4d |
| divide unit alone, overlapped, CONFIG 0 | >= 250 ps setup slack | 96,139 cells (85,801 before), 12,103.8 um2, setup WS +529.2 ps, hold WS +47.6 ps | `bash syn/run_synth.sh edge ogv_divsqrt_syn` | 48dfa4d |
| safety-monitor layout of ogv_divsqrt | every net routed, 0 DRC, no negative slack at WC and BC | 25,788 cells, routed, 0 DRC, setup WS +144.5 / +1,344.5 ps, hold WS +87.9 / +41.7 ps (WC / BC); the candidate's elaborated unit differs from this one (known issues) | `bash syn/run_pnr.sh safety ogv_divsqrt` | 1ff9df1 |

## Known issues

Tests named `suite::test` in "Failing tests" fail today and `make test`
accepts them, failing on any other failure; tests named in the other lists
pass and are not accepted as failures.

Failing tests:
- none.

Tests run in one configuration only (`dv/tests/top/run.py`, ONE_CONFIG):
`test_ecc_report_after_save` and `test_ecc_report_save_nx` run in CONFIG 0
only; their case needs a lane word wholly past VL 2 in a written beat, and
CONFIG 1 has one lane word per beat.

Release 2.0 sign-off, not complete (the candidate c015353):
- `make pnr`: only ogv_divsqrt was attempted, on the RTL of 1ff9df1 (the
  candidate's divide unit differs only in a shift for a divide by two and
  the rounder's new FP8 parameter, tied off there; that the netlists are
  identical is not checked): the first run was killed by the kernel's
  out-of-memory killer in detailed routing (5.5 GB, beside eight engineers'
  builds), the second resumed from global routing, passed on 1ff9df1 (results table). The candidate's elaborated ogv_divsqrt is not the same netlist (the rounder's new FP8 input tied to zero, the shift for the divide by two; equivalence not proved), so the unit is laid out again on the candidate. On the candidate ogv_cg, ogv_perf, ogv_safety, ogv_vrf and ogv_wb elaborate to the same netlists as on 1ff9df1; ogv_cmd, ogv_commit, ogv_issue, ogv_lsu, ogv_misc, ogv_fma_pipe and ogv_regs differ.
  `make pnr` on main: the unit netlists of e23a6f5 (the per-instruction
  ECC report) pass the gate-level test (results table), and ogv_wb,
  ogv_vrf, ogv_commit and ogv_divsqrt were laid out from them (results
  table; ogv_wb's pin placement, which failed at 30% utilization on
  9e98660, fits at the 20% of the flow settings); ogv_misc was not laid
  out on main's RTL.
  ogv_cg, ogv_perf, ogv_safety, ogv_regs and ogv_cmd were laid out from
  the netlists of 9e98660, whose RTL of those units is main's. The run was
  stopped before the units above 45,000 cells (ogv_issue, ogv_lsu,
  ogv_fma_pipe), which the flow would lay out whole: their layout as
  sub-blocks (lane stage blocks and control) is not built, and no lane
  stage block of the FMA pipe was laid out; the clock tree has not built
  the gated clocks.
  The layout's work folders are outside the repository; `syn/run_pnr.sh
  safety <unit>` resumes a unit from its last finished step.
- `make gls` on the candidate's netlists did not run. It passes on the
  unit netlists of main (e23a6f5) and of cab4ad1, c5652f7 and 9e98660
  (results table), the netlists `make pnr` lays out.
- On main's RTL of the per-instruction ECC report (e23a6f5) `make synth`,
  `make feedthrough`, `make test-long`, `make coverage` and `make mutants`
  did not run; its new paths (the VRF's report and marks, the history
  buffer's delayed decision) have the layout figures above in the
  safety-monitor configuration only.
- The glue logic of `ogv_top` (the two reset synchronizers, the
  error-injection decode, the lane-compare merge and result select, the
  core idle term; 45 cells) is not laid out: `make pnr` lays out the unit
  modules only, so the reset synchronizers' recovery and removal checks
  after placement are not run. The glue is in the gate-level test.
- `make test-long` did not run on the candidate (0 of its random-test
  simulations); coverage did not run on the candidate; the 30 mutants were
  not re-run and the ten second-release mutants not drawn.
- `make synth` (the main configuration at 400 MHz) was not run on the
  candidate: the in-flight view shift register and the flush copies are
  in, but no whole-design figure exists after them (best figure: setup WS
  -430.1 ps on bb73575). The issue unit's and the FMA pipes' synthesis alone
  were stopped unfinished after 2 h and 1 h 32 min on the shared machine, so
  their 250 ps margin is not shown; the launch check a cycle ahead was not
  built, its need not measured.
- `make feedthrough`: the issue unit fails in CONFIG 1 on 25 unlisted paths
  into `fma_beat[0].nocnt` and `.ldec` (the pipe reads neither; results
  table); CONFIG 0 was stopped in the elaboration and has no figure.
- CI within half an hour: not met: 39 min 14 s on f685cfe (8 cores, nothing else running; the top suite 2,338 s, the CONFIG 0 top-level build 722 s of it), 55 min 54 s on 03784e5 beside a two-core layout (the top suite 3,331 s against its 3,600 s time-out, the CONFIG 0 build 1,099 s). The durations table now has a row for every test, so `test_red_vl_lmul` (CONFIG 0, 1,333 s there) starts first
- The candidate's register bench still expects VERSION 0x00010000, so
  `make test` fails its VERSION test on c015353; the expectation is
  corrected in 84ff8e6 (a test-only change).

Second release, not met or not shown:
- FMA lane area: with FDOT4 the lane is 86,094 cells against the limit of
  74,130 (20% over 61,775); the narrow path sized for FP32 and FDOT4 (a
  119-bit field) saved 5,860 cells, the rest of the growth is in the FDOT4
  blocks themselves (per-element suppression, the eight product shifters,
  the sum rows, the adder's operand reduction, the FDOT4 residue checks;
  shares not measured). One attempt; an FDOT4 datapath redesign is next.
  The FP32 FMA also runs in the 119-bit field, wider than the 74 bits it
  needs.
- FDOT4's exponents, shift amounts, special cases, exact-zero test and
  addend pass have no residue check, and the FP8 product and fixed-point
  sum checks share the multiplier's injection slot. The converter's FP8
  unpacker, packing, overflow, NaN and saturation selects have no residue
  check.
- Fault-only-first loads trim at the first bus beat that holds a faulting
  byte, so VL can end below the first faulting element, and a load whose
  element 0 shares a bus beat with a forbidden byte of a later element
  traps although element 0 is permitted. Strided segmented loads and
  stores move one element per single-beat burst. The front end holds every
  VL-dependent command behind a fault-only-first load until it commits
  (120 cycles measured on b789786).
- Widening reductions are limited to LMUL 4, like the other widening
  operations. No top-level test injects an ECC or residue error or runs the
  lane-compare diagnostic on a reduction.
- Issue: an FMA uop waits for room in every FMA queue, and both FMA pipes
  wake on any FMA uop.
- No random mix draws every command kind of both releases together; no mix
  draws FP8 conversions.
- The register file with the scrubber inside was not timed; the LSU with
  the segmented paths was not synthesized to the end (no 250 ps figure).
- While the AXI-timeout syndrome bit is set the quiesce drain does not wait
  for the LSU data paths to gate (a lost transaction holds its slot until
  reset).

Weaknesses and untested areas:
- FMA lane stage blocks: every residue checker sits in one block
  (`ogv_fma_lane_res`, S1 to S6) with combinational taps from the others;
  the formatter block has S1 feed-through outputs that only the bound FDOT4
  checker reads; the lane's `res_err_o` is a late output, not a register;
  the two rounder checks can compare in one cycle and then share a report
  bit (an injection goes to the FP64 check only). The narrow path's FDOT4
  addend takes a sticky bit where the wide path clamps; the argument that
  the difference is then never zero is on paper (FMA lane chapter), not
  proved.
- FMA pipe: its own flush clears its state through its own fan-out
  (unmeasured); checker-only record-decode signals remain. A reduction
  step's hold entries are read only after a read of the same program wrote
  them (read from the sequencer's program, not proved).
- FDOT4 tests: residue injections use finite non-zero operands only;
  lane-compare cases use no trap enables and never overlap; the chain test
  checks beat-level overlap on its first strip; the performance tests run
  without back-pressure; FDOT4 beside the scrubber or a quiesce is not
  tested; the FDOT4 ECC test lets one instruction read the damaged word.
- FP8 conversion tests: the CI run narrows two source groups of boundary
  values per pair (all with `--long`); the instruction-level self-test
  compares the directed modes with the model's own FP8 arithmetic (the
  element-level test against ml-dtypes' round to nearest and a neighbour
  search is the independent check).
- Overlapped divide: the lane's `in_ready_o` depends on a class decode of
  the presented operands; one operand buffer, so the recurrence idles when
  the reads take longer than the iteration (FP16 and BF16 square roots and
  BF16 division between beats, heavy shared-port contention; not
  measured); a context FIFO of two instructions; a division takes one
  cycle more than before; `ogv_divsqrt.sv` has about 600 lines of logic and
  `ogv_misc.sv` about 575. At the top level a beat's phase at a flush or
  an injection is swept, not observed, and the residue injection is made
  while the unit is idle.
- Front-end bench: commit's VL broadcast comes only while the front end is
  blocked; whether the hold keeps back unknown-class frames is not
  specified.
- Gate-level test: no delays, netlist before placement; the AXI memory
  has no back-pressure there; the quiesce part watches the ports only.
- `dv/tests/top/durations.tsv` (the order of the top-level simulations)
  was measured in a CI run beside a two-core layout, so its seconds are
  loaded figures; the longest CONFIG 0 test, `test_red_vl_lmul`, took
  1,333 s there. The formal properties' concurrent twins added with the
  second release were not shown to fire on a planted fault in Verilator.
- Post-synthesis timing has no wires, and ABC maps high-fanout nets as
  linear chains of fanout-10 buffers; the units are laid out alone against
  20% I/O budgets, so paths between units are not laid out together.
- Residue checks miss FMA exponent, sign and special results, a far addend
  past its sticky bit, rounder exponent and packing, result muxes, operand
  and hold registers, converter negation, exponent, sticky, rounding
  decision, range and saturation, and the short misc operations.
- Lane compare covers results and flags at writeback (not operand stage,
  holds or merges); `top::TestRandomMixLcmp` never overlaps diagnostics and
  uses no trap enables or read errors; LC_PASSCNT saturation not run.
- Unit-boundary checkers (`rtl/top/ogv_top_*_chk.sv`): `a_ready_occ` and
  `a_evt_after_take` fired on planted faults; the others were never shown to
  fire on a fault.
- The registered shared-port requests cost a cycle per dependent misc link
  (MVVV and SGNJX 5, CVT 8 cycles); a single MISC instruction takes a cycle
  more than the misc chapter's figure (cause not traced); a load beat is
  written one cycle later behind its write register; store data read
  through the VRF and index chaining one cycle later (chapters).
- Machine-check restore: LMUL-8 stalls on the fit check are unmeasured; a
  damaged word may sit under a younger FLUSHED writer (not arranged); a
  store cannot be undone, so tests arrange its checks.
- ECC_UE reports (programming model, Machine checks):
  - an FMA operand taken from the forwarding bus still reads the VRF, so a
    damaged stale word there is reported with no machine check (1; seen in
    a throwaway top-level probe before the per-instruction report);
  - a younger instruction that an older machine check flushes reports its
    own read of the same damaged word when that read came before or in the
    flush cycle, so the count is 1 or 2 by timing (the programming model's
    rule: a flushed instruction's reads up to its flush are reported);
  - a damaged word that the scrubber finds is reported on every pass and by
    every instruction that reads it (the scrubber chapter's rule: "one upset
    is reported once" is written for corrected words);
  - a restore reports once however many unreported damaged words it writes
    back (one machine check); the others are reported by their next
    reader, scrubber pass or restore;
  - a read that is orphaned by a flush still reports a corrected word on
    ECC_CE (the corrected-error report is per read, as before);
  - no top-level test holds a shared-port request across a flush (the case
    did not occur in any top-level or LSU bench run), so the orphaned
    read is exercised in the VRF bench only; nothing checks that a read's
    tag names a live completion-queue entry (a wrong tag would lose or
    merge reports).
- Commit unit: alone, the path from `alloc.uop` to `alloc.ready` takes
  853 ps against the commit chapter's 750 ps feed-through budget (833 ps
  before the per-instruction report; `bash syn/run_synth.sh edge
  ogv_commit_syn`, main configuration); `make feedthrough` was not run.
- Reference model: a load that traps after writing a beat that held an
  uncorrectable word is predicted TRAP, where the restore makes it MCHECK
  ECC_UE with the trap's element (programming model, traps); which beats a
  faulting load writes is not modelled. No top-level test draws the case.
  A trap whose restore writes back a damaged word saved by a younger
  writer completes MCHECK ECC_UE only when that writer wrote before the
  flush (timing): the model predicts it only when the test states those
  writes (`flushed_writes_saved`, after checking them), and TRAP otherwise.
- Register block: an access started while one domain alone is in reset may
  be dropped, and its AXI4-Lite response then never returns (integration
  guide, Clocks and resets: start no access during such a reset).
  `ogv_sync_pulse`, which no unit instantiates, replays a pulse after a
  reset of one side alone (reset both sides together). The four-phase
  register crossing returns `src_ready_o` 2 to 3 source plus 2 to 3
  destination cycles later than the two-phase one did (common cells
  chapter); the register bench's simulated access times did not change.
- New tests of the mends: `ogv_idx_ue_base` copies the load-slot and
  store-table sizes from the LSU chapter (no register reports them); the
  AXI4 checker's new assertions for a W burst ahead of its AW
  (`a_w_lead_len`, `a_w_lead_over`) were not shown to fire on a fault; no
  reduction vector can target UF (an add of a tiny sum is exact).
- History-buffer bench: a retirement without `ctl.commit_valid` leaves its
  save bit unchecked; `alloc.ready` cycles, DIV and MISC reservations and the
  one-cycle freeing delay are not checked.
- Issue: misc writes are not reserved at a fixed latency (WAW, WAR at write
  time); the pipe choice's tie rules appear never to matter (reasoning, no
  test).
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
  output stage. A frame that the host leaves incomplete gets no watchdog
  report (it is not a command of the queue yet) and completes normally once
  the host finishes it.
- VRF macros and the history read assume a same-cycle read and write of one
  address return the old word (safety-monitor configuration).
- Verilator is two-state (`$isunknown` cannot fire); several checkers
  compare a registered expected state, as `|=>` with `$past` failed there
  without a design fault (cause not found).
- Formal induction invariants on internal pointers have no concurrent twin.
- `make test`: a suite stopped at its time-out loses its job slots.
- The 100-column check covers `rtl/` only; `doc/` has longer lines.
