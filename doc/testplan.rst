Test plan
=========

This chapter describes how the top level ``ogv_top`` is verified: the
reference model, the verification environment, the protocol checkers, the
top-level tests with the features they cover, the cover points, how expected
values are produced and which seeds are run. Unit test benches are described
in their units' chapters and in the lane test plans (FMA lane, divide
lane, converter).

Reference model
---------------

``dv/model`` is one transaction-level model of the block, written from the
programming model chapter of the specification and not from the RTL.

- It is instruction-accurate, not cycle-accurate. ``OgvModel.execute()`` takes
  one command frame (command word and scalar beats) in program order and
  returns the expected in-order response (``None`` for a suppressed OK) and
  any asynchronous BUS_ERROR responses, and updates the architectural state.
- State: the VRF (32 x VLEN bits, zero after reset), VL, SEW, LMUL (reset 0,
  32, 1), the dynamic rounding mode (reset RNE), the trap enables, the accrued
  flags, the trapped state and the sequence counter. Memory is the test's
  byte-addressed image (``MemImage``), updated by stores, with the test's
  read and write error maps (bus-beat-aligned addresses that answer SLVERR
  or DECERR) and the set of bytes whose contents the specification leaves
  unspecified (bytes written by a store whose write response failed).
- Commands: every command of the programming model. Configuration (SETVL,
  SETRM, SETTRAP, CLRTRAP, FENCE, GETFLAGS, CLRFLAGS); the FMA class (all 12
  functions, vector-vector and vector-scalar, FP64, FP32, FP16, BF16,
  widening FP16/BF16 to FP32; FDOT4 with E4M3 and E5M2 sources, section FP8
  and FDOT4 at the top level); DIV (DIV, RDIV, SQRT); MISC (MIN, MAX, sign
  injection, compares, CLASS, moves, MVFS, conversions among the FP formats
  and to and from int32, uint32, int64, uint64 with saturation); LOAD and
  STORE (unit stride, strided, indexed) with misaligned-element, MPU and
  read-error faults; every legality rule; FP traps (lowest trapping element,
  cause FP, the instruction's flags); FLUSHED until CLRTRAP; accrued flags of
  committed OK commands only.
- Units present: the model takes the set of units of the build under test
  (``OGV_UNITS``, default ``FMA,DIV,LOAD,STORE``) and the load/store functions of
  the build (``OGV_LS_FUNCTS``, default unit stride only). Commands of an
  absent unit are predicted ILLEGAL, as the specification's legality rules
  require.
- A trapping instruction (FP trap, access fault, ILLEGAL) changes no
  architectural state: its destination and memory are unchanged, as after
  the history-buffer restore the specification describes.
- Uncorrectable VRF words: a test that injects a double-bit error names the
  word (``inject_ecc_ue(reg, beat, lane)``); a later instruction that reads
  that beat as an operand (FMA sources, the accumulator of the
  multiply-accumulate functions, store data, index vectors) completes MCHECK
  with cause ECC_UE, flags 0 and element 0 (not known) and traps; a write of
  the whole word clears it. Machine checks whose timing an instruction-level
  model cannot know (watchdog, AXI timeout) are set by the test in the cycle
  the fault report is seen (``OgvScoreboard.machine_check``: the youngest
  command's expected response becomes MCHECK with that cause).

Arithmetic
~~~~~~~~~~

- FP64, FP32 and FP16 results and flags come from softfloatpy (Berkeley
  SoftFloat, RISC-V specialization), with the rounding mode set per element
  (RNE = NEAR_EVEN, RTZ = MIN_MAG, RDN = MIN, RUP = MAX, RMM = NEAR_MAX_MAG),
  the flags cleared before and read after each operation, and tininess set
  explicitly to after rounding (the package default was checked to be the
  same). Every NaN result is replaced by the canonical quiet NaN of its
  format, as the NaN policy requires.
- FMA functions map onto one fused multiply-add with negated operands
  (for example NMACC = ``(-a) x b + (-d)``), so each element is rounded once.
- BF16 results come from an exact path with ``fractions.Fraction``: the exact
  result, one rounding to the format in the instruction's mode, tininess after
  rounding, IEEE 754 rules for the sign of exact zeros. Where the mode is RNE
  and the exact result is a float64 value, the result is cross-checked
  against ml-dtypes (float64 to bfloat16 conversion, one rounding); a
  disagreement stops the test as a model defect.
- The same exact path is checked against softfloatpy for FP32 and FP16 (fused
  multiply-add, add, multiply, divide, square root, all modes, special values
  and subnormals) by the model self-test ``dv/model/test_model.py``.
- Widening operations convert the 16-bit operands exactly to FP32 and round
  once with the FP32 operation (``f32_mul_add`` of the converted values).
- Reductions (``dv/model/reduce.py``) compute exactly the combines of the
  programming model's Reductions section: the ordered sum element by
  element, the tree sum, maximum and minimum beat by beat (stage A), across
  the lanes at halving distances (stage B), inside the lane word (stage
  C), then the seed (stage D), with the configuration's lanes and the
  width of the adds; inactive operands pass without an add. Every add is
  ``add2`` above (softfloatpy; BF16 by the exact path, checked against
  ml-dtypes in RNE), maximum and minimum are MISC MAX and MIN; a widened
  element is converted exactly (a signaling NaN stays signaling). The
  flags are the OR over the combines; an enabled one traps at element 0.
  The self-test ``dv/model/test_reduce.py`` checks the order of the
  combines in both configurations as nested pairs written out by hand,
  sums whose tree and ordered results differ, and hand-checked flags and
  values.
- Conversions to integers use the exact path (round in the instruction's
  mode, saturate, NV on NaN and overflow, NX on an inexact in-range result);
  conversions between FP64, FP32 and FP16 and from integers use softfloatpy;
  conversions to BF16 use the exact path (no double rounding).
- FP8 (``dv/model/fp8.py``): E4M3 and E5M2 values decoded from the bit
  fields and checked against ml-dtypes (``float8_e4m3fn``, ``float8_e5m2``)
  for all 256 codes; FDOT4 as the exact sum of the four products and the
  addend, rounded once to FP32 by the exact path, with the programming
  model's special-case table; widening exact; narrowing rounded once to the
  FP8 format in every mode, with and without saturation (overflow when the
  result rounded with an unbounded exponent range exceeds 448 or 57,344).
  The self-test ``dv/model/test_fp8.py`` checks hand-worked values (the
  limits, subnormal products, a cancelling sum that neither sequential FP32
  sum, addend first or last, gives, ``inf x 0``, ``inf - inf``, signed zeros
  in every mode), FDOT4 with
  one or two live products against softfloatpy's FP32 fused multiply-add,
  widening and round-to-nearest narrowing against ml-dtypes (exhaustive for
  FP16 and BF16 sources; NaN results compared as NaN only, since ml-dtypes
  keeps a NaN's sign where the specification gives the positive canonical
  NaN), and narrowing in every mode and saturation setting against a search
  among the neighbouring FP8 values.
- FP8 conversions at the instruction level (MISC CVT with F8CVT,
  ``misc_class.py``, ``cvt_arith.cvt8``): elements through ``fp8.py``,
  widening in every mode and round-to-nearest narrowing cross-checked at
  run time against ml-dtypes where its rules are the specification's; the
  legality of F8A, F8B, F8CVT and SAT, the widths (SEW 8 for an FP8
  source, the source width otherwise), destination groups, alignment and
  overlap. The self-test (``test_fp8.py``, ``test_instr_*``): every FP8
  code widened to the three formats at LMUL 1 and the largest legal LMUL
  in both configurations' geometry, values against ml-dtypes and the tail
  kept; narrowing in every static mode and the dynamic mode and both SAT
  values at LMUL 8 with partial VL, the flags the OR of the active
  elements; traps at the lowest element with the destination and accrued
  flags unchanged; VL 0; the group and legality rules case by case.

Interpretations
~~~~~~~~~~~~~~~

Where the programming model leaves a choice open, the model takes the one
below; a test that depends on it says so.

- The FLAGS of a TRAP response with cause FP are the OR of the flags of all
  active elements of the instruction, not only of the trapping element.
- DTYPE and STYPE are not checked outside MISC CVT. FMT is checked against
  SEW for every vector class, loads and stores included, as the legality rule
  is written (a load or store whose FMT width differs from SEW is ILLEGAL).
  For CVT, the width of STYPE must equal SEW; integer to integer is illegal.
- MISC MVVF always takes one scalar beat; its VSCALAR bit is ignored.
- A command while trapped completes FLUSHED unless it is a legal CLRTRAP; a
  CLRTRAP with reserved bits set is FLUSHED.
- A store that has several failing write bursts produces one BUS_ERROR
  response, with the cause of the failing beat at the lowest address (the
  tests place one failing beat per store).
- Strided and indexed addresses wrap at 32 bits.

Verification environment
------------------------

``dv/env`` is a pyuvm environment on cocotb, one class per file.

================== ===========================================================
Component          Function
================== ===========================================================
OgvCmdDriver       cocotbext-axi AxiStreamSource on ``s_cmd`` (64-bit beats,
                   TLAST on the last beat of a frame), random gaps; publishes
                   each frame in program order to the scoreboard in the step
                   it enters the source's queue; a reset empties the queue
                   and the scoreboard's expectations together
OgvFrameSeq        sequence of command frames built with ``dv/model/encode.py``
OgvRspMonitor      AxiStreamSink on ``m_rsp`` under random back-pressure;
                   decodes every 128-bit response; TLAST must be high on every
                   beat
OgvMemAgent        testbench memory on ``m_axi``: OgvAxiRamRead and
                   OgvAxiRamWrite (the package's AxiRamRead/AxiRamWrite
                   extended) over one memory image, random back-pressure on
                   AR, R, AW, W and B, pipelined read latency (fixed plus a
                   random jitter per burst, bursts overlapping), SLVERR or
                   DECERR on chosen read beats and write bursts; by default
                   (``mem_order`` reorder) read bursts of different IDs
                   return out of order and their R beats interleave, and B
                   responses of different IDs return out of order (see
                   Memory order); per test, AWREADY dependent on WVALID or
                   WREADY on the accepted AW (see Write-channel
                   dependencies)
OgvRegAgent        AxiLiteMaster on ``s_axil`` in the ``pclk`` domain
OgvProbe           samples the handshakes every core cycle: cycle stamps for
                   the performance checks, s_cmd stall cycles, last cycle of
                   progress for the hang watchdog
OgvScoreboard      runs the model on every frame; compares every response
                   with the expected one in order; BUS_ERROR responses are
                   matched apart and must follow their store's own response;
                   compares the memory image after the test except bytes the
                   specification leaves unspecified, naming for each
                   mismatching byte the store that wrote it last (or the
                   register and byte of the VRF dump)
OgvBaseTest        clocks (``clk`` 2.5 ns, ``pclk`` 10 ns, both starting low),
                   reset (both resets driven low before the first clock edge,
                   released one ``clk`` edge apart; traffic resumes two edges
                   after the release in each clock domain, the earliest the
                   AXI reset rule allows a master to drive VALID), random fill
                   of the whole memory image, the hang watchdog, the
                   end-of-test VRF dump (CLRTRAP, SETVL e64 m8, four stores of
                   eight registers, FENCE) and the final checks
================== ===========================================================

A mismatch, a missing or unexpected response, a memory difference, a protocol
error seen by the memory models or a missed performance target fails the
test. The hang watchdog fails a test when no handshake (``s_cmd``, ``m_rsp``,
AR, R or W) has happened for 20,000 core cycles, or after 2,000,000 cycles;
a test that waits for an AXI4-Lite response that never comes fails the same
way.

Memory order
~~~~~~~~~~~~

AXI4 lets a subordinate return the bursts of different IDs in any order and
interleave their R beats; bursts of one ID, and the beats of one burst, stay
in order. The testbench memory does both by default, so that the load-store
unit's per-load IDs, landing pointers and out-of-order completion are
exercised: each read burst is due its latency plus a random jitter after its
AR handshake, and each cycle the R beat comes from a due burst, the one of
the previous beat again with probability 0.5, otherwise the head burst of a
random ID that has one due; R valid gaps come from the back-pressure
generator. Write responses are held a random 0 to 8 cycles and released one
per cycle from a random ID that has one due. The load-store unit gives each
store the AWID of its store-table entry, so the write responses of
different stores come back out of order. The read side counts the bursts
that overtook an older burst of another ID and the interleaved beats, the
write side the B responses sent while an older one of another ID was held;
``test_ldst_unit`` (top level) and the LSU bench's ``test_random`` check
that both sides reordered.

With the two outstanding writes of the safety-monitor configuration, a B
overtaken by a younger store's B is not certain under the random hold alone
(0 to 8 cycles each). So the write side also has a directed hold, armed only
by a test that calls it (``hold_next_b``; without the call its B path and
random draws are as above): the B of the next burst that completes after the
call with the AWADDR it names is held, with the later B responses of its ID
behind it, until a younger B of another ID has been sent, and then gets the
usual random hold; a hold that nothing overtakes within 2,000 cycles is
released and counted as expired (no B is held forever, and an expired hold
fails the test that armed it). ``test_ldst_unit`` arms it, naming the first
store's address, after its random and within-beat part has drained (every
response received) and before a group of 16 one-beat stores to disjoint
addresses, back to back with no load among them, in a range no other store
of the test writes. Each store has its own AWID (store-table entry), a store
waits for no B of a disjoint store (load-store unit chapter, Write order
across IDs), and the held B takes one write credit of at least two, so a
younger store's B always overtakes the first store's held B: in both
configurations and on every seed the memory returns at least one B out of
order, and the test checks both that the hold was overtaken (not expired)
and, as before, that the memory counted a B sent while an older one of
another ID was held.

The performance test ``test_perf_axpy`` uses the in-order mode
(``mem_order`` in_order): the specification's figure is defined with a
100-cycle read latency, that is one fixed latency for every burst, and a
memory whose bursts all take the same latency returns them in AR order;
returning them out of order needs unequal latencies, a different memory
than the figure's. The same holds for the LSU bench's ``test_throughput``
and ``test_throughput_unaligned``. The other performance tests
(``test_perf_fma_kernel``, ``test_perf_fma_latency``) load their operands
before the measured part and run with the default.

Write-channel dependencies
~~~~~~~~~~~~~~~~~~~~~~~~~~

AXI4 (Dependencies between channel handshake signals) forbids a manager to
wait for AWREADY or WREADY before it asserts AWVALID or WVALID, and lets a
subordinate wait for WVALID before it asserts AWREADY, or for the AW before
it asserts WREADY. By default (``wr_dep`` none) the testbench memory accepts
AW and W independently, each under its own random back-pressure. A test may
choose one of two dependent subordinates:

- ``aw_after_w``: AWREADY is high only while WVALID is high, or while the
  memory holds W beats beyond those of the addresses it has accepted (the
  W beats of the waiting burst came first). It still accepts W beats before
  their AW, up to its two-beat W buffer.
- ``w_after_aw``: WREADY is high only for a W beat whose burst's AW it
  accepted in an earlier cycle.

The gated READY is driven 1 ps after each ``clk`` edge from that edge's
handshakes, the current WVALID, the channel buffer and the channel's random
back-pressure, so it behaves as a combinational READY. In every mode the
memory gives W beats to bursts in AW order (AXI4 has no WID), whether they
arrived before or after the address; it counts the bursts with a W beat
accepted before their AW, and a handshake that breaks its mode's rule is a
protocol error of the memory. ``test_axi_aw_after_w`` and
``test_axi_w_after_aw`` use the two modes with a hang watchdog of 3,000
cycles.

Protocol checkers
-----------------

``dv/assert`` holds SystemVerilog checker modules with concurrent assertions
(``disable iff`` the synchronized reset of their clock domain), bound to the
ports of ``ogv_top`` by ``dv/assert/top_bind.sv`` and compiled into every
top-level simulation with assertions enabled, together with the design's own
bound checkers (``rtl/ogv_chk.f``):

- ``ogv_axis_chk`` on ``s_cmd`` and ``m_rsp``: TVALID known, held until
  TREADY, payload stable and known while stalled; TLAST on every ``m_rsp``
  beat.
- ``ogv_axi4_chk`` on ``m_axi``: per channel VALID held and payload stable
  while stalled; bursts INCR, at most 8 beats, size within the bus, no 4 KB
  crossing; WLAST on the last W beat of each burst, W beats matched to AW
  bursts in order whether a burst's W beats lead or follow its AW (a W
  burst completed before its AW must have the AWLEN that arrives, and no
  more W beats may precede an AW than its AWLEN allows); outstanding reads and
  writes within the configuration's limits (16/8 or 4/2); R and B IDs with a
  request outstanding; R and B always accepted.
- ``ogv_axil_chk`` on ``s_axil`` (``pclk``): VALID held and payload stable on
  all five channels, subordinate outputs known.
- ``ogv_assert_ctl`` turns every assertion of the simulation off at time zero
  and on at the first ``clk`` edge in reset: the simulation starts from random
  state, and a clock edge at time zero would otherwise sample it before any
  reset.

A failing assertion stops the simulation; ``run.py`` reports the test as
``FAIL (assertion)``.

Top-level tests
---------------

``dv/tests/top`` holds one test per file; ``run.py`` builds ``ogv_top`` with
Verilator for both configurations (``-GCONFIG=0`` and ``1``, build folders
``build/dv/cfg0`` and ``build/dv/cfg1``) and runs each test in a simulator
process of its own.

======================== =====================================================
Test                     Features
======================== =====================================================
test_smoke               configuration commands, SUPP, IRQ flag, host tags,
                         sequence numbers, load/store round trip
test_setvl               SETVL with AVL 0, 1, VLMAX - 1, VLMAX, VLMAX + 1,
                         65535 for every SEW and LMUL; granted VL used by the
                         next access
test_cover_points        cover-point cases no other test reaches: a vector
                         command at VL 0 with LMUL 2 / SEW 32, LMUL 4 / SEW
                         16, LMUL 8 / SEW 64; FP32 FMA and DIV tininess
                         cases (tiny and exact, tiny and inexact, FMA
                         rounding up to the smallest normal in RNE, RUP and
                         RMM); FENCE sent once an older store's AW is taken
test_fma_fp64            FP64: 12 functions x 5 static modes and the dynamic
                         mode x vector-vector and vector-scalar, special values
                         and subnormals
test_fma_fp32            the same in FP32 (paired elements; special values in
                         either half of a lane word)
test_fma_vl_lmul         LMUL 1, 2, 4, 8, random VL including 0 and partial
                         beats, tail-undisturbed elements
test_fma_fp16_bf16       FP16 and BF16, all functions and modes
test_fma_widen           widening FP16/BF16 to FP32, LMUL 1, 2, 4
test_ldst_unit           unit-stride loads and stores: SEW 16/32/64, LMUL
                         1..8, unaligned bases, 4 KB crossings, accesses
                         inside one bus beat, back-pressure, read latency;
                         read bursts out of order and interleaved, and a
                         directed B hold overtaken by a younger store's B
                         (Memory order)
test_ldst_fma_chain      load-FMA-store strips back to back (chaining, RAW, WAR,
                         WAW on reused groups)
test_trap_fp             enabled FP traps (OF, NV, NX, UF), lowest element,
                         younger work FLUSHED including a chained store of
                         the trapping destination, CLRTRAP, accrued flags,
                         destination restored
test_load_buserr         SLVERR and DECERR on load beats, lowest element of the
                         failing beat, lower element wins, FLUSHED, destination
                         restored
test_store_buserr        write-response errors after commit: BUS_ERROR after the
                         store's response, later commands unaffected
test_ldst_strided        strided loads and stores (``OGV_LS_FUNCTS`` 0,1 in the
                         model): SEW 16/32/64, LMUL 1..8, full, partial and
                         single-element VL; positive, negative, zero,
                         element-sized, page-sized and larger strides, a
                         negative stride wrapping below address 0, unit-stride
                         reads of stored ranges; back-pressure, read latency;
                         misaligned base or stride: MISALIGNED at the lowest
                         misaligned element, younger store FLUSHED, CLRTRAP
test_gather              indexed loads: index group loaded just before (chains
                         from the load), gathered group into an FMA and a
                         store; random indexes (duplicates, descending,
                         4 KB-spanning), SEW 16/32/64, LMUL 1..8, an older
                         store into the gathered range; SLVERR/DECERR on
                         element a against an MPU fault on a later element b
                         (read error at a) and the reverse (LOAD_PERM at a,
                         no AR of an element at or above it), five
                         distances; misaligned index; younger store FLUSHED
test_scatter             indexed stores: index group from a load, data from an
                         FMA (chaining); random indexes including many
                         elements to a few addresses (the higher element
                         wins); gathers and loads after scatters; STORE_PERM
                         and MISALIGNED at elements 0, 1, 3, 7 with a later
                         fault, nothing written, younger store FLUSHED; a B
                         error after commit: BUS_ERROR response
test_mpu_fault           MPU regions over AXI4-Lite: shadow writes read back
                         and not applied without SHADOW_APPLY; an apply
                         requested with loads in flight stays pending
                         (SHADOW_PEND, not IDLE) and applies at idle;
                         read-write, read-only, write-only, no-permission,
                         disabled and adjacent regions (8, or 2 in the
                         safety-monitor configuration); random unit-stride
                         and strided accesses across region edges: LOAD_PERM /
                         STORE_PERM at the lowest element, destination
                         unchanged, younger store FLUSHED; a W-channel
                         monitor checks that no strobed byte outside a write
                         region is written; all regions disabled permits
                         everything again
test_ecc_fault           SAF_INJECT single bit (corrected, level 1) and double
                         bit on an FMA operand and on store data (MCHECK
                         ECC_UE, store never written, level 2):
                         ``vrf_inj_applied`` seen on the load, SAF_SYND,
                         SAF_LEVEL, SAF_FIRST (source, lane), SAF_CNT,
                         STATUS.ECC_CE / ECC_UE, IRQ_STATUS.FAULT,
                         ``irq_fault_o``; fault latency, for each of the
                         three injections, from the decoder seeing the
                         corrupted word (the first granted VRF read of the
                         loaded register's beat 0 after ``vrf_inj_applied``,
                         plus one cycle: C0 to C1 of the VRF timing) to
                         ``fault_level_o`` and ``irq_fault_o``, target <= 8
                         (the VRF's own report is not the start); clearing
                         SAF_SYND clears level, first error and interrupt
test_residue_fault       SAF_INJECT residue at every FMA checker (8 blocks, both
                         sub-datapaths, twice each, FP32; FP64 adder and PREC
                         53 rounder; random lane; armed in every pipe, the
                         others disarmed with block code 6 after the FMA):
                         the FMA completes MCHECK RESIDUE (model), younger
                         load FLUSHED; one report: SAF_SYND, SAF_LEVEL,
                         SAF_FIRST (source, lane, block, sub, pipe in
                         range), SAF_CNT(0) = 1, SAF_RCNT(block) = 1 and no
                         other, IRQ_STATUS.FAULT, ``irq_fault_o``; every
                         pipe reports at least once; fault latency in every
                         per-block case from the cycle the FMA's first beat
                         is at its checker's stage (its launch, the first
                         FMA-pipe VRF read after arming, plus 1 + k for lane
                         stage Sk in which the block's checker compares:
                         formatter S2, aligner S3 and S4, multiplier S4,
                         adder and LZA S5, normalizer and every rounder S6)
                         to ``fault_level_o`` and
                         ``irq_fault_o``, target <= 8; paired FP32 with one half NaN (quiet and
                         signalling) or subnormal: no report, results
                         against the model, then an adder and a rounder
                         injection into the other half report only that
                         half (safety registers, and exactly one report on
                         the FMA checker ports, of that lane and half);
                         injection swept around the flush of a
                         trapping FMA (check 4 cycles before to 3 after the
                         ``ctl.flush`` cycle, the flush cycle itself
                         required): one report each, TRAP then FLUSHED
test_lane_compare        LC_CTRL.ARM before each of: FP32 MACC, MUL, ADD,
                         vector-scalar MSAC, a partial last beat; FP64 MACC,
                         MUL; FP16 MACC, vector-scalar MUL, a partial last
                         beat; BF16 MACC, ADD; widening FP16/BF16 MACC, ADD,
                         MUL; each followed by a dependent unarmed FMA:
                         results against the model, LC_STATUS BUSY and
                         LC_RESULT 0 after arming, DONE (NOT_DIAG for FP64
                         with one lane) after, one diagnosed completion per
                         diagnosed instruction, LC_PASSCNT and LC_RESULT
                         (passes, passes per beat) as the registers chapter
                         gives them, no lane-compare report; SAF_INJECT
                         TARGET 3 (both sub-datapaths, FP32, FP16, BF16 and,
                         with two or more lanes, FP64; random lane; armed in
                         every pipe): LC_RESULT with the first mismatching
                         pass (beat 0, pair, pass 0, results), MCHECK
                         LANE_CMP (model), younger load FLUSHED, LC_STATUS
                         DONE and MISMATCH, one report: SAF_SYND bit 5,
                         SAF_FIRST (source 5, even lane of the pair, beat 0,
                         first pass, pipe in range), SAF_CNT(5) = 1,
                         level 2, IRQ_STATUS.FAULT, ``irq_fault_o``; every
                         pipe reports; fault latency from the stimulus
                         (launch of the first pass plus 8, the compare
                         stage), every injected case; a
                         diagnosed FMA flushed by an older load's SLVERR
                         trap: LC_STATUS and LC_RESULT 0; a second ARM
                         while armed
                         ignored; a flush while armed keeps it armed for
                         the next FMA
test_lane_compare_16     LC_CTRL.ARM before FP16 and BF16 MACC, MUL, ADD,
                         vector-scalar MSAC and a partial last beat, an FP32
                         and a widening MACC, each followed by a dependent
                         FMA: results against the model, LC_STATUS DONE,
                         LC_PASSCNT + 1, LC_RESULT (VALID, PASSES = passes
                         per beat x steps, PPB 4 or 2, no mismatch fields);
                         TARGET 3 injections into FP16 and BF16 (both SUB,
                         random lane, every pipe reached): MCHECK LANE_CMP,
                         LC_STATUS MISMATCH, LC_PASSCNT unchanged, LC_RESULT
                         (beat 0, pair, pass 0, RES 1, FLAGS 0), SAF fields,
                         fault latency from the stimulus; flushed diagnosed
                         FP16 and (one lane) FP64: LC_RESULT 0, LC_PASSCNT
                         unchanged; a write clears LC_PASSCNT
test_store_fwd           a one-beat store right behind its producer: FMA FP32,
                         FP64, FP16, BF16, widening MACC; MVVV, CVT FP64 to
                         FP32 and a CVT whose write waits behind a division
                         (WAW): memory against the model, no store-data VRF
                         read of the beat, store completion W + 2 (FP64 W +
                         3) after the FMA write and L + 4 after the misc
                         result reaches its queue head, behind the
                         division three cycles after the take in max(L + 1,
                         D + 1) (load-store unit chapter, Store-data
                         forwarding); figures and the
                         first W beat printed
test_wdog_fault          WDOG_LIMIT 400 through the shadow set; no report under
                         ordinary traffic; a load with 3,000-cycle read
                         latency: one watchdog report 400 +- 16 cycles after
                         its AR, level 3, SAF_SYND/SAF_FIRST/SAF_CNT,
                         STATUS.WATCHDOG,
                         interrupt; the stalled load completes MCHECK
                         WATCHDOG (scoreboard ``machine_check``); recovery
                         after the late data has returned: CLRTRAP and a
                         reload complete OK; disabling and clearing drops
                         the level
test_axi_timeout         AXI_TIMEOUT 300 through the shadow set; a load with
                         1,500-cycle read latency: one report 300 +- 8 cycles
                         after its AR, MCHECK AXI_TIMEOUT, late data drained;
                         a store whose B is held: one report 300 +- 8 cycles
                         after AWVALID, the store completes OK; level 3,
                         SAF_SYND/SAF_FIRST/SAF_CNT, STATUS.AXI_TIMEOUT,
                         interrupt; clearing drops the level
test_axi_aw_after_w      the write channel against a memory whose AWREADY waits
                         for WVALID (Write-channel dependencies,
                         ``aw_after_w``; hang watchdog 3,000 cycles): W
                         offered without waiting for AWREADY; unit-stride
                         stores giving bursts of each length 1 to 8 from an
                         8-beat block and from byte-unaligned bases; random
                         unit-stride stores (SEW 16/32/64, LMUL 1..8, none
                         crossing 4 KB) back to back, some overlapping;
                         strided (positive, negative, zero stride), indexed,
                         segmented (NF 2 to 4, unit stride and strided) and
                         SEW 8 stores; a FENCE and read-back loads after each
                         group, register file against the model after each;
                         SLVERR on B of a committed store, its B held behind
                         a younger store's: BUS_ERROR response; every burst
                         length 1 to 8 seen, some bursts with W before AW
test_axi_w_after_aw      the same traffic and checks against a memory whose
                         WREADY waits for the burst's AW (``w_after_aw``); no
                         W beat accepted before its AW
test_illegal             every legality rule (FMT against SEW for loads and
                         stores too), malformed frames (early and late TLAST),
                         commands of absent units, trapped state
test_rsp_backpressure    ``m_rsp`` TREADY low 90% of cycles: no loss, no
                         reordering, ``s_cmd`` back-pressure follows
test_queue_full          ``m_rsp`` TREADY held low, then a load with a
                         600-cycle read latency ahead of independent FMAs:
                         no response leaves, ``s_cmd`` TREADY drops and not
                         before the command queue and the completion queue
                         (16 + 16 or 4 + 4 entries) have taken their commands;
                         every response follows in order afterwards
test_reset_traffic       reset asserted with loads, FMAs and stores in flight;
                         reset state and a checked sequence afterwards
test_rst_alone_cg_ctrl   a write CG_CTRL = 1, then ``rst_ni`` alone (4 ``clk``
                         cycles, 60 after the write, ``prst_ni`` high, no
                         access outstanding): 300 cycles later CG_CTRL reads
                         0 twice (reset value, the write not performed
                         again), writes and reads go on, ID; a load and an
                         ADD against the model
test_rst_alone_id        a read of VERSION, then ``rst_ni`` alone: a read of
                         ID started right after the release reads
                         0x4F475646, not the word before the reset; VERSION,
                         ID, CG_CTRL 0 afterwards; no unrequested AXI4-Lite
                         response (protocol checker)
test_prst_alone_lc       LC_CTRL.ARM, a diagnosed FP32 ADD at VL = VLMAX
                         completed, then ``prst_ni`` alone (5 ``pclk``
                         cycles, ``rst_ni`` high, 100 ``clk`` cycles of quiet
                         on each side): LC_STATUS DONE (not armed again),
                         LC_PASSCNT 1, LC_RESULT VALID, PPB 2, PASSES 2 x
                         beats; a second ADD is not diagnosed
test_reset_alone_even    ``rst_ni`` alone and ``prst_ni`` alone after two
                         accesses, the last a write (CG_CTRL; LC_CTRL.ARM
                         with a diagnosed ADD) or a read of VERSION, each
                         from a reset of both domains: CG_CTRL 0 after the
                         core reset, 1 after the register-domain reset,
                         LC_STATUS DONE, ID 0x4F475646 right after the
                         release
test_random_mix          random mix of every command of the build, random
                         back-pressure (``OGV_ITER`` commands), gathers and
                         scatters with index groups loaded from index
                         tables; SETTRAP enables OF, NV, DZ or all three at
                         random, and the index tables hold misaligned
                         offsets and offsets into beats that answer SLVERR or
                         DECERR, so most seeds take traps (among them read
                         errors against a later misaligned element of one
                         gather); after every trap (behind the CLRTRAP that
                         ends the trapped stretch) the register file is
                         dumped and compared with the model
test_random_mix_notrap   the same mix generator with every trap enable zero
                         and aligned, error-free indexes (loads, stores,
                         gathers, scatters, FMAs and chaining checked apart
                         from the trap rollback)
test_trap_younger_write  an FMA that traps on one element with an independent
                         FMA behind it that writes part of its destination
                         before the flush: that destination keeps its old
                         value (the trapping FMA rewrites the values its
                         destination already holds)
test_trap_chained_store  an enabled OF trap on one element in the last beats
                         of an LMUL 4 or 8 FMA whose chained store has read
                         its first beats (checked on the store path's read
                         events, ``sb_st``, which count a beat taken from the
                         VRF or a result bus): no AW or W for the store, TRAP
                         with the lowest
                         trapping element, the destination restored
test_trap_load_chain     load traps (SLVERR, DECERR, MPU hole, misaligned
                         strided element) with a chained FMA and store
                         behind: FLUSHED, the store never on AXI, both
                         destinations restored (the load wrote beats before
                         its TRAP: checked on the VRF write ports)
test_trap_older_stores   a trap while older committed stores wait for B (B
                         held; one store answers SLVERR): the TRAP response
                         does not wait, the older stores land, their
                         BUS_ERROR follows, the younger store never on AXI
test_trap_restore_load   a trap whose restore overlaps a younger load's R
                         beats (read latency swept): the load FLUSHED, its
                         beats drained, both destinations restored
test_trap_reset_restore  rst_ni asserted 1 to 9 cycles after ``ctl.flush``,
                         before the TRAP response: reset state, then a trap
                         with its rollback runs normally
test_trap_restore_ecc    a double-bit error in the old word an OF-trapping FMA
                         overwrites: the restore finds it, MCHECK ECC_UE with
                         the trap's flags and element, one SAF_CNT count
test_ecc_report_once     a double-bit error (SAF_INJECT TARGET 2) in lane word
                         L of beat 0 of v4, partly active or (main
                         configuration) wholly past VL, under the writers FMA
                         ADD, MVVV, MAX, CVT FP64 to FP32, FP16 MACC, DIV,
                         unit-stride and strided LOAD, each alone (nothing
                         older in flight), with all FP trap enables and behind
                         a load whose data return 150 cycles late; a writer
                         that leaves the word unread is followed by its next
                         reader; and DIV with NX trapping, the word past VL,
                         found by the restore: responses and register file
                         against the model, SAF_CNT(2) exactly 1, SAF_SYND
                         ECC_UE alone, no other source counted, per case
test_ecc_report_save_nx  main configuration only (``run.py`` ONE_CONFIG:
                         one lane word per beat in the safety-monitor
                         one): lane word L >= 1 of beat 0 of v4 damaged; NX
                         enabled; at VL 2 DIV v4 = 1.0 / 3.0 saves beat 0
                         with lane word L past VL, then at VL = VLMAX MVVV
                         v8 = v4 reads the word after the save: DIV MCHECK
                         ECC_UE, flags NX, element 0, MVVV FLUSHED, SAF_CNT(2)
                         exactly 1, SAF_SYND ECC_UE alone; every L >= 1;
                         precondition: a read of the damaged word between
                         the divide's write and the flush (VRF read ports)
test_ecc_report_twice    one command reading the damaged word twice, alone:
                         MAX v8 = max(v4, v4), DIV v8 = v4 / v4, MAX v4 =
                         max(v4, v6) at VL = 2 x L + 1 (merge and source
                         read), CVT FP16 to FP32 v8 = v4 (one source beat,
                         two destination beats): MCHECK ECC_UE, SAF_CNT(2)
                         exactly 1, SAF_SYND ECC_UE alone, per case
test_ecc_report_fma_rd   an LMUL 2 FMA ADD whose group has a damaged word in
                         two beats, and a lane-compare diagnosed FP32 and
                         FP16 ADD reading a damaged word: MCHECK ECC_UE,
                         SAF_CNT(2) exactly 1, no lane-compare report
test_ecc_report_restore2 the same NX-trapping writer of v4 twice (FMA ADD at
                         VL = VLMAX writing the damaged word; main
                         configuration also DIV at VL 2, the word past VL),
                         nothing reading the word between: both MCHECK
                         ECC_UE (flags NX, element 0); no read before them:
                         SAF_CNT(2) 1 after the first restore and 2 after
                         the second (each restore reports the word); read
                         first by MVVV v8 = v4 (MCHECK ECC_UE, SAF_CNT(2) 1):
                         still 1 after each restore
test_ecc_report_again    2 x CQ_DEPTH + 1 readers of one damaged word (MVVV,
                         FMA ADD, MAX with VS1 = VS2, DIV), each followed by
                         CLRTRAP: each MCHECK ECC_UE and reported, SAF_CNT(2)
                         1 and 2 after the first two, the number of readers
                         at the end
test_trap_back_to_back   traps (FP, load SLVERR, illegal) separated only by
                         CLRTRAP, FLUSHED writers between: responses and the
                         register file against the model
test_flush_wr_fma        a flush in the cycle a writer requests its VRF
                         write, FMA pipes' FP32 (MACC, LMUL 8) and FP16
                         two-pass (MUL, LMUL 4) beats: trap first (a load
                         whose second bus beat lies in an MPU hole,
                         LOAD_PERM, read latency 40: an FMA writer behind an
                         FMA on the safety-monitor configuration's one pipe
                         never writes before its flush; the writer
                         moved one cycle per case over 21 cycles around the
                         crossing of its first write and the flush, placed
                         by a calibration case) and writer first (the
                         NV-trapping FMA 0, 2, ... 20 cycles behind the
                         writer);
                         every register against the model after each case,
                         responses in order; one flush per case, no grant
                         and only history restores on the bank write ports
                         from the flush to the TRAP response, each
                         destination beat written at most once (exactly
                         once for the older writer). Precondition: a writer
                         write granted in the cycle before the flush, a
                         sweep case whose writes the flush cut, and a
                         writer-first flush within 6 cycles of its last write
test_flush_wr_misc       the same for the misc pipe's MIN and a convert
                         (FP32 to int32), LMUL 8; trap first: an FP16 LMUL 8
                         FMA (16 two-pass beats) raising NV with NV enabled
test_flush_wr_div        the same for the divide unit's FP32 DIV and FP64
                         SQRT (two beats); trap first: a load whose second
                         bus beat lies in an MPU hole (LOAD_PERM), its read
                         latency moving the flush one cycle per case
test_flush_wr_load       the same for the load path's unit-stride (LMUL 8)
                         and strided (LMUL 2) loads; trap first: the FP16
                         LMUL 8 FMA
test_flush_wr_bp         48 random cases of those writer kinds, trap first
                         (NV-trapping FMA of one register or an FP16 LMUL 8
                         group, or an MPU-hole load) or writer first, 0 to
                         20 cycles apart, under random AXI back-pressure,
                         read latency 4 to 40 cycles with jitter, command
                         gaps and response back-pressure; the same checks;
                         precondition: a case whose writes the flush cut
test_flush_wr_chain      a trap on a chained load -> FMA -> store (the FMA
                         with NV or the load with an MPU hole in its last
                         beats) with younger MVVV and load writers, under
                         random back-pressure and read latency: TRAP,
                         FLUSHED, the store never on AXI, every register
                         restored, the flush rules above; precondition: the
                         store read a beat before the TRAP response in two
                         thirds of the rounds
test_mcheck_wdog         watchdog MCHECK on a stalled load with a chained FMA
                         and store behind (FLUSHED, store never on AXI), one
                         report; registers except the unspecified
                         destinations against the model
test_mcheck_ecc_operand  uncorrectable VRF word on an FMA operand: MCHECK
                         ECC_UE, younger FLUSHED, store never on AXI, one
                         SAF_CNT count, registers except the unspecified
                         destinations; a reader of the word flushed by an
                         older trap counts at most once
test_idx_ue_gather       a double-bit error (SAF_INJECT) in an index beat: the
                         gather reading it MCHECK ECC_UE, one SAF_CNT(2)
                         count with the lane in SAF_FIRST; after CLRTRAP
                         clean unit-stride, strided and indexed loads and
                         stores, one at a time and back to back (more loads
                         than load slots, pairs of loads, each store kind on
                         every store-table entry), all as the model, the
                         register file as the model, no further report
test_idx_ue_scatter      the same with a scatter: MCHECK ECC_UE, nothing on
                         AW or W, one count; the same clean accesses
test_idx_ue_flushed_st   a scatter with a damaged index beat right behind a
                         load whose first beat answers SLVERR 150 cycles
                         late: TRAP LOAD_SLVERR, the scatter FLUSHED and
                         writing nothing, its index read counted at most
                         once (precondition: index read event before the
                         flush, one count); the same clean accesses
test_idx_ue_flushed_ld   the same with a gather in the next load slot
                         (precondition: one count); the same clean accesses,
                         pairs of loads also after clean gathers
test_mcheck_restore_div  a division with an injected residue error (MCHECK
                         RESIDUE) and an independent FMA and load behind it
                         that write before ``ctl.flush`` (VRF write ports):
                         both FLUSHED, both destinations back at their old
                         values (the model's) after CLRTRAP; traps disabled
                         and OF enabled; the residue counted once
test_mcheck_restore_ecc  an LMUL-8 FMA reading an uncorrectable word (MCHECK
                         ECC_UE) with two independent LMUL-1 FMAs behind it
                         that write before ``ctl.flush``: FLUSHED, their
                         destinations back at the old values; traps
                         disabled and OF enabled; one ECC_UE count
test_mcheck_restore_wdog a load stalled past WDOG_LIMIT (MCHECK WATCHDOG)
                         with two independent FMAs behind it that write
                         long before the expiry: FLUSHED, destinations back
                         at the old values after the late data drained; one
                         watchdog count
test_axi_tmo_recovery    AXI read timeout and the programming model's
                         recovery: late data (CLRTRAP, then more loads than
                         read slots) and a lost burst (reset of the block,
                         then the reset state and more loads than slots)
test_div_fp              DIV class: DIV, RDIV, SQRT in FP64, FP32, FP16, BF16,
                         every static mode and the dynamic mode,
                         vector-vector and vector-scalar (SQRT vector only),
                         special values, subnormals, threshold values
test_div_vl_lmul         DIV class at LMUL 1, 2, 4, 8 in every format, random
                         and partial VL (tails, beats past VL)
test_div_trap            enabled DZ and NV traps of DIV, RDIV, SQRT (x / 0,
                         0 / 0, negative radicand, signaling NaN, zero
                         scalar, FP64 last element, FP16 and BF16 inside a
                         lane word): cause FP, lowest element, flags, younger
                         work FLUSHED until CLRTRAP, no accrual; an enabled
                         flag not raised does not trap (the trapping
                         division rewrites its destination's values, so no
                         restore is needed)
test_div_chain           FMA to DIV to FMA, DIV and chained store (RAW in and
                         out of the divide unit), WAR and WAW right behind a
                         division, independent FMAs, loads and stores
                         completing while an LMUL 8 FP64 division runs,
                         response back-pressure 50%
test_div_flush           a trap of an older FMA while an FP64 LMUL 8 DIV,
                         SQRT or RDIV runs: FLUSHED, no write; the same
                         instruction after CLRTRAP correct
test_div_rollback        trap rollback (history buffer) of a DIV destination
                         and of a younger FMA that writes before a long FP64
                         LMUL 8 division traps on its last element
test_misc_rollback       trap rollback of a CVT destination (FP64 to FP16
                         overflow) and of a younger MVVV behind a trapping
                         division
test_div_residue_fault   SAF_INJECT residue injection into the divide unit
                         (pipe 3, block 6, a lane and sub-datapath): the next
                         division completes MCHECK RESIDUE, one report
                         (SAF_SYND, SAF_LEVEL, SAF_FIRST word, SAF_CNT(0) 1,
                         SAF_RCNT(6) 1 and no other, one reporting cycle,
                         interrupt), cleared level, first error, counter
                         and interrupt, next division OK with no report; an
                         injection survives a flushed division
test_perf_div_latency    per format and operation: one single-beat
                         instruction, s_cmd beat to response (printed), and a
                         chain of 16 dependent single-beat instructions,
                         cycles per link, against the divide unit's latency
                         (at most L + 10 cycles a link with one pass,
                         2 L + 12 with two) and not below the lane latency
                         times the passes per beat
test_div_stream          overlapped divide unit: per format (FP64, FP32,
                         FP16, BF16) an LMUL-8 stream of DIV, SQRT, RDIV
                         and DIV (vector-scalar) and SQRT back to back, each
                         with its own mode, destinations alternating, each
                         stored by a chained store; operand beats that all
                         iterate, all exit early (zero, infinite or NaN
                         dividends and radicands) or are biased random, the
                         early-exit beats between iterating ones and at the
                         group's ends
test_div_stream_dep      dependent DIV-class instructions back to back in
                         every format: an LMUL-8 DIV, SQRT, DIV chain; the
                         last register of an LMUL-8 quotient read at LMUL 1
                         (SQRT, then DIV on both); the second register of an
                         LMUL-2 quotient read at LMUL 1 (RDIV, SQRT); FMA into
                         and out of the divide unit at LMUL 8
test_div_stream_flush    a load into v24 whose last bus beat is SLVERR,
                         with its read latency swept from 1 to 2,500 cycles,
                         traps while two younger LMUL-8 DIV-class
                         instructions and an FMA run behind it: all three
                         FLUSHED, their destinations restored, the same
                         instructions correct after CLRTRAP; by the divide
                         unit's write grants the sweep meets the stream
                         with no beat, part of either instruction and all
                         of it written; three
                         back-to-back LMUL-8 divisions with DZ enabled, the
                         second dividing by zero in its first, middle, last
                         or a random beat: TRAP with its destination
                         restored, the third and an FMA FLUSHED
test_div_stream_residue  SAF_INJECT residue injection (a lane and
                         sub-datapath) before a stream of three LMUL-8
                         DIV-class instructions, the first checked element
                         of that lane and half in the first instruction's
                         first, middle or last beat or the second's first
                         beat: that instruction MCHECK RESIDUE, older OK,
                         younger FLUSHED, one safety report with the
                         injected fields; the stream again with no report
test_div_stream_wb       an LMUL-8 FP32 DIV and SQRT back to back under 48
                         LMUL-4 MACCs that keep both FMA pipes writing both
                         banks, behind a load whose last bus beat is SLVERR
                         (read latency swept from 20 to 230 cycles): all
                         FLUSHED with no trace, the stream correct after
                         CLRTRAP; every divide write within the writeback
                         bound (20 refused cycles); main configuration: the
                         divide write refused at least 4 cycles in a row,
                         and a flush that finds a divide write refused
test_perf_div_stream     main configuration: independent LMUL-8 DIV and SQRT
                         streams in FP64, FP32 and both alternating, every
                         element iterating, no back-pressure: per lane the
                         cycles with ``u_divsqrt.ln_iter`` high over the
                         cycles from its first to its last high cycle, at
                         least 90% (the specification's target); the
                         safety-monitor configuration prints its figures;
                         fails when the observable is not visible
test_misc_ops            every short MISC operation in every format,
                         vector-vector and vector-scalar, operands from a
                         pool of NaN payloads and signs, signed zeros,
                         infinities, subnormals and equal numbers; LMUL 2, 4,
                         8 with random VL; MVFS at VL 0, 1, 3 and every SEW
test_misc_merge_ue       a double-bit error (SAF_INJECT TARGET 2) in a lane
                         word of beat 0 of a MISC destination, wholly at or
                         above VL (main configuration) or partly active
                         (both), under every short-operation writer and the
                         CVTs FP32 to FP32, FP64 to FP32, FP32 to FP64, FP32
                         to FP16, FP16 to FP32, FP32 to I32, FP32 to E4M3,
                         E4M3 to FP16: the tail merge completes MCHECK
                         ECC_UE, the next full read (MVVV, store) FLUSHED,
                         the store never on AXI, the error reported; VL 0
                         and a word past the last beat stay damaged (the
                         next reader machine-checks); a whole last beat,
                         or a lane word the merged beat writes whole,
                         rewrites the word (model)
test_misc_cvt_fp         CVT between every pair of FP formats (equal formats
                         included), every static mode and the dynamic mode,
                         the directed elements of ``dv/env/ogv_cvt_values.py``
                         (NaNs, zeros, infinities, subnormals, narrowing at
                         overflow and in the subnormal range) and 8 random
                         elements per pair (64 with ``OGV_ITER`` set)
test_misc_cvt_int        CVT between every FP format and int32, uint32, int64,
                         uint64 both ways, every mode: integer boundaries and
                         the FP values just inside and outside them,
                         saturation, NV and NX
test_misc_cvt_lmul       widening, narrowing and equal-width CVT at every
                         legal LMUL with random VL (tails at the destination
                         width, spread and gather of beats)
test_misc_cvt_residue    converter residue checks: one CVT of every checked kind
                         on random sources reports nothing; SAF_INJECT
                         (residue, pipe 3) at the rounder (block 7), the
                         integer-to-FP normalizer (10) and the FP-to-integer
                         path (11), both slots, random lane: MCHECK RESIDUE
                         (model), one report (SAF_SYND, SAF_LEVEL, SAF_FIRST
                         fields, SAF_CNT(0) 1, SAF_RCNT(block) 1 and no other,
                         interrupt); fault latency from the first SH_MISC
                         read grant plus the chapter's cycles to the check;
                         the injected conversion swept around the flush of an
                         older trapping FMA (the flush cycle itself
                         required): one report when it reached the
                         converter, else the flip taken by the next
                         FP-to-integer CVT
test_misc_trap           enabled NV traps of FLT, FLE (quiet NaN), FEQ, MIN
                         (signaling NaN), OF, UF, NX and NV traps of CVT;
                         FEQ on a quiet NaN, CLASS, SGNJN and MVVV of NaNs do
                         not trap with every trap enabled
test_perf_misc_latency   chains of 32 dependent single-beat MVVV, SGNJX and
                         CVT instructions alternating two registers: cycles
                         per link against the misc and convert pipe chapter
                         (4 for short operations, 7 for converts; main
                         configuration); in-place chains and the
                         single-instruction latency printed
test_random_mix_div_misc the random mix with the DIV and MISC units in the
                         model's build (divisions, short operations, converts
                         of every legal group among loads, stores and FMAs),
                         no trap enables
test_random_mix_lcmp     the same mix (DIV and MISC in the model's build, no
                         trap enables) with widening FP16/BF16 FMAs added and
                         the lane-compare diagnostic armed through LC_CTRL at
                         a random point before one FMA command in five (the
                         commands between the arming and its FMA run while
                         armed; the test first waits until the FMA command
                         before the arming point has been allocated at issue,
                         so that the target is the next FMA-pipe instruction,
                         while older commands may still run): after
                         arming LC_STATUS BUSY and LC_RESULT 0; after the
                         target LC_STATUS DONE (NOT_DIAG for FP64 with one
                         lane), LC_PASSCNT + 1 per clean diagnostic (cleared
                         by a write at random), LC_RESULT (VALID, PPB, PASSES
                         = PPB x steps, VL 0 one step; 0 when not diagnosed),
                         one diagnosed completion (``pipe_lc_end``), no
                         lane-compare report; the target's whole destination
                         group stored right behind it (end-of-test memory
                         against the model); about one target in four with a
                         TARGET 3 flip (random lane and SUB, every pipe):
                         MCHECK LANE_CMP (model), a FLUSHED load, CLRTRAP and
                         a reload of the group, LC_STATUS MISMATCH,
                         LC_PASSCNT unchanged, LC_RESULT (beat 0, pair, pass
                         0, RES 1, FLAGS 0), exactly one report (SAF_SYND,
                         SAF_FIRST, SAF_CNT(5) = 1, level 2, interrupt); a
                         flip before an FP64 target with one lane: NOT_DIAG,
                         no report; every other response, the register dump
                         and memory against the model
test_regs_id             REG_ID and REG_VERSION through AXI4-Lite
test_perf_fma_kernel     FP32 FMA kernel, eight accumulators, 1,000
                         instructions: FMAs per cycle, target >= 15; then
                         the same kernel with the DZ trap enabled (every
                         destination beat saved in the history buffer):
                         figure printed, no target
test_perf_fma_count      PERF_FMA against the destination beats of batches of
                         12 back-to-back FMA-class commands at VL = VLMAX
                         (FP32, FP64, FP16/BF16; LMUL 1, 2, 4, 8; a 16-bit
                         beat's two passes count once): equal
test_perf_fma_latency    a chain of 64 dependent single-beat MACCs (the
                         accumulator is the previous result) per format:
                         cycles per link = steady-state response spacing
                         from link 16 to link 63; targets <= 6 (FP32, FP16,
                         BF16) and <= 7 (FP64)
test_perf_stall          PERF_STALL against the stall cycles the test counts
                         at the issue register (a uop held, entered on
                         ``uop_dec`` and not yet allocated on ``alloc``, and
                         no allocation in the cycle) over 3 loads, 16
                         dependent FP64 MACCs and a store: equal, at least
                         one per dependent link, below the PERF_CYCLES
                         difference
test_perf_axpy           unit-stride FP32 axpy, LMUL 8 strips, fixed 100-cycle
                         read latency (in-order memory, no back-pressure):
                         R beats / cycles from the first AR to the last R
                         beat, target >= 85%
test_div_gen             DIV, SQRT and RDIV (FP32 LMUL 8, FP64 LMUL 2) with
                         their groups reused while the divide runs: a load
                         into the divisor group behind the DIV (WAR), a MACC
                         on the quotient (RAW), a load into the quotient
                         group (WAW over two pending writers), a second
                         divide into a group with a divide pending; values,
                         flags and register dump against the model
test_wb_wait             LMUL-8 loads, each followed by 24 LMUL-8 MACCs
                         that keep both FMA pipes writing both banks every
                         cycle while the load lands: every load write
                         granted within the writeback bound (20 refused
                         cycles), the bank hold exercised (main
                         configuration), values in the register dump
test_wb_wait_div_misc    the same for the divide and misc writers: an LMUL-8
                         DIV, then an LMUL-8 MVVV behind 4 MACCs, each with
                         LMUL-8 MACCs that keep both pipes writing both
                         banks: every divide and misc write granted within
                         20 refused cycles, the bank hold exercised for each
                         (main configuration), values in the register dump
test_wr_reg_hazards      a random stream over three register groups only
                         (misc short operations and same-width converts,
                         FMAs, unit-stride loads with partial tails, stores,
                         DIVs; SEW 16, 32, 64, LMUL 1 and 2): dense RAW, WAW
                         and WAR hazards on the misc, load and divide write
                         registers, the misc bus to FMA steps and stores;
                         responses, registers and memory against the model
test_red_fp              reductions (REDUSUM, REDOSUM, REDMAX, REDMIN) in
                         FP64, FP32, FP16, BF16 and the widening sums (FP16,
                         BF16 into FP32), five static modes and the dynamic
                         mode, over random, overflowing, subnormal-range,
                         cancelling and nearly cancelling sums, signed zeros, NaNs and
                         infinities, small integers, one large value among
                         small ones; LMUL and VL per case; seed taken from
                         the destination, destination in the source group;
                         result, undisturbed rest of the destination and
                         flags per case (``env/ogv_red_base.py``)
test_red_vl_lmul         reductions at every VL from 0 to VLMAX at every
                         LMUL (FP64, FP32, FP16; the widening sums at LMUL
                         1, 2, 4), functions and modes in turn; random
                         elements at and above VL must not count; VL = 0
                         leaves the destination unchanged with no flags
test_red_trap            reduction traps: OF in the tree and in the seed's
                         add only, NV from inf - inf and signaling NaNs
                         (ordered, tree, REDMAX, REDMIN, widened), NX; TRAP
                         with element 0 and the whole OR of the flags,
                         younger store and FMA FLUSHED (the store never on
                         AXI), flags not accrued; enables the flags do not
                         meet (DZ, UF) do not trap; the destination restored
                         (register dump after every case)
test_red_tree_flags      tree-order flags are those of the combines the order
                         performs: REDUSUM of [qNaN, 1, inf, -inf] (FP32,
                         FP16) and [qNaN, 1, MAX, MAX] (FP32), seed 1, VL 4,
                         without and with NV|OF enabled (no trap; with NX
                         enabled the second traps); drawn vectors for
                         REDUSUM, REDMAX, REDMIN in every format and the
                         widening sums whose left-out combines (lanes at or
                         above the distance, other positions and lanes in
                         stage C, elements at or above VL) would raise NV,
                         OF or NX while the performed ones do not, without
                         and with that flag's trap enabled (model)
test_red_flush           an older load's SLVERR trap flushes a reduction in
                         flight (ordered and tree FP32 LMUL 8, widening FP16
                         ordered, FP64 REDMAX): the load's read latency
                         swept across the reduction's measured duration;
                         reduction and a younger store FLUSHED, destination
                         kept, a fresh reduction after CLRTRAP correct;
                         precondition: a flush between a quarter and three
                         quarters of the duration, and one after it
test_red_chain           load, reduction, store strips back to back (the
                         reduction chained behind the load and ahead of the
                         store), WAR and WAW on reused groups, a seed from
                         the previous reduction, a reduction of an FMA's
                         result group, an FMA reading a reduction's result
test_red_illegal         VSCALAR, WIDEN with REDMAX/REDMIN, with FP32 or at
                         SEW 32, at LMUL 8, FMT not matching SEW, VS2 not
                         aligned, bit 43 set: ILLEGAL; the legal forms next
                         to them (unaligned VD and VS1, VD in the source
                         group, VD = VS1, VL = 0 at every LMUL)
test_random_mix_red      the random mix with reductions among the FMA-class
                         draws (the mix generator's REDUCTIONS switch, off
                         for the other mixes)
test_perf_red            reduction latency, command to response, idle unit:
                         tree FP32 sum of one register <= 60 cycles, of an
                         LMUL-8 group <= 100; ordered FP32 sum of VL
                         elements <= 6 x VL + 20 (VL 1, 2, one register, 4
                         and 8 registers); worst of three runs
test_scrub_ce            scrubber at the shortest interval (SCRUB_INTERVAL 0
                         and 16: both act as 16): single-bit errors planted
                         (SAF_INJECT TARGET 1) in random words of random
                         lanes are written back within one pass (a later
                         read finds no error), each reported once (SAF_CNT(1),
                         SCRUB_CE), SAF_FIRST with SUB 1, register values
                         unchanged (model)
test_scrub_ue            a planted double-bit error: SCRUB_UE, SCRUB_UE_SLOT
                         (slot, VALID), level 2, SAF_FIRST SRC 2 with SUB 1;
                         the word is not written back (one report per pass),
                         no instruction completes MCHECK until one reads it
test_scrub_newer_write   an instruction writes the word between the scrub
                         read and the scrub write-back (arranged from the
                         scrub read's grant; every cycle of the window) and
                         keeps its value; a random mix of FMA, load, store,
                         misc and divide commands with the scrubber at its
                         shortest interval and planted single-bit errors
                         (model comparison, register dump)
test_scrub_read_correct  an instruction read that corrects a word queues its
                         write-back: repeated reads of the word report once
test_scrub_reset_flush   reset and a trap (history restore) while a scrub read
                         or write-back is under way; the restored words keep
                         the restored value
test_regs_scrub          SCRUB_CTRL and SCRUB_INTERVAL shadow read-back, apply
                         at idle, SCRUB_STATUS position and passes, the
                         counters and their reset values
test_perf_scrub          FP32 kernel of ``test_perf_fma_kernel`` with the
                         scrubber at its shortest interval (target: at least
                         15 FMAs per cycle), and the full-pass time (target:
                         at most NSLOT x interval + SCRUB_WAIT_LIMIT cycles)
======================== =====================================================

Three more top-level tests of the reports of one uncorrectable VRF word
(programming model, Machine checks and the paragraph on restored words),
each against the reference model with SAF_CNT(2) exactly 1 and SAF_SYND
ECC_UE alone per case (base ``dv/env/ogv_ue_other_base.py``):

============================ ==================================================
Test                         Features
============================ ==================================================
test_ecc_report_other_reader a reader (STORE, MVVV or FMA, machine-checked,
                             or the scrubber's walk read) reports the damaged
                             word; a younger writer overwrites it whole,
                             unread, and is saved; the restore writes it
                             back with no second report
test_ecc_report_trap_restore a flushed MVVV or FMA reader, or the walk read,
                             reports the word; a younger writer saves it
                             while overwriting it whole; an older LOAD's late
                             SLVERR restores it: LOAD MCHECK ECC_UE with the
                             trap's element, no second report
test_ecc_report_after_save   main configuration only (``run.py`` ONE_CONFIG):
                             at VL 2 a divide saves beat 0 of v4 with the
                             damaged lane word L >= 1 past VL; a younger
                             MVVV, flushed by an older LOAD's late SLVERR,
                             reads the word after the save; the LOAD
                             completes MCHECK ECC_UE (element 0), the restore
                             makes no second report
============================ ==================================================

Segmented and fault-only-first accesses
---------------------------------------

Planned rows (the tests are written from the programming model by the
verification side, against the reference model; the LSU bench rows by the
load-store unit's bench in ``dv/tests/lsu``). Both configurations, the
reordering test memory with random back-pressure unless the row says
otherwise.

============================ ==================================================
Test                         Checks
============================ ==================================================
test_seg_unit                unit-stride segmented loads and stores, every NF
                             2 to 8 with SEW 8, 16, 32, 64 and every legal
                             LMUL, random VL (0, 1, partial beats, VLMAX),
                             unaligned bases, bursts crossing 4 KB; registers
                             (all field groups, tails undisturbed) and memory
test_seg_strided             strided segmented loads and stores, positive,
                             negative and zero strides, misaligned segments
test_seg_illegal             NF with indexed, NF x LMUL > 8, VD + NF x LMUL >
                             32, FOF on a store or a strided load, bits 47:44
test_seg_faults              MPU, SLVERR and DECERR on the first and on a later
                             segment of segmented loads (trap, ELEM = segment
                             index, every field group restored), an MPU fault
                             racing a bus error in one segmented load,
                             store permission faults
test_seg_chain               FMA chained after a segmented load (on each field
                             group) and a segmented store of its result;
                             flush and rollback of a younger segmented load
test_seg_reset               reset under segmented traffic
test_fof                     fault-only-first loads (NF 1 to 8): trim at a
                             later segment (VL and RESULT, elements at and
                             above it undisturbed), fault on segment 0 traps,
                             AXI timeout stays MCHECK; the VL seen by the next
                             SETVL-free commands
test_fof_walk                a loop of fault-only-first loads that walks to a
                             protected page and stops there
test_perf_fof_hold           the decode hold behind a fault-only-first load,
                             in cycles (printed, no target)
test_perf_seg                unit-stride segmented FP32 loads, NF 2 and 4,
                             100-cycle read latency (in-order memory): at least
                             0.70 of R beats busy; the matching stores: at
                             least 0.70 of W beats busy (main configuration)
test_random_mix (extended)   the random mixes include segmented and
                             fault-only-first accesses
============================ ==================================================

Clock gating and quiesce
~~~~~~~~~~~~~~~~~~~~~~~~

Gating is on after reset (``CG_CTRL`` = 0), so every top-level test runs
with every region gated while idle, and the per-region bound checkers
(clock gating chapter, Verification) are active in all of them; the
performance tests (``test_perf_*``) measure their targets with gating on.
The tests of the feature (both configurations, expected responses, memory
and registers from the reference model, gated-cycle expectations from the
clock gating chapter's rules, never from the design):

- Gated-cycle counts: a workload that uses one pipe type only (FMA, or
  misc, or divide, or loads and stores) reads ``PERF_GATED(r)`` before and
  after: the unused regions count every cycle of the interval but the
  hold time after reset or after their last use, the used ones fewer than
  the interval; ``CG_CTRL.DIS`` = 1 stops every count; the counter of the
  absent pipe reads 0 in the safety-monitor configuration.
- Quiesce under traffic: a random stream of every class; the request at a
  random cycle; ``quiesce_ack_o`` rises only after every accepted command's
  response and every store's B; while acknowledged no command beat is
  accepted and no AR, AW or W is valid, ``STATUS.QUIESCED`` reads 1 and the
  registers answer; the rest of the stream runs after the request drops.
- Quiesce with AXI back-pressure (long AR, W and B stalls), with a command
  frame half sent (the frame's remaining beats are accepted before the
  port stops), during a trap restore (the restore and the FLUSHED responses
  finish first), with a fault during the drain (machine check, AXI timeout:
  the drain ends), and back to back with resume (repeated request, ack,
  drop).
- Gate-level test: the safety-monitor netlist with the ASAP7 clock-gate
  cells (gate-level netlist test below) passes with gating on.

The performance targets are the specification's figures, set at the main
configuration; in the safety-monitor configuration the figures are printed
and not checked. A missed target fails the test. The figures are printed in
cycles (``PERF name: value (target ...)`` in each test's ``sim.log``).

Every test also ends with the VRF dump, so every register is compared with the
model through memory. The trap tests (``env/ogv_trap_base.py``) also dump and
compare the register file right after each trap, watch AW, W, B, R, the
responses, ``ctl.flush``, the store path's read events (``sb_st``) and the
VRF bank write ports (``env/ogv_bus_watch.py``), and fail when a scenario's timing
precondition did not hold. After a machine check the model holds the
destination of the machine-checked instruction unspecified: those bytes are
not compared by the register dump, and a test that reads them is reported as
defective. The writers flushed behind it keep their old values in the model
(the commit chapter restores them, Machine checks), so every register dump
after a machine check compares them; the machine-check rollback tests (``test_mcheck_restore_*``,
``env/ogv_mcheck_base.py``) compare the flushed writers' destinations with
the old values the model keeps in its register contents, and check on the
VRF write ports that every younger writer wrote a beat before
``ctl.flush``. A machine check whose timing only the test knows (watchdog,
AXI timeout) is arranged in the model before the command is sent.

Fault figures measured with ``python dv/tests/top/run.py --tests
test_ecc_fault,test_wdog_fault,test_axi_timeout`` (both configurations, seeds
11 and 12): ``fault_level_o`` follows an ECC_CE or ECC_UE report by 1 cycle and
``irq_fault_o`` by 3 (2 and 4 cycles from the checker; limit 8); the watchdog
reports 396 cycles after the stalled load's AR with a limit of 400 (the stall
count starts before the AR); the AXI timeout reports 301 to 302 cycles after
the AR or AWVALID with a limit of 300. Each of the five tests above takes 4 to
17 s of wall time per configuration. ``python dv/tests/top/run.py --tests
test_ecc_fault`` (both configurations, seeds 11 and 12) counts from the
decoder seeing the corrupted word (its read plus one cycle):
``fault_level_o`` follows by 2 cycles and ``irq_fault_o`` by 4 in each of the
three injections (limit 8); 20 s and 7 s of wall time. ``python dv/tests/top/run.py --tests
test_residue_fault`` (CONFIG 0 seed 11, CONFIG 1 seed 12), counted from the
cycle the injected beat is at its checker's stage (launch plus the stage
depth): ``fault_level_o`` after 2 cycles and ``irq_fault_o`` after 4 in all 34
per-block cases of each configuration (limit 8); 233 s and 38 s of wall time
with two simulations at once on a shared machine.

Segmented and fault-only-first tests
------------------------------------

Written from the programming model (Segmented accesses, Fault-only-first
loads) and the command front end chapter (Fault-only-first hold), against
the reference model's ``dv/model/segment.py`` (self-test
``dv/model/test_segment.py``, run with ``test_model.py``: values worked out
by hand for every NF layout, SEW 8, legality, the lowest-segment fault rule
and the fault-only-first trim at the first faulting bus beat). Shared set-up
in ``dv/env/ogv_seg_base.py``. Both configurations; the reordering memory
with random back-pressure unless the row says otherwise. Where a test works
out an expected RESULT, cause or element itself, it also checks the model's
prediction against it (``expectation:`` failures), so that a model defect
does not pass unnoticed.

=========================== ===================================================
Test                        Checks
=========================== ===================================================
test_seg_unit               every NF 2 to 8 with SEW 8, 16, 32, 64 and every
                            legal LMUL of each NF, random first register,
                            VL 0, 1, partial and VLMAX, byte-unaligned bases,
                            accesses straddling 4 KB; each span stored back
                            by a segmented store and read back as bytes;
                            preloaded registers (tails undisturbed); register
                            file compared every seven accesses
test_seg_strided            strided segments: gaps, packed, negative, zero,
                            page and larger strides, segments straddling
                            4 KB at every SEW; misaligned segments trap
                            MISALIGNED at the lowest misaligned segment, the
                            store writes nothing, younger commands FLUSHED
test_seg_illegal            NF with indexed, NF x LMUL > 8, VD + NF x LMUL >
                            32, VD not aligned, FOF on a store, strided or
                            indexed load, bits 47:44, SEW 8 on FMA, DIV and
                            MISC: ILLEGAL; the limits legal; every load and
                            store kind at SEW 8 with any FMT; SETVL at SEW 8
test_seg_faults             MPU, SLVERR, DECERR on the first and a later
                            segment (unit stride, strided), an MPU fault
                            racing a read error (either first, and both in
                            one segment), store permission faults, write
                            errors of segmented stores (BUS_ERROR); register
                            file compared after every trap (field groups
                            restored)
test_seg_chain              FMAs chained on each field group of segmented
                            loads and a segmented store of their results
                            (FP32, FP64, FP16 strips back to back); a
                            trapping DIV with segmented loads, FMAs and
                            segmented stores behind it (restored, no W byte
                            of the stores); a segmented load trapping on its
                            last beat with chained work behind it
test_seg_reset              reset at a random cycle under segmented traffic
                            and trimming fault-only-first loads (decode hold
                            on), four times; a checked sequence after each
test_fof                    trims on MPU (at the lowest element of the bus
                            beat holding the first byte not permitted),
                            SLVERR and DECERR, NF 1 to 8, SEW 8 to 64; the
                            trimmed VL seen by SETVL-free stores, a strided
                            store, a segmented store, an FMA, a MISC move and
                            a second fault-only-first load; segment-0 faults
                            trap with VL unchanged; no fault, VL 0 and a
                            suppressed OK; an older FP trap flushes a
                            trimming load (VL kept); AXI timeout MCHECK
test_fof_walk               a host loop of fault-only-first loads that takes
                            each strip's length from the design's RESULT and
                            walks up to a protected page (four walks: SEW 32,
                            SEW 16 from an odd base, NF 2 at SEW 8, NF 3 at
                            SEW 64); the walked length against the distance
test_perf_fof_hold          the decode hold in cycles behind a
                            fault-only-first load (no fault and trimmed)
                            against an ordinary load, 100-cycle latency;
                            checked: the VL-dependent FMA is held only behind
                            the fault-only-first load; figures printed
test_perf_seg               segmented FP32 loads NF 2 (LMUL 4) and NF 4
                            (LMUL 2), 100-cycle read latency, in-order
                            memory, no back-pressure: R beats busy (first AR
                            to last R) at least 0.70; the matching segmented
                            stores: W beats busy (first AW to last W) at
                            least 0.70 (main configuration; printed in the
                            safety-monitor one)
test_random_mix_seg         the random mix with its segmented switch on
                            (``OgvMixBase.SEG_MIX``; off in the other mixes,
                            whose command streams are unchanged): SEW 8,
                            segmented and fault-only-first accesses at every
                            SEW, read-error beats that trim them; register
                            file compared after every trap
test_ldst_sew8              SEW 8 unit-stride, strided and indexed loads and
                            stores (8-bit indexes, duplicates), every LMUL;
                            MPU and read-error faults at byte elements
=========================== ===================================================

Results on the RTL of commit 0c0fdcf (merged with these tests), ``python
dv/tests/top/run.py --config N --tests <the twelve tests above>`` (seeds 11
and 12): all twelve pass in the safety-monitor configuration; in the
main configuration eleven pass and ``test_perf_seg`` fails: R beats busy
0.715 (NF 2) and 0.709 (NF 4), W beats busy 0.679 (NF 2, below 0.70) and
0.808 (NF 4). The decode hold: 120 cycles behind a fault-only-first load
without a fault and 124 behind a trimming one (main configuration; 120 and
121 in the safety-monitor one), at a 100-cycle read latency. ``test_fof``
in the main configuration and ``test_fof`` and ``test_fof_walk`` in the
safety-monitor one were run again after a change of the tests (the
expectation of one trimming load, the walks' starts) and passed. On the RTL of commit b27bf60 (unit-stride
segmented accesses only) the strided segmented accesses completed ILLEGAL,
a fault-only-first load with an unaligned base faulting in its first bus
beat stopped ``test_fof`` on ``a_stream_order``, and an SEW 8, LMUL 8
scatter hung ``test_ldst_sew8``; all three are gone on 0c0fdcf.

Each test was shown to fail on a planted fault (one line, in a copy):
``test_seg_unit`` on the load direction of the field distribution table
losing the byte-within-element term (RTL of b27bf60; registers differ);
``test_fof_walk`` on the fault-only-first RESULT carrying the untrimmed VL
and ``test_perf_fof_hold`` on the decode hold removed (both in one copy of
0c0fdcf: RESULT 16 against the model's 9, and "the FMA wrote at 4, before
the load's last R beat: not held"; ``test_fof`` stopped on a commit
checker there). The tests that failed on b27bf60 failed on real faults of
that RTL (above).

Load-store unit bench (``dv/tests/lsu``, against the bench's byte-level
model, segmented records in ``seg_util.py``): ``test_seg_random`` (random
segmented and ordinary accesses, every NF and SEW pair, random VRF-port
grants, reordering RAM with back-pressure) and ``test_seg_faults`` (faults
and trims of segmented and fault-only-first accesses against the latency
subordinate with read errors, an MPU fault racing a lower read error).
On the RTL of commit 0c0fdcf, ``python dv/tests/lsu/run.py --tests
test_seg_random,test_seg_faults,test_directed,test_strided 1`` (seed 1):
``test_seg_random``, ``test_directed`` and ``test_strided`` pass in the
safety-monitor configuration; ``test_seg_faults`` stops on
``ogv_lsu_seg_ld_chk`` ``a_span_count`` (a load emitted a number of span
beats other than its register span) in a batch of four loads (two
fault-only-first loads of NF 2 and 3 at SEW 8, two segmented NF 4 SEW 32
loads, the last racing a read error against an MPU fault); whether the
bench or the unit is at fault has not been analysed. The main configuration
of the bench has not been run.

Command front-end bench, second-release commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/cmd`` (harness ``ogv_cmd_tb``, both configurations) compares
every uop field the front end fills with the bench's own model
``cmd_model.py``, written from the programming model (Reductions, FP8 and
the four-way dot product, Segmented accesses, Fault-only-first loads,
Legality), the command front end chapter (Decode, Legality,
Fault-only-first hold) and, for a reduction's register use and beat counts,
the issue chapter (Reductions). The environment plays commit's VL broadcast
(``fof`` port) for every fault-only-first load that issue takes, at a cycle
in which the front end can decode nothing, and the model takes that VL at
the same point of program order. No FP8 conversion (MISC CVT with F8CVT) is
drawn, and ``f8a``/``f8b`` are compared on FDOT4 uops only.

==================== ==========================================================
test                 second-release checks
==================== ==========================================================
cmd_random           3,000 frames; FMA functions 0 to 16 (a quarter of the FMA
                     draws among REDUSUM, REDOSUM, REDMAX, REDMIN and FDOT4),
                     reductions with unaligned seed and destination registers
                     and widening sums, FDOT4 with random F8A and F8B and with
                     VSCALAR, segmented loads and stores (NF 2 to 8, near the
                     ``NF x LMUL`` and register-32 limits, indexed with NF),
                     fault-only-first loads (5% of the loads) with a trimmed
                     or unchanged VL broadcast; no frame of an unknown class
                     is drawn between a fault-only-first load and the next
                     held command (the chapter does not say whether the hold
                     keeps such a frame back)
cmd_legality         typed-in verdicts: reductions (alignment of vs2 only,
                     VSCALAR, FMT, widening sums at SEW 16 and LMUL up to 4,
                     no widening REDMAX, bits 40 and 44), FDOT4 (FMT FP32 at
                     SEW 32, alignment, VSCALAR, bits 43, 46 and 47, WIDEN,
                     SEW 8, 16 and 64), F8A on MUL, NF against LMUL 4 and 8
                     and register 32
cmd_fof              behind a legal fault-only-first load: FMA, SETVL, store,
                     illegal FMA, load and reduction held for 30 cycles while
                     SETRM, SETTRAP, GETFLAGS, FENCE, CLRFLAGS and CLRTRAP
                     pass; the held command offered at most 3 cycles after
                     the broadcast and stamped with the broadcast VL (VL 0
                     included); a segmented fault-only-first load holds; an
                     illegal one (strided, NF 8 from v30) holds nothing; a
                     flush ends the hold and the committed configuration keeps
                     the broadcast VL; a load held in the output stage at a
                     flush holds nothing
==================== ==========================================================

Results on the RTL of commit 1ff9df1, ``python dv/tests/cmd/run.py --jobs
2``: in each configuration 5 of 7 tests pass (``cmd_setvl``, ``cmd_flush``,
``cmd_watchdog``, ``cmd_throughput``, ``cmd_fof``; the held command is
offered 2 cycles after the broadcast). ``cmd_legality`` and ``cmd_random``
fail on one rule: the front end accepts a segmented access with ``NF`` 8 at
``LMUL`` 8 (``8 x 8 = 64`` registers, above 8, and past register 32), which
the programming model's Segmented accesses make illegal; ``cmd_legality``
uops 113 and 114 (NF 8 at LMUL 8, plain and fault-only-first), and
``cmd_random`` uop 1403 (frame ``0d580fc01f060004``, a fault-only-first NF 8
load at SEW 32, LMUL 8), each decoded as a legal load where the model
expects ILLEGAL. NF 2 at LMUL 8 and NF 4 at LMUL 4 are rejected as they
should be. Every other uop of both tests matched. Decoded OK by
``cmd_random`` (main configuration): 52 REDUSUM (3 widening), 29 REDOSUM (4
widening), 41 REDMAX, 51 REDMIN, 16 FDOT4 (7 vector-scalar), 30 segmented
loads, 29 segmented stores, 8 fault-only-first loads (2 segmented); 9 VL
broadcasts (one for the NF 8 load the front end accepted). With the decode
hold removed (one line, ``fof_stall`` tied low, in a copy of 1ff9df1; main
configuration) ``cmd_fof`` fails (every held command passes before the
broadcast) and ``cmd_random`` reports five more uops stamped with the VL
from before the broadcast.

Scrubber, clock gating and quiesce tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests of the register-file scrubber (register file chapter,
Scrubber) and of clock gating with the quiesce handshake (clock gating
chapter), both configurations. Their environment: ``env/ogv_vrf_backdoor.py``
reads and flips stored 72-bit lane words of the register file (the flop
arrays of the main configuration, every macro copy of the safety-monitor
one), so that errors are planted in any register, beat, lane and bit;
``env/ogv_scrub_watch.py`` records the scrub reads (shared-port reads of a
bank with no shared client granted), the bank writes and the ECC reports;
``env/ogv_quiesce_mon.py`` checks the handshake every cycle (acknowledge
only with the request and after every accepted command's response, every
B and every last R beat; while acknowledged no command beat, no AR, AW or
W valid, nothing on R, B or m_rsp; the acknowledge falls after the
request). Expected values: registers and memory from the reference model,
stored code words from the SECDED code of the common cells chapter
(``model/secded.py``), the scrubber's counts and bounds from
``model/scrub.py`` and the gated-cycle rules from ``model/cg.py``, both
written from the chapters.

======================== =====================================================
test                     content
======================== =====================================================
test_scrub_ce            single-bit errors (data or check bit) planted in
                         random slots and lanes, one slot with two lanes,
                         before the enable (SCRUB_INTERVAL 0, acts as 16)
                         and while the walk runs (16): every planted word
                         stored clean with the model's data within one
                         pass, its write-back between its first and second
                         scrub read, SCRUB_CE and SAF_CNT(1) = planted slots,
                         SAF_FIRST (lowest lane of the lowest slot, SUB 1),
                         level 1, unchanged after another pass; the first
                         pass within its bound; every word clean at the end
test_scrub_ue            a planted double-bit error under FMA traffic that
                         does not read it: SCRUB_UE, SCRUB_UE_SLOT (slot,
                         VALID), SAF_CNT(2), level 2, SAF_FIRST (SUB 1), all
                         responses OK; the word left in place, one report per
                         pass; a second one in a higher slot moves UE_SLOT;
                         an FMA reading it completes MCHECK ECC_UE (model);
                         rewritten, nothing more is reported
test_scrub_newer_write   an FP64 FMA's write of the slot timed d = -2 .. 5
                         cycles after its scrub read (released from the walk's
                         read of an earlier slot, calibrated, the distance
                         measured): the stored word is the FMA's value, no
                         later write of that lane, SAF_CNT(1) = SCRUB_CE =
                         trials with d >= 0; distances 0, 1, 2 required
test_scrub_mix           the random mix with the scrubber at its shortest
                         interval and single-bit errors planted every 150 to
                         400 cycles: responses and register dumps against
                         the model, every word clean at the end, no UE, the
                         CE count bounded by the planted errors and restores
test_scrub_read_correct  an instruction read of a corrected word queues its
                         write-back (walk out of reach): six reads, one
                         report (SUB 0), SCRUB_CE 0, the word clean; with the
                         scrubber disabled every read reports and the word
                         keeps its error
test_scrub_reset_flush   reset 1, 2 and 3 cycles after the scrub read of a
                         damaged slot: reset values of every scrubber
                         register, no scrub read while disabled, every word
                         cleared, the walk restarts at slot 0; a history
                         restore of a damaged slot timed d = -1 .. 3 cycles
                         after its scrub read (older load with SLVERR, younger
                         FMA writer): the restored value stays (model), no
                         later write; distances 0, 1, 2 required
test_regs_scrub          reset values, read-back of the shadow set and its
                         reserved bits, read-only status, no walk without
                         SHADOW_APPLY, read spacing at SCRUB_INTERVAL 40 and
                         at 0, 1, 15 (acts as 16), POS is the next slot and
                         holds while disabled, the walk continues at POS, the
                         pass count and the wrap to slot 0, an apply pending
                         while a load is in flight
test_perf_scrub          FP32 kernel of test_perf_fma_kernel with the walk at
                         interval 16: target >= 15 FMAs/cycle (main
                         configuration), the walk moving, a planted operand
                         error reported once; the full pass measured idle,
                         under the kernel and under a mixed stream: target
                         <= NSLOT x 16 + SCRUB_WAIT_LIMIT cycles
test_cg_counts           CG_CTRL 0 after reset; FMA, MISC, DIV, LOAD and STORE
                         workloads in two bursts with idle gaps: the regions
                         the class does not wake count every cycle of the
                         window, the woken ones fewer (at least their run
                         cycles) and at least the idle gaps; PERF_GATED(1) 0
                         with one pipe; CG_CTRL.DIS = 1: no count moves;
                         ``test_en_i`` high: counts unchanged
test_quiesce_traffic     the random mix with the scrubber on and quiesce
                         requests at random cycles: the quiesce monitor's
                         checks, STATUS.QUIESCED, REG_ID answering, every
                         region gated, SCRUB_STATUS held while quiesced; at
                         least three handshakes
test_quiesce_axi_bp      heavy random back-pressure on every AXI channel and
                         long read latency, requests with bursts in flight;
                         the B channel and the R channel stalled for 600
                         cycles with transactions outstanding: no acknowledge
                         until released
test_quiesce_frame       the command source paused after beat 1 of 3, 2 of 3
                         (strided load) and 1 of 2 (load, vector-scalar FMA):
                         no acknowledge and TREADY high while the frame is
                         half sent, the rest accepted, the next frame not
                         before the drop; a request with no frame started
                         stops the port before the next frame
test_quiesce_trap        the request in the first restore cycle of an OF trap
                         with four younger LMUL-8 writers, and a few cycles
                         before the trap: acknowledge after the last restore
                         write and the TRAP / FLUSHED responses; register file
                         against the model after CLRTRAP
test_quiesce_b2b         30 back-to-back handshakes under a continuous stream
                         (raised again in the cycle after the acknowledge
                         falls), progress between them; ten requests dropped
                         before their acknowledge: no acknowledge after a drop
======================== =====================================================

FP8 and FDOT4 at the top level
------------------------------

Top-level tests of FDOT4, both configurations, against the reference model
(its FDOT4 is written from the programming model, FP8 and the four-way dot
product, by an engineer other than the designers: ``OgvModel`` executes
FDOT4 in its FMA path, element by element with ``fp8.fdot4_ref``, the exact
sum of the four products and the accumulator rounded once). The model's
self-test (``dv/model/test_model.py``) checks hand-computed FDOT4 sums (an
exact sum, an exact-zero sum in RNE and RDN, ``inf x 0``), the element
layout (word ``i`` of VS1 and VS2, the scalar's low four bytes), VL at SEW
32 from 0 to VLMAX at LMUL 1 to 8 with the tail undisturbed, overlapping
groups, every legality rule of FDOT4 (SEW, FMT, WIDEN, alignment, F8CVT,
SAT and bits 43:40, RM 5, malformed frames, F8A on another FMA), traps at
the lowest element with rollback and the accrued flags, and the residue,
lane-compare and ECC machine checks counted as for an FMA. The operand
generator is ``dv/env/ogv_fp8_stim.py`` (operands only). Each test is one
file:

======================== =====================================================
test                     what it checks
======================== =====================================================
test_fdot4_fp            every format pair x five static modes and the
                         dynamic mode x vector-vector and vector-scalar, LMUL
                         1, VL = VLMAX; sources loaded at SEW 8, accumulator
                         at SEW 32; operand kinds (random, special codes,
                         cancelling products, zero products, infinite terms
                         and NaNs, the accumulator at the largest finite
                         magnitude, tiny accumulators beside the smallest
                         products); for every pair and mode the rows of the
                         special-case table (NaN in a, b or the accumulator,
                         signalling NaNs, ``inf x 0`` also beside a NaN,
                         ``inf - inf`` among products and the accumulator,
                         infinities of one sign, signed zero sums, a
                         cancellation that leaves the accumulator exactly,
                         overflow in the directed modes); results stored at
                         SEW 32, flags in every response
test_fdot4_vl_lmul       every VL from 0 to VLMAX at LMUL 1, 2, 4 and 8 (the
                         accumulator group reloaded before and stored whole
                         after each FDOT4: results, tail and beats past VL);
                         format pair, mode (static or dynamic) and form drawn
                         per instruction; the register groups rotate
test_fdot4_trap          enabled traps: NV (``inf x 0``, an E5M2 signalling
                         NaN, a signalling NaN accumulator, ``inf - inf``), OF
                         (RUP and RDN past the largest finite value), NX, the
                         vector-scalar form; lowest trapping element (a
                         second one above it in half the cases), cause FP,
                         the instruction's flags; destination restored; a
                         chained store (never on AXI), an FMA, a load, SETVL
                         and GETFLAGS FLUSHED until CLRTRAP; flags of the
                         trapping FDOT4 not accrued; UF and DZ enabled: no
                         trap (FDOT4 never raises them); register file after
                         every case
test_fdot4_flush         the flush-write sweeps with an FDOT4 writer (LMUL 8,
                         vector-vector and vector-scalar): trap first (an
                         older load into an MPU hole, the FDOT4's writes
                         moved across the flush cycle) and writer first (an
                         NV-trapping FMA 0 to 20 cycles behind); the write
                         watch's rules and the register file after each case
test_fdot4_chain         strips of SEW-8 loads of a and b, SETVL to SEW 32,
                         FP32 accumulator load, FDOT4 and FP32 store, back to
                         back (LMUL 8, 2, 1; every format pair; vector-scalar
                         strips; reused groups: RAW, WAR, WAW; an FDOT4
                         accumulating onto the previous FDOT4's result); the
                         first LMUL-8 strip alone under the write watch: the
                         FDOT4's first write before the accumulator load's
                         last write, the store's first read before the
                         FDOT4's last write (beat-level overlap)
test_fdot4_residue       FDOT4 without injection over every pair and operand
                         kind: no report; an injection in every checker slot
                         an FDOT4 beat uses (formatter with the FP8 operand
                         identity, both aligner stages, the multiplier slot
                         with the FP8 product and fixed-point sum identities,
                         the FDOT4 adder identity, anticipator, normalizer,
                         rounder), both sub-datapaths, twice, random lane and
                         pair, a third vector-scalar: MCHECK RESIDUE (model),
                         the younger load FLUSHED, one report (SAF_SYND,
                         SAF_FIRST with lane, block and sub, SAF_CNT(0) = 1,
                         SAF_RCNT of the block only, level 2, interrupt),
                         every pipe reporting; checker stage to the fault
                         outputs within 8 cycles; an adder injection into an
                         FDOT4 sent 0 to 24 cycles behind a trapping FMA
                         (its check before, in and after the flush cycle):
                         one report each, TRAP and FLUSHED (model), a check
                         in the flush cycle required
test_fdot4_lane_compare  armed FDOT4 (every pair, both forms, partial last
                         beats) with a dependent FDOT4 behind it: DONE, one
                         diagnosed completion, LC_PASSCNT + 1, LC_RESULT (PPB
                         2, PASSES 2 x beats up to VL), no report; injected
                         result flips (sub 0 and 1): MCHECK LANE_CMP (model),
                         a FLUSHED load, MISMATCH, one report (SAF_FIRST
                         even lane of the pair, BLOCK 0, SUB 0), LC_RESULT
                         (beat 0, pair, RES 1), fault outputs within 8 cycles
                         of the compare, every pipe reporting
test_fdot4_ecc           single-bit error in beat 0 of an SEW-8 loaded FP8
                         source (a in vector-vector, b in vector-scalar):
                         corrected results (model), ECC_CE once (level 1,
                         SAF_SYND, SAF_FIRST lane, SAF_CNT(1) = 1, STATUS,
                         interrupt); double-bit error: MCHECK ECC_UE, a
                         younger FDOT4 and store FLUSHED (the store never on
                         AXI), ECC_UE once (level 2); decoder to the fault
                         outputs within 8 cycles; clearing the source
test_random_mix_fp8      the random mix (SEG_MIX: SEW 8 in SETVL, segmented,
                         fault-only-first and SEW-8 loads and stores) with
                         half the SEW-32 FMA-class draws FDOT4 (random pair,
                         mode, form, aligned registers), FDOT4 at SEW 16 and
                         64 and with F8CVT or SAT set (ILLEGAL), SEW-8 loads
                         of an FP8 pool behind SETVL to SEW 8, SETTRAP of NV,
                         OF, NX; register file after every trap. A test of
                         its own, so the other mixes keep their streams; in
                         ``RANDOM_TESTS`` (repeated on every seed in
                         ``--long``)
test_perf_fdot4          main configuration: FDOT4 kernel into v0..v7 (LMUL
                         1, VL = VLMAX), 1,000 instructions, FP8 products per
                         cycle (4 x VL x instructions over first command beat
                         to last response), target >= 60; the vector-scalar
                         kernel and the kernel with DZ enabled printed; a
                         chain of 64 dependent single-beat FDOT4s, cycles
                         per link from link 16, target <= 6. The
                         safety-monitor configuration prints its figures
======================== =====================================================

Top-level tests of the FP8 conversions, both configurations, against the
reference model (one test per file): ``test_cvt_fp8`` (every direction and
format pair, widening every FP8 code, narrowing the boundary values of
``dv/env/ogv_cvt8_values.py``: every FP8 value and its source-format
neighbours, halfway points, the largest finite values and just above them,
the subnormal range and below it, NaN payloads, signaling NaNs, infinities,
zeros; every static mode and the dynamic mode, SAT 0 and 1; a sample of two
source groups per pair in CI mode, every boundary value with ``OGV_ITER``),
``test_cvt_fp8_vl_lmul`` (every pair and SAT at every legal LMUL, VL 0, 1, a
partial last beat and VLMAX, random aligned non-overlapping groups),
``test_cvt_fp8_tail`` (every pair at its largest group, VL at VLMAX, one
element and one destination beat below it, and 1), ``test_cvt_fp8_illegal`` (42 illegal encodings and 9 legal neighbours, the
table checked against the model), ``test_cvt_fp8_trap`` (OF, NV, UF, NX
traps of narrowing and NV of widening, lowest element, younger work FLUSHED,
no accrual, and cases that must not trap), ``test_cvt_fp8_rollback``
(history-buffer restore of a trapping conversion's whole destination group,
trap in the last source beat), ``test_cvt_fp8_chain`` (SEW-8 load, widening
conversion, FP32 or FP16 FMA, narrowing conversion, SEW-8 store, back to
back), ``test_cvt_fp8_flush`` (the flush-write sweeps with a narrowing and a
widening FP8 writer), ``test_cvt_fp8_residue`` (no report on a clean FP8
stream; rounder-checker injection per slot on FP8 conversions of every
direction: MCHECK RESIDUE, one report, fault latency; the injected
conversion swept around a flush: one report, or the flip kept for the next
conversion).


Formal proofs
-------------

``make formal`` (``dv/formal/run_formal.sh``, part of the CI command) proves
the common cells' control properties with SymbiYosys (mode prove, smtbmc
with yices), each in a wrapper of immediate assertions under
``dv/formal/<cell>/``, the two properties the equivalence of the mutant m01
rests on (the formatter's shift limit at the aligner, ``dv/formal/fma_align/``,
and the residue path's far-addend gating, ``dv/formal/fma_res_far/``), and
the eqy check of m01 itself (``dv/formal/fma_m01/``); see Mutants. The
requirements ask for each proved property to be
written also as concurrent SVA and run in Verilator; the bound checkers of
``rtl/common/chk`` (bound into every instance by ``common_bind.sv``, built
into every bench and the top level with assertions on) hold them as
follows.

================ ======================== =====================================
cell             proved property          concurrent assertion in Verilator
================ ======================== =====================================
ogv_fifo         a_count_range            ogv_fifo_chk.a_count_range
ogv_fifo         a_empty_consistent       ogv_fifo_chk.a_empty_consistent
ogv_fifo         a_full_consistent        ogv_fifo_chk.a_full_consistent
ogv_fifo         a_count_step             ogv_fifo_chk.a_count_step
ogv_fifo         a_head_stable            ogv_fifo_chk.a_head_stable
ogv_fifo         a_data (order of a       ogv_fifo_chk.a_data: every accepted
                 tracked entry)           pop reads the oldest entry of the
                                          checker's shadow copy of the
                                          accepted pushes (a ring of DEPTH
                                          entries; also bound into
                                          ogv_fifo_ram)
ogv_fifo         pointer and tracking     none (proof invariants on internal
                 invariants               state)
ogv_arb_rr       a_onehot, a_to_requester ogv_arb_chk.g_rr: the same names
                 a_valid,
                 a_grant_when_valid,
                 a_index, a_fair
ogv_arb_rr       a_ptr_range, a_fair_inv  none (proof invariants)
ogv_arb_fixed    a_onehot, a_to_requester ogv_arb_chk.g_fixed.g_conc: the same
                 a_valid, a_lowest,       names, concurrent, sampled at every
                 a_index                  ``clk`` edge outside reset; the cell
                                          has no clock, so the clocked checker
                                          (``CLOCKED = 1``) is instanced beside
                                          it in the common suite's arbiter
                                          harness (``ogv_arb_tb``); the bind
                                          into every instance keeps them as
                                          deferred immediate assertions
ogv_credit       a_range, a_avail, a_step ogv_credit_chk: the same names
ogv_credit       a_init (INIT after       ogv_credit_chk.a_init: the first
                 reset)                   cycle out of reset holds INIT
ogv_fma_align    a_ext_lsb (with the      none: a proof of the equivalence of
                 formatter's a_fmt_limit  the mutant m01 (Mutants), not a
                 and stage invariants)    checker property
ogv_fma_res_path a_far_err, a_far_taken   none: a proof of the equivalence of
                                          the mutant m01 (Mutants), not a
                                          checker property
================ ======================== =====================================

The checkers also assert the cells' usage rules (no push while full, no pop
while empty, no take at zero, no give past MAX), which the proofs do not
assume: the wrappers drive illegal requests too. The rows marked "none" are
listed in the README's known issues. ``python dv/tests/common/run.py`` runs
every twin above in Verilator (the FIFO, RAM-FIFO, arbiter and credit
harnesses of the common suite).

Three control blocks of the second release are proved the same way, each
property taken from its chapter (clock gating chapter: Enable and Quiesce
handshake; register file chapter: Scrubber, Read), in a wrapper of
immediate assertions with free inputs and reset forced in the first cycle
(``dv/formal/cg_region``, ``dv/formal/quiesce``, ``dv/formal/vrf_scrub``).
Each proved property is also a concurrent assertion of the block's bound
checker, on in every top-level test (``ogv_cg_chk`` is bound into every
``ogv_cg_region`` by ``ogv_cg_bind``, ``ogv_quiesce_chk`` into ``ogv_top``
beside the sequencer, ``ogv_vrf_scrub_chk`` into every ``ogv_vrf_scrub``).

================ ======================== =====================================
block (tasks)    proved property          concurrent assertion in Verilator
================ ======================== =====================================
ogv_cg_region    a_wake_open,             ogv_cg_chk: the same names (the
(HOLD 8, 2, 3)   a_force_open,            idle-run count and the expected
                 a_reset_open,            hold value are the checker's own
                 a_close_after_hold,      registers, as in the wrapper)
                 a_hold_open,
                 a_open_cause,
                 a_gated_flag,
                 a_hold_range,
                 a_hold_step (the hold
                 counter loads HOLD in a
                 busy, wake, force or
                 reset cycle, else counts
                 down to zero)
ogv_quiesce      a_reset_idle, a_req_reg, ogv_quiesce_chk: the same names
                 a_pause_req,             (a_ack_applied with a_ack_needs_req
                 a_ack_applied,           for the request of the cycle before)
                 a_ack_falls,
                 a_ack_holds,
                 a_ack_drained,
                 a_ack_gated, a_ack_rises
                 (acknowledge two cycles
                 after the drain
                 conditions with the
                 request held)
ogv_vrf_scrub    a_rd_wait_bound,         ogv_vrf_scrub_chk: the same names
(edge, safety)   a_rd_force_at_limit,     (a_rd_force_at_limit also asserts
                 a_rd_force_raised,       the port's grant, which the proof
                 a_rd_hold,               assumes)
                 a_no_start_paused,
                 a_no_start_disabled,
                 a_wait_track (the wait
                 count equals the refused
                 cycles)
================ ======================== =====================================

The scrubber proof assumes the shared read port's contract of the register
file chapter (a grant only with a request, and the grant in the cycle the
force bit is up; a write-back grant only with its request); at the top
level ``a_rd_force_at_limit`` and ``a_rd_gnt_to_req`` check the register
file's side of it. The clock-gate latch of ``ogv_clk_gate`` is in the
region proof but no property is on the gated clock itself;
``a_rd_slot_range`` of the scrubber checker is simulation only (its proof
would need invariants on the walk position and the queue).

Run on the tree that added them: ``bash dv/formal/run_formal.sh``, 25 of 25
tasks proved (211 s on the loaded machine); each of the three new proofs
fails on a planted fault in a copy of its block (the hold counter not
loaded by the wake term: ``a_hold_step``; the acknowledge without the
request input: ``a_ack_applied``; the force bit one cycle early:
``a_rd_force_at_limit``). The top-level tests that bind the checkers,
``test_cg_counts``, ``test_quiesce_*`` and ``test_scrub_*``, pass in both
configurations with the concurrent twins on (``python
dv/tests/top/run.py --config 0|1 --tests ... --jobs 2``).

Cover points
------------

``make coverage`` measures the cover points below on the top-level CI-mode
tests (``python dv/run_tests.py --coverage``: every test of the top suite,
seed 11 in the main and 12 in the safety-monitor configuration, on
Verilator builds with ``--coverage-line --coverage-user``), together with
the line and branch coverage of ``rtl/``. ``dv/coverage/report.py`` adds up
every simulation of both configurations and fails on any bin never hit.

Counted by the scoreboard (``dv/coverage/ogv_cover_points.py``, enabled by
the coverage mode only; a command counts when it executes, not when the
unit is trapped or it is ILLEGAL, except for the ILLEGAL bin and
``illegal_rule``):

- ``fma_op``: every FMA function (12) x format (FP64, FP32, FP16, BF16) x
  effective rounding mode (RNE, RTZ, RDN, RUP, RMM; a dynamic RM counts as
  the mode it selects) x form (vector-vector, vector-scalar), 480 bins;
- ``fma_widen``: widening x function (ADD to NMSAC) x format (FP16, BF16),
  16 bins;
- ``result_class``: every element result of an OK FMA command, per
  destination format: zero, subnormal, normal, infinity, NaN (20 bins);
- ``flag_raised``: each of NV, DZ, OF, UF, NX raised by an FMA, DIV or MISC
  command (the response's flags, or the accrued flags' change when the OK
  response is suppressed);
- ``vl_shape``: LMUL (1, 2, 4, 8) x SEW (16, 32, 64) x VL class (0; one
  element; a partial last beat; VLMAX) of every vector command, 48 bins;
- ``unit_stride_access``: load or store x base offset within a bus beat
  (beat-aligned, element-aligned, byte offset) x length (within one bus
  beat, one burst of up to 8 beats, several bursts), 18 bins; and
  ``unit_stride_4k_crossing`` (load, store);
- ``trap_cause``: FP per flag (NV, DZ, OF, UF, NX), LOAD_SLVERR,
  LOAD_DECERR, ILLEGAL; ``trap_element``: the reported element of a trap
  with an element index is the first, a middle or the last element under VL;
- ``bus_error``: asynchronous BUS_ERROR with STORE_SLVERR and STORE_DECERR;
- ``reset_responses_outstanding``: reset while the scoreboard waits for
  responses.

SystemVerilog cover properties of the protocol checkers (``dv/assert``,
bound on the top-level ports), reported per instance: outstanding AXI reads
at the configuration's limit and outstanding writes at the limit
(``c_rd_full``, ``c_wr_full``); reset asserted with AXI reads or writes
outstanding (``c_rst_rd_out``, ``c_rst_wr_out``); ``s_cmd`` stalled and then
accepted, and ``m_rsp`` stalled with a response waiting and then accepted
(``c_stall`` of each AXI4-Stream checker).

- ``tininess``: per element of an OK FMA or DIV command whose result is
  zero, subnormal or of the smallest normal magnitude, recomputed with the
  reference model's element functions on the operands before the command:
  tiny and exact (a subnormal result without NX), tiny and inexact (UF: the
  programming model detects tininess after rounding), and rounding up to the
  smallest normal (the smallest normal with NX and no UF while the result in
  RTZ is under it: tiny before rounding, not after), for FMA and DIV (5
  bins; DIV has no rounding-up bin: a quotient of two p-bit significands
  under the smallest normal is at most the p-bit value one unit in the last
  place below it, so it is tiny after rounding in every mode);
- ``illegal_rule``: every ILLEGAL command counted by the legality rule of
  the front-end chapter (Legality) that the reference model names
  (malformed frame, class or function, vector reserved bits 47:40, RM 5 or
  6, FMT against SEW, VD, VS1 and VS2 alignment, WIDEN form, widening
  overlap, VSCALAR or WIDEN on a memory access, base address above 32 bits,
  configuration reserved bits, SETVL SEW 8, SETRM above 4; 15 bins); the
  divide and misc chapters' own rules count only in ``trap_cause``;
- ``fence_writes_outstanding``: a FENCE command word taken on ``s_cmd``
  while AXI write bursts are open (AW taken, B not returned; they are older
  stores', released at their commit). Counted by a port monitor of the
  coverage mode (``dv/coverage/ogv_cover_mon.py``), as the scoreboard does
  not see the AXI channels.

``test_cover_points`` reaches the bins no other test reaches: VL 0 at LMUL 2
and SEW 32, LMUL 4 and SEW 16, LMUL 8 and SEW 64; the FP32 FMA and DIV
tininess cases; a FENCE sent once the first AW of an older store of a whole
LMUL 8 group has been taken.

Mutants
-------

``dv/mutants/mutants.tsv`` is the one table of the sign-off section's
mutants: 30 one-line faults on lines drawn once with ``shuf`` (seed and
command in the table's header; ``dv/mutants/draw.sh`` lists the candidate
statements of the design files, 15 drawn from the datapath files and 15
from the control files). Each row gives the file, the line at the draw, the
old and the new text, whether the line is control or datapath logic, the
suite and the runner arguments that run it (the smallest configuration that
has the line), and the result of the last run. ``make mutants``
(``dv/mutants/run_mutants.py``) applies each fault to a copy of the
repository under ``build/mutants/<id>/`` (the line whose text equals the old
text, nearest the recorded line) and runs the suite there: a failed test,
an assertion of a bound checker or a simulator error kills the mutant; a
passing run is a survivor; a fault that does not apply or does not build is
an error. ``--ids`` runs a subset, ``--record`` writes the results into the
table. A survivor needs a new test or a proof of equivalence (eqy or mcy);
at most two may be waived, each with a reason in the README's known issues.
A row whose result starts with ``waived:`` (its reason follows) or
``equivalent:`` (the proof that shows it) counts as such when it survives;
the runner refuses a table with more than two waived rows. Survivors and
what answers them: m01 (sticky extension bit of the FMA aligner) by the
eqy check ``dv/formal/fma_m01`` with the two SymbiYosys proofs it rests on
(all in ``make formal``, below); m17
(element of a watchdog MCHECK) by ``commit_hb::test_commit_wdog_report``;
m20 (old-destination read slot of the divide unit) by
``top::test_div_vl_lmul`` (partial last beats; ``test_div_fp`` has none);
m28 (PERF_STALL) by ``top::test_perf_stall``; m23 and m25 are the two
waived rows.

m01 and eqy. The mutant clears bit 0 of the aligner's sticky extension
(``ext_o``). ``ogv_fma_align`` is instanced twice, by ``ogv_fma_lane`` only:
``u_align_w`` with PREC 53 and ``u_align_n`` with PREC 24; the lane has no
parameters, so both shipped configurations have these two, and the check
runs at both widths. The aligner alone is not equivalent to its mutant: the
addend's bit j lands on extension bit 0 for a shift of WF + j, so a free
shift input at or past WF sets it. The formatter with the aligner is not
either: a far addend (``align_far_o``) may carry such a shift. The mutant is
unobservable given two facts of the RTL, each proved on its own:

- Input constraint: in every cycle that loads the aligner (``en_i``, the
  lane's S2 valid bit), ``far_i || sh_i < WF``. ``ogv_fma_format`` gives a
  far addend (absent or zero addend, or a limited shift at or past WF) or a
  shift below WF, and the S1/S2 register carries it to the aligner: proved
  by ``dv/formal/fma_align`` (``a_fmt_limit``, ``a_s2_limit``) at both widths.
  For a shift below WF the addend's lowest bit lands at WF - shift, at least
  1, so the extension's bit 0 is clear and the mutant's cleared bit changes
  nothing.
- Reader: ``ext_o`` goes only to ``ogv_fma_res_path``'s ``ext_i`` (read from
  the lane's connections), whose outputs do not depend on it in cycles with
  ``far_i`` high: its residue is registered with ``far_s4`` and the
  second-stage check is enabled by ``!far_s4``. ``dv/formal/fma_res_far``
  proves it at both widths: two copies of the residue path on the same
  inputs, the second reading a free value instead of ``ext_i`` whenever
  ``far_i`` is high, with the stage enables of a reset valid pipeline as the
  lane drives them (``a_far_err``, ``a_far_taken``: equal errors and taken
  injections; k-induction of depth 8, so that the base case follows a beat
  from S1 to its last check). The residue path loads the extension
  only one cycle after the aligner was loaded (the S3 valid bit follows the
  S2 one), so the aligner's state before its first load is never read.

The eqy check covers the rest: ``ogv_fma_align_eqv`` wraps the aligner with
its inputs constrained as above (a shift at or past WF without ``far_i`` is
replaced by 0, so the reachable inputs are exactly the constrained ones) and
its extension as the residue path reads it (``ext_o`` while ``far_o`` is
low, 0 while it is high); the other outputs are the aligner's.
``dv/formal/fma_m01/run_eqy.sh p53|p24 WORKDIR`` writes the mutated aligner
from the table's old and new text into the work folder and runs eqy on the
wrapper around the original and around the mutant (``ogv_fma_m01.eqy``: only
the ports matched, the output partitions merged into one so that no
register output becomes a cut point, which would forget what the registers
were loaded with; strategy sby with ABC's PDR, an unbounded proof; the gold
design's registers start undefined, the gate's arbitrary). An optional third
argument checks another aligner file in place of the mutant. ``make formal``
runs both widths with a time-out of 300 s each and counts a failed,
undecided or timed-out run as not proved.

Runs on the RTL of fd61e68 (the aligner, formatter, residue path and lane
last changed in 9292a39), on the 8-core machine at a load average of 20 to
27: ``make formal`` (all 19 tasks) passed in 343 s, of which
``run_eqy.sh p53`` 25 s and ``p24`` 9 s, ``dv/formal/fma_res_far``
p53 184 s and p24 88 s (nearly all of it building the proof model from
the sources; the proofs themselves take a few seconds). That the checks can fail was shown on copies in
the build folder, not committed: an aligner whose ``ext_o`` clears bit 1
instead of bit 0 (a fault the formatter's shifts reach: a shift of WF - 1
puts the addend's lowest bit there), given to ``run_eqy.sh`` as its third
argument, was reported not equivalent with a counterexample (eqy DONE
(FAIL), script verdict FAIL) at PREC 24 (10 s) and PREC 53 (29 s); the
mutant in wrappers without the input constraint, or without the reader's
view of the extension, was reported not equivalent at PREC 24 (9 s each);
and a residue path whose second-stage check is enabled without
``!far_s4`` failed ``dv/formal/fma_res_far`` p24 in its base case, at
step 6 (170 s). Earlier forms of the check that did not finish in time:
the lane's whole addend path (formatter, aligner, residue path) with eqy,
not decided in 25 minutes at PREC 24; the wrapper above with smtbmc and
yices instead of PDR, 3 minutes at PREC 24 (one merged partition, depth 2)
and stopped unfinished after 2 to 4 minutes at PREC 53.

Gate-level netlist test
-----------------------

The requirements' sign-off asks that the synthesized netlist of the smallest
shipped configuration (the safety monitor, ``CONFIG = 1``) pass one
top-level test and, started from X in Icarus, leave reset with every control
output known. The test runs on the netlists that are laid out.
``syn/run_gls.sh`` (``make gls``; ``syn/run_pnr.sh`` calls it after the
unit-by-unit synthesis and before any layout) links the glue's netlist
(module ``ogv_top``: the two reset synchronizers, the error-injection
decode, the lane-compare merge and result select, the core idle term) with
the netlist of every unit module of the unit-by-unit synthesis
(``syn/run_units.sh``; ``results/.../1_2_yosys.v`` in
``build/syn/<config>-units/<module>/``, each module synthesized once), as
the timing of the whole design links them. ``make pnr`` lays out each unit
module from that same file, in its synthesis folder, and fails a module
whose netlist is not the one simulated (the SHA-256 of every simulated file
is kept with the result in ``build/gls/<config>/``). The glue is simulated
but laid out nowhere, so no layout runs its reset synchronizers' recovery
and removal checks. A unit module whose synthesis did not finish, a
missing netlist, a netlist older than its unit's split file, or two files
that define the same module fail the run. ``bash syn/run_gls.sh safety
--flat`` runs the same test on the flat netlist of ``bash syn/run_synth.sh
safety`` (``build/syn/safety-ogv_top/``), which no layout uses. The script
compiles the netlists with Icarus (``iverilog -g2012``) together with the
ASAP7 standard-cell Verilog models of the flow's platform folder
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the RVT files, read where
they are) and the project's macro simulation models
(``rtl/common/macro_models.f``), and runs ``dv/tests/gls/test_gls.py`` on
them with cocotb (``dv/tests/gls/run.py``).
The simulation has no delays: the cells' specify blocks are not used, and
Icarus ignores the edge-sensitive ``ifnone`` paths of the cells with
asynchronous set and reset (a warning, not read as an error). A missing
netlist, model folder or macro model, a compile error, a test that fails or
reports no result fails the target.

``test_reset_x`` (X check). No initial value is set: every flip-flop (the
cells' UDPs) and every macro word starts at X. The testbench drives every
input to a known value from time 0, holds ``rst_ni`` low for three ``clk``
cycles and ``prst_ni`` for three ``pclk`` cycles (the integration chapter's
reset length), asserted together, and releases each. From the release of
each domain's reset on, for 64 ``clk`` cycles (past the register-file clear
of 32 cycles) and at each falling edge of ``clk``, every control output must
be 0 or 1:

- core domain: ``s_cmd_tready``, ``m_rsp_tvalid``, ``m_axi_awvalid``,
  ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``,
  ``irq_fault_o``, ``irq_done_o``, ``fault_level_o``, ``quiesce_ack_o``;
- register domain: ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
  ``s_axil_arready``, ``s_axil_rvalid``.

The payload and qualifier outputs (``m_rsp_tdata``, ``m_rsp_tlast``, the AXI
address, length, size, burst, data, strobe and last outputs, ``s_axil_bresp``
and ``s_axil_rdata``/``rresp``) are not control outputs: the X check does
not require them known while their valid is low; the command test below
requires them known whenever their valid is high.

``test_cmd_sequence`` (one top-level test). After a second reset of the same
length and the register-file clear, the test programs MPU region 0 through
``s_axil`` (a cocotbext-axi AXI4-Lite master in the ``pclk`` domain) over
bytes 0x0000 to 0x6003, read and write, disables the other region and
applies the shadow set; then it sends the command sequence one frame after
another on ``s_cmd`` (``frames_of`` in ``dv/tests/gls/test_gls.py``, then
``later_frames`` in ``dv/tests/gls/gls_frames.py``); the memory is a
cocotbext-axi AXI RAM with random operands:

- SETVL (VL 4, SEW 32, LMUL 1), three unit-stride FP32 loads, a
  multiply-accumulate (MACC), a vector-scalar multiply, two stores, GETFLAGS
  and FENCE;
- one DIV (FP32 division, vector-vector) and one MISC command (MIN), each
  result stored;
- a trap and its restore: three loads (the operand register, whose odd
  elements are the largest finite FP32, and two destination registers with
  random words), SETTRAP with the overflow trap enabled, a multiply of the
  operand by itself that overflows at element 1 (TRAP, cause FP, element 1,
  flags OF and NX), a younger ADD into the second destination, a chained
  store of the trapping destination and a GETFLAGS (all three FLUSHED, the
  store never on AXI), CLRTRAP, SETTRAP 0, stores of both destinations
  (their loaded words, restored from the history buffer) and FENCE;
- FDOT4: two SEW-8 loads of random finite FP8 bytes and two FP32
  accumulator loads, an FDOT4 vector-vector (E4M3 by E5M2) and an FDOT4
  vector-scalar (an E5M2 scalar of four bytes by E4M3), both results stored;
- FP8 conversions: a narrowing FP32 to E4M3 with SAT set, whose element 0
  (1000.0) saturates to 448 (0x7E), stored at SEW 8, and a widening E4M3 to
  FP16, stored at SEW 16;
- a unit-stride segmented load and a segmented store with NF 2 (SEW 32),
  and unit-stride stores of both field registers;
- a fault-only-first unit-stride load from 0x5FF8 whose elements 2 and 3
  lie in the bus beat that holds the region's limit (element 3 not
  permitted): the OK response carries the trimmed VL, the trimmed register
  is stored at that VL, then SETVL and FENCE.

Two more parts follow, each after the responses of the one before:

- scrub: SAF_INJECT armed for a single-bit ECC error in lane 0, a load of
  v0 (its beat 0, the scrubber's slot 0, is stored with one flipped bit) and
  FENCE; then SCRUB_INTERVAL 16 (the shortest interval) and SCRUB_CTRL.EN
  through the shadow set; SCRUB_CE is polled until it counts one correction
  (at most 2,000 cycles), and SCRUB_CE must be 1, SCRUB_UE 0, SAF_CNT of the
  ECC_CE source 1 and ``fault_level_o`` 1. No command reads v0 before, so
  only the scrubber can have found the error; the corrected v0 is read by
  the quiesce part's ADD and stored. The error is planted through the
  register block, so this part runs on a netlist as on the RTL;
- quiesce: seven commands (an ADD and a store of v0, a load, a MUL, two
  stores, FENCE) are queued; six cycles later ``quiesce_req_i`` rises; the
  test waits for ``quiesce_ack_o`` (at most 2,000 cycles) and holds the
  request 24 cycles, in which no ``s_cmd`` beat may be taken, no AR, AW or W
  be valid and the acknowledge stay high; it drops the request, the
  acknowledge must be low two cycles later, and the remaining commands
  complete. The scrubber stays enabled through this part.

Expected responses and the final memory come from the reference model
(``dv/model``) executing the same frames, with the MPU region in its MPU
list; the test checks every response
(status, flags, cause, tag, element index, sequence number, result), the
bytes every store wrote and that the FLUSHED store wrote nothing, that no
response beat is missing or unexpected, and that every payload output is
known whenever its valid is high. The test also checks that the model's
expected responses hold the intended trap (one TRAP of the multiply with
cause FP at element 1, three FLUSHED and an OK after it), that the
restored registers' expected contents are their loaded words, that the
fault-only-first load is OK with VL 2 and that the saturated E4M3 byte is
0x7E, so that a change of the model or of the encodings cannot leave the
sequence without its trap, trim or saturation. A response that differs, a
stored byte that differs, an unknown payload output while its valid is
high, an unknown control output, a register response other than OKAY, a
scrub or quiesce check that fails, or not all responses of a part within
3,000 cycles (time-out) fails the test.

``test_red_sequence`` (the reductions). After a third reset and the
register-file clear, in the same simulation: SETVL (VL 4, SEW 32), loads of
a seed register, a source register and two destinations, a tree (REDUSUM)
and an ordered (REDOSUM) FP32 sum of the source with the seed's element 0
into element 0 of each destination (the rest undisturbed), stores of both
destinations and FENCE; responses and stored bytes against the model, and
every output known as in the command sequence; not all responses within
600 cycles (time-out) fails the test. The reductions have a test
of their own so that the command sequence does not depend on them: on the
RTL model they fail (Last runs), and a reset clears the state they leave.

RTL mode. ``bash syn/run_gls.sh safety --rtl`` runs the same three tests on
the RTL, for use before a netlist exists (the unit-by-unit synthesis of
the safety-monitor configuration took 72 minutes with two jobs, Last
runs). Icarus does not read the RTL's SystemVerilog (it
stops at the package's structure assignment patterns), so the script has
Yosys read ``rtl/ogv_top.f`` with the synthesis front end (``read_slang``,
``CONFIG = 1``), elaborate processes and memories (``proc``, no synthesis,
no optimization beyond removing unused wires; bit-wise multiplexers as
gates), remove the formal cells and write one flat Verilog model, the
project's macro simulation models included, to ``build/gls/safety-rtl/``;
Icarus compiles it (no standard-cell models) and runs ``test_gls.py``
unchanged. A
failed elaboration, an empty model or any failure of the tests fails the
run. This is the RTL as Yosys elaborates it, not the netlist: it checks the
sequence, the bench and the reference model's expectations; the netlist
run (``make gls``) stays the sign-off check.

Last runs. RTL mode (``bash syn/run_gls.sh safety --rtl``, the RTL of the
commit that added the later commands and the reduction test, the 8-core
machine shared with other jobs): 6 min 47 s wall (Yosys elaboration about
30 s, Icarus compile 330 s, simulation 47 s for the three tests).

- ``test_reset_x`` passes: 14 of the 16 control outputs X before the first
  clock edge, 1,101 samples over 64 ``clk`` cycles after both resets, none X
  or Z.
- ``test_cmd_sequence`` passes: 62 responses equal to the model (the TRAP
  with tag 0x111, cause FP, element 1, flags OF and NX; three FLUSHED; the
  fault-only-first load OK with VL 2; the saturating conversion OK with
  flags NX, UF and OF), 284 stored bytes equal to the model; scrub:
  SCRUB_CE 1, SCRUB_UE 0, SAF_CNT of ECC_CE 1 and ``fault_level_o`` 1, 36
  cycles after the apply; quiesce: acknowledged 40 cycles after the
  request, with 59 of the 62 responses sent, held 24 cycles, released, the
  last three commands completed; 269 cycles from the first command to the
  last response of the first part, 728 to the end of the test.
- ``test_red_sequence``: on the RTL of the commit that added it, it
  failed: the reduction unit of the FMA pipe issued valid lane beats whose
  unread operand words (the partial hold named by a read step, the vd port
  of a step that does not accumulate) had never been written, so the
  residue checkers' enables and errors took X and the safety manager's
  state after them. With every operand word of a reduction step defined
  (FMA pipe chapter, Reductions), a later RTL-mode run passes all three
  tests (Icarus compile 290 s, simulation 42 s): ``test_red_sequence``
  10 frames, 10 responses and 32 stored bytes equal to the model in 103
  cycles; ``test_reset_x`` and ``test_cmd_sequence`` as above.
- On the RTL of commit cab4ad1: 3 of 3 pass, the responses, stored bytes
  and X-check samples as above, 258 cycles from the first command to the
  last response of the first part and 716 to the end (Icarus compile
  368 s, simulation 37 s, 7 min 4 s wall).

Netlists of the unit-by-unit synthesis (``bash syn/run_units.sh safety
netlists`` with ``NUM_CORES=1 OGV_SYNTH_JOBS=2``, then ``bash
syn/run_gls.sh safety``; the RTL of commit cab4ad1, the 8-core machine
shared with other jobs, load average up to 21). Synthesis 71 min
33 s wall for the elaboration (65 s) and the 14 jobs, two at a time; cells
per module (each instantiated once): ogv_fma_pipe 108,869, ogv_lsu 86,520,
ogv_issue 58,720, ogv_misc 35,463, ogv_divsqrt 29,345, ogv_commit 16,537,
ogv_cmd 8,150, ogv_vrf 7,258, ogv_regs 4,998, ogv_safety 2,224, ogv_perf
1,778, ogv_wb 1,564, ogv_cg 183, the glue 45 (58 with its 13 unit
instances); 361,654 in all. The longest jobs: ogv_issue 55 min,
ogv_fma_pipe 41 min, ogv_lsu 20 min. Icarus linked the 14 netlist files
(361,618 standard-cell instances) and compiled them in 51 s; the three
tests took 137 s of simulation and all three pass, with the figures of the
RTL-mode run of commit cab4ad1: ``test_reset_x`` 14 of the 16 control outputs X
before the first clock edge, 1,101 samples after both resets, none X or
Z; ``test_cmd_sequence`` 62 responses and 284 stored bytes equal to the
model (the TRAP, the three FLUSHED, the scrubber's correction 36 cycles
after the apply, quiesce acknowledged after 40 cycles);
``test_red_sequence`` 10 responses and 32 stored bytes equal to the
model. No layout was run on these netlists.

Seeds and runs
--------------

``make test`` (the CI mode) runs the top-level suite with ``--quick`` and
every unit bench in its CI mode; ``make test-long`` runs ``--long`` and the
unit benches' full modes. No test is left out of the CI mode: only the seeds
and iteration counts differ (the table in the README's How to run gives
each suite's counts per mode).

Seeds are fixed and named in ``run.py``: ``--quick`` (the default, used in
CI) runs every test once per configuration, seed 11 in the main and 12 in the
safety-monitor configuration; ``--long`` (``make test-long``) runs the random
tests (``RANDOM_TESTS`` in ``run.py``; with the DIV and MISC tests
``test_div_fp``, ``test_misc_cvt_fp``, ``test_misc_cvt_int`` and
``test_random_mix_div_misc``, and ``test_random_mix_lcmp``) on 20 seeds
per configuration, 11, 21,
... 201 (main) and 12, 22, ... 202 (safety-monitor), and raises the random
mixes to 2,000 commands. Each agent draws from a generator of its own, derived
from the seed, the test name and the agent, so a change in one agent does not
change another's stimulus. The simulator starts from random initial state
(``+verilator+rand+reset+2``, ``+verilator+seed+N``).

Random mix with the history buffer, measured with ``python
dv/tests/top/run.py --long --tests test_random_mix`` (2,000 commands per
seed): 20 of 20 seeds pass in each configuration; the mixes took 2,401 traps
in the main configuration (68 to 155 per seed) and 2,181 in the
safety-monitor one (76 to 134 per seed), each followed by a register-file
comparison with the model.

::

   python dv/tests/top/run.py --quick
   python dv/tests/top/run.py --long --config 0
   python dv/tests/top/run.py --tests test_fma_fp32,test_trap_fp --config 1

Before the builds, ``run.py`` runs the model self-test
(``python -m pytest dv/model/test_model.py dv/model/test_fp8.py``, results in
``build/dv/model``); a failing self-test fails the run. ``run.py`` exits
non-zero when the self-test, a build or a test fails, or a test does not
report a result; it prints each test's wall time and the simulation wall time
per configuration.

``run.py`` builds ``ogv_top`` once per configuration (both side by side
when ``--jobs`` allows two builds of two compile jobs each; with ``--jobs``
6 or more each build compiles with up to four jobs, ``--jobs`` / 2) and runs every
test, on every seed, in a simulator process of its own on that build
(folder ``build/dv/cfgN/s<seed>/<test>``, with its own ``results.xml`` and
``sim.log``), ``--jobs`` of them at once (default 2). Under ``make test``
every suite starts at once and shares the job slots of all suites (as many
as the machine's cores): a simulation takes one, a build one for its
Verilator step and one per compile job for its compile step, so the
top-level simulations take the slots that the shorter suites leave free. A
test's simulations wait from the moment its configuration is built in one
queue with those of the other configuration, longest first by the table
``dv/tests/top/durations.tsv`` (each configuration's and test's seconds on
its CI-mode seed, written by ``dv/tests/top/durations.py`` from the
``results.xml`` files of a run; a test without a row counts as the longest
in the table), so that the last simulations to finish are short ones. The
runner's last line is its verdict (``RESULT: PASS``, ``RESULT:
TEST-FAILURES N`` when only test cases failed, ``RESULT: BROKEN N`` when a
build, a simulator or the model self-test failed); ``make test`` accepts the
known-issues list's failures only under ``TEST-FAILURES``.

Reductions
----------

The reductions (programming model, Reductions) are checked at the top level
against the model's reduction code, which computes the tree order and the
ordered order of the specification element by element with softfloatpy for
every FP64, FP32 and FP16 add and the model's exact arithmetic with the
ml-dtypes cross-check for BF16 (the model's usual add), and the misc
pipe's minimumNumber / maximumNumber code for REDMAX and REDMIN. Plan, in
both configurations:

- every function (REDUSUM, REDOSUM, REDMAX, REDMIN) in FP64, FP32, FP16 and
  BF16, and the widening sums from FP16 and BF16 in both orders, at every
  LMUL the legality allows, with VL 0, 1, a partial beat, every number of
  beats touched (1 to 16: each level-1 shape of the tree), VLMAX - 1 and
  VLMAX; every rounding mode, static and dynamic; ``vd`` overlapping
  ``vs1`` and the source group;
- sums that overflow, underflow to subnormals, cancel exactly to +0 or -0
  (RDN), NaN and infinity inputs, signaling NaNs in active and inactive
  positions of a combine, inf - inf;
- traps: an enabled flag raised by any add (element 0 reported, the flags
  of the whole reduction, ``vd`` restored), a machine check on a source
  beat (ECC), a residue injection and the lane-compare diagnostic on a
  reduction;
- a flush in the middle of a reduction (a trap of an older instruction
  reported while the reduction's steps run), a reduction chained behind a
  load of its source group and ahead of a store of its destination, and
  reductions in the random mixes;
- illegal encodings: VSCALAR, WIDEN with REDMAX/REDMIN or with FP32/FP64,
  WIDEN at LMUL 8, FMT not matching SEW, an unaligned source group;
- performance (main configuration, command to response): a tree FP32 sum of
  one register (16 elements) within 60 cycles, of an LMUL-8 group (128
  elements) within 100 cycles, an ordered FP32 sum within ``6 x VL + 20``
  cycles.

The ``test_red_*`` tests, ``test_random_mix_red`` and ``test_perf_red`` of
the table above carry out this plan; what they leave out is under Not yet
covered.

Not yet covered
---------------

- Reductions: no top-level test injects an uncorrectable word into a
  reduction's source, seed or destination beat, a residue error into one
  of its passes, or arms the lane-compare diagnostic on one (the model
  predicts them: MCHECK ECC_UE, RESIDUE, LANE_CMP with element 0); the
  random mix with reductions programs no such injection.

- MISC commands: the ``test_misc_*``, ``test_perf_misc_latency``,
  ``test_misc_rollback`` and ``test_random_mix_div_misc`` tests add the
  MISC unit to the model's build in their ``configure()``; they run against
  the integrated misc and convert pipe, next to the integrated divide unit.
  The other tests and the random mixes take the build's units from
  ``OGV_UNITS``; the mix generator adds DIV and MISC commands when the set
  names them.
- A residue check in the same cycle as a flush is provoked in the divide
  lane bench only (``div_residue``: reported exactly once); the top-level
  test checks an injection armed across a flushed division.
- An MPU fault racing a read error in the random mix (the mix programs no
  MPU region; the race is directed in ``test_gather`` and the LSU bench).
- The lane-compare diagnostic: arming while running, a mismatch on a
  later beat or in the second pass, a diagnosed instruction with a
  trapping element (vector-scalar and widening injections, and diagnosed
  instructions among other traffic, come from ``test_random_mix_lcmp``
  only; its armings wait for the allocation of the FMA command before
  them and for the last diagnostic's check); residue
  checks of the divide lane's rounders apart from the recurrence check (one
  injection flips both); ECC injection on a partial-beat load merge; a watchdog expiry while trapped; simultaneous read and write
  timeouts.
- ``irq_done_o`` and the register block beyond REG_ID and REG_VERSION.
- Reductions under the lane-compare diagnostic, with a residue injection or
  with an uncorrectable ECC error on a source beat (the pipe's paths for
  them are those of every FMA step, plus the source hold's error bit; no
  top-level test arranges them).
