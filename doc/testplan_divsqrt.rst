Divide lane test plan
=====================

The divide and square-root lane core (``ogv_div_lane``) has a testbench of
its own, written from the divide and square root chapter (the lane core's
ports, packing, function, special-case tables, handshake, latency table,
abort and residue check) and not from the RTL. It lives in
``dv/tests/divsqrt``; its directed case tables are in
``dv/tests/cases/divsqrt``. It is the ``divsqrt`` suite of
``dv/run_tests.py``.

Running it
----------

``python dv/tests/divsqrt/run.py`` (CI mode, ``make test``) or ``... run.py
--full`` (``make test-long``). The runner

1. runs the self-test of the reference model's DIV and MISC parts
   (``python -m pytest dv/model/test_div_misc.py``, JUnit results in
   ``build/divsqrt/model``);
2. builds the lane with Verilator from ``rtl/divsqrt/divsqrt.f`` and its
   prerequisites (the package, the common cells, the floating-point helpers
   of ``rtl/fma/lane.f``) inside the wrapper ``ogv_div_lane_tb`` (flat ports,
   no logic), with ``--assert``, ``--x-assign unique`` and ``--x-initial
   unique``, at most two compile jobs; the lane has no configuration
   parameter, so there is one build;
3. runs the thirteen cocotb tests with random initial state;
4. prints, per format and operation, the elements checked, the mismatches
   and the latency (minimum, maximum, mean), and exits non-zero on any
   failure, a build or simulation that does not finish, or a test that does
   not report.

Random elements per format and operation (FP64, FP32, FP16, BF16 times
division and square root): 3,000 in CI mode, 100,000 with ``--full``
(``DIV_RANDOM_ELEMS`` in ``run.py``; ``--elems N`` overrides it).

How expected values are made
----------------------------

The reference model's ``dv/model/divsqrt_arith.py``: FP64, FP32 and FP16
results and flags from softfloatpy (``f64_div``, ``f32_sqrt``, ...; Berkeley
SoftFloat, RISC-V specialization, tininess after rounding) with the rounding
mode set and the flags cleared and read around every call; BF16 from an
exact computation (fractions, one rounding), cross-checked in
round-to-nearest-even against ml-dtypes' rounding of the float64 quotient or
root (a first rounding to 53 bits never changes an 8-bit round-to-nearest
result of a division or square root). Nothing comes from the RTL.

The six overlap tests run on ``div_overlap_harness.py``: every cycle it
checks ``in_ready_o`` (with an operation presented), ``out_valid_o`` and
``iter_o`` against ``div_stage_model.py``, a cycle model of the lane's five
stages written from the chapter (Handshake, latency and abort; Pipeline;
Residue check), and every ``res_err_o`` pulse against the check the model
says consumes the injection. Operations carry a tag (``tag_i``, their
sequence number modulo 16; the wrapper's ``TAG_W`` is 4) that must come
back on ``tag_o`` with the result and on ``res_err_tag_o`` with a check.
An injection in a check cycle is consumed by that check (the chapter's
rule, also in the cycle after a flush that found an operation in the round
stage), so injections are made in any cycle.

The harness drives inputs after the falling edge and reads outputs in the
read-only phase; an operation is accepted on ``in_valid_i && in_ready_o``,
a result leaves on ``out_valid_o && out_ready_i``. A valid with nothing
outstanding, a held result that changes before it is taken, a result or
flag difference (the unused upper 16 bits of a 16-bit half and the flags of
an inactive half included), a ``res_err_o`` pulse without an injection, or
no handshake for 2,000 cycles is an error.

Tests
-----

==================== ========================================================
Test                 Features
==================== ========================================================
div_directed         the case tables, every rounding mode, random
                     back-pressure: every special operand pair (zeros,
                     infinities, quiet and signaling NaNs of both signs and
                     with payloads, subnormals, normals, the largest finite
                     value) as dividend and divisor and under the root; exact
                     quotients and roots (no NX); quotients on the subnormal
                     boundary (ties with zero, tininess after rounding);
                     overflow by mode and sign, x / subnormal overflowing;
                     roots of subnormals; paired halves where one element
                     exits early and the other iterates; every single
                     element in half 0, in half 1 and with half 1 inactive
div_random           biased random operands (any pattern, specials,
                     subnormals, exponent extremes, exact quotients and
                     roots, quotients near overflow and underflow), every
                     format, operation and mode mixed, random active halves,
                     random ignored bits, ``out_ready_i`` high 80% of cycles
div_backpressure     ``out_ready_i`` high in 15% of cycles with long low
                     stretches: held results stable, no overtaking
div_flush            ``flush_i`` 1 to 70 cycles after acceptance (in the
                     recurrence or holding the result), sometimes with a new
                     operation presented in the flush cycle: no
                     ``out_valid_o`` in the flush cycle or for a dropped
                     operation, the next operation correct
div_latency          latency per format and operation against the chapter's
                     table (L = iterations + 4; 4 when every active element
                     is special or no half is active; a pair with one
                     special half takes the iterating latency)
div_residue          an injection on each half before an iterating
                     operation gives exactly one ``res_err_o`` pulse on that
                     half in the cycle ``out_valid_o`` rises, the result
                     unchanged; an injection armed before a flush survives
                     it; a check in the cycle of a flush (flush in the round
                     cycle L - 1, or in cycle L) is reported exactly once,
                     in cycle L, and consumes the injection; a flush in the
                     remain stage (cycle L - 2) gives no pulse and leaves
                     the injection armed for the next operation
div_reset            ``rst_ni`` low for 1 to 3 cycles with an operation in
                     its recurrence, round stage or held result, sometimes
                     with injections armed: idle after reset, no
                     ``out_valid_o`` or ``res_err_o`` for what was dropped,
                     the next operations correct
div_overlap          the five-stage pipeline: per format and operation 12
                     iterating operations back to back, each accepted when
                     its predecessor has two digits left (acceptances N
                     cycles apart), each at latency L, ``iter_o`` high in
                     12 N consecutive cycles; then 1,500 random operations
                     of every kind back to back, ``out_ready_i`` high 70%
div_early_exit       special operations between iterating ones: a special
                     waits until the recurrence is empty (``iter_o`` low
                     the cycle after its acceptance) and never overtakes,
                     specials back to back one per cycle, L = 4 for each,
                     a pair with one special half at the iterating latency,
                     an operation with no active half
div_dependent        chains of 24 links per format and operation, each
                     dividend or radicand the previous result, presented
                     the cycle after it is taken: accepted at once, single
                     operation latency; links turning special (division by
                     zero in the chains) exit early
div_overlap_flush    240 flushes placed by the stage model's occupancy, in
                     turn with an operation in preparation (A), iteration
                     (I), remain (T), round (R), its first output cycle and
                     a result held by back-pressure, at least two
                     operations in the lane, an operation presented in the
                     flush cycle: everything dropped, the lane empty next
                     cycle, the following operations correct
div_overlap_residue  420 injections (half 0, 1 or both) placed by
                     occupancy: an operation in preparation, iteration,
                     remain, round, its check cycle, a held (already
                     checked) result, an empty lane; with flushes in every
                     phase in half the streams, injections in flush cycles
                     and in every check cycle after a flush that found an
                     operation in the round stage: each ``res_err_o`` pulse
                     exactly where the stage model puts the consuming check
                     (half, cycle, ``res_err_tag_o``), none elsewhere,
                     nothing armed at the end
div_overlap_bp       result back-pressure: ``out_ready_i`` low up to 60
                     cycles with short high runs, then 25% random: the
                     pipeline fills (five operations inside at least 20
                     cycles), ``in_ready_o`` drops, the recurrence holds
                     its last digit, no loss or reordering
==================== ========================================================

Measured with ``python dv/tests/divsqrt/run.py``: every format and
operation at the chapter's latencies (FP64 32 / 29, FP32 18 / 14, FP16
11 / 8, BF16 10 / 6 cycles for division / square root; 4 for special
operands), no mismatch. The counts of the last runs are in the README's
measured results.

The overlap tests on the five-stage lane (RTL of commit 48dfa4d, ``python
dv/tests/divsqrt/run.py``, CI mode): all thirteen tests pass, 53,641
elements with no mismatch, and the lane equals the stage model in every
cycle of every overlap test (no difference in ``in_ready_o``,
``out_valid_o`` or ``iter_o``). Back to back, every format and operation is
accepted every N cycles (FP64 28 / 25, FP32 14 / 10, FP16 7 / 4, BF16 6 / 2
for division / square root) at latency L, with ``iter_o`` high in every
cycle of the run (100%). Flushes met A 74, I 210, T 80, R 73, O1 48 and Oh
62 times (240 flushes; a flush counts for every occupied stage);
injections met A 97, I 266, T 119, R 130, O1 78, Oh 128, the empty lane 77
times and the check cycle after a flush 20 times (420 injections, 390
pulses, each where the model put it); the lane held five operations in
1,648 cycles of ``div_overlap_bp``.

Overlapped schedule: design features
------------------------------------

The overlapped unit's features (divide and square root chapter, Lane core:
Pipeline; Divide unit: Overlapped schedule, Flush, Faults and injection),
with the design element that carries each and the assertions of the bound
checker ``ogv_divsqrt_chk`` that watch it in every top-level test. The
tests that exercise them are listed in the test rows.

=========================== ================================ ==================================
feature                     design element                   bound assertions
=========================== ================================ ==================================
lane pipeline, five stages  ``ogv_div_lane``: A, I, T, R, O  (lane bench only; the unit's
                            valid bits, in-order advance     ``a_out_held``, ``a_take_parity``)
back-to-back recurrence     ``in_ready_o`` with two digits   ``a_pass_held``, ``a_pass_once``
                            left; ``iter_o`` / ``ln_iter``   ``a_iter_ctx``
early exit between          special operation waits for an   ``a_take_parity`` (order)
iterating beats             empty recurrence stage
operand read of beat j + 1  front, request register, operand ``a_rd_hold``, ``a_rd_bounded``,
while beat j iterates       buffer                           ``a_src_into_empty``,
                                                             ``a_evt_granted``
write of beat j while       write buffer, B_WCHK to B_WR     ``a_wr_hold``, ``a_wr_bounded``,
beat j + 1 iterates                                          ``a_old_in_row``
write-port back-pressure    lane output hold, stage fill,    ``a_out_held``, ``a_pass_held``
                            recurrence hold
two instructions in flight  context FIFO, parity tags        ``a_cx_push``, ``a_cx_pop``,
                                                             ``a_cx_inflight``, ``a_cpl_ctx``
flush in every phase        every buffer and stage cleared   ``a_wr_no_gnt_flush``,
                            in one cycle                     ``a_wr_drop_after_flush``
residue mismatch of the     ``res_err_tag_o``, ``res_mc_q``  ``a_err_before_cpl``
right instruction           per parity
completion order            back sequencer, one report per   ``a_cpl_once``, ``a_cpl_ctx``
                            instruction
=========================== ================================ ==================================

Not covered
-----------

- The divide unit ``ogv_divsqrt`` (sequencing, VRF reads, writeback,
  completion; the overlapped schedule's front, operand buffer, context FIFO,
  write buffer and back end) is tested at the top level only (``test_div_*``
  and ``test_perf_div_stream`` in the top level test plan), where the phase
  of each beat at a flush or an injection is not observed, only swept.
- A wrong quotient digit that keeps the residue relation is not a residue
  mismatch (the chapter's limit); the bench checks the results instead.
