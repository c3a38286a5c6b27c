Converter test plan
===================

The converter core of the misc and convert pipe (``ogv_misc_cvt``) has a
testbench of its own, written from the misc and convert pipe chapter (the
converter core's ports, packing, latency, conversion semantics) and the
programming model, and not from the RTL. It lives in ``dv/tests/misc_cvt``;
its directed case tables are in ``dv/tests/cases/misc_cvt``. It is the
``misc_cvt`` suite of ``dv/run_tests.py``.

Running it
----------

``python dv/tests/misc_cvt/run.py`` (CI mode, ``make test``) or ``...
run.py --full`` (``make test-long``). The runner runs the self-test of the
reference model's DIV and MISC parts, builds the core with Verilator from
``rtl/misc/misc.f`` and its prerequisites inside the wrapper
``ogv_misc_cvt_tb`` (one stimulus and one response word, no logic), with
assertions on and random initial state, runs the five cocotb tests, prints
per conversion pair the conversions checked and the mismatches, and exits
non-zero on any failure, a build or simulation that does not finish, or a
test that does not report.

Pairs: every source and destination type among FP64, FP32, FP16, BF16,
int32, uint32, int64 and uint64 except integer to integer, equal FP types
included (48 pairs), and the FP8 conversions (``f8_i.en`` set): E4M3 and
E5M2 to FP32, FP16 and BF16 and back, the narrowing pairs with SAT 0 and 1
counted apart (18 FP8 pair labels, ``E4M3->FP32``, ``FP16->E5M2/S``, ...). Random conversions per pair: 2,000 in CI mode, 100,000
with ``--full`` (``CVT_RANDOM_PER_PAIR`` in ``run.py``; ``--per-pair N``
overrides it).

How expected values are made
----------------------------

The reference model's ``dv/model/cvt_arith.py``: softfloatpy for every
conversion among FP64, FP32, FP16 and the integer types (``f64_to_f16``,
``f32_to_i64``, ``ui64_to_f32``, ...; RISC-V specialization, saturation with
NV, NX on inexact results) with the mode set and the flags read around each
call; BF16 from an exact computation with one rounding, cross-checked
against softfloatpy through FP32 (BF16 widening, BF16 to integer) and
against ml-dtypes or numpy in round-to-nearest-even (narrowing to BF16 and
FP16, integer to BF16). A conversion between equal FP types returns the
source, a NaN the canonical quiet NaN with NV for a signaling one. FP8
conversions come from the model's FP8 part (``dv/model/fp8.py`` through
``cvt_arith.cvt8``: FP8 decoded from its bit fields, widening exact,
narrowing as one rounding of the exact value in every mode, with or without
saturation); round-to-nearest results are cross-checked against ml-dtypes
(``float8_e4m3fn``, ``float8_e5m2``) on every conversion where its rules
are the specification's (widening of every non-NaN code; narrowing of every
non-NaN source, a NaN result compared as a NaN, except saturated results).

The harness is cycle-exact: an input driven before rising edge k must
appear on ``out_valid_o``, ``res_o`` and ``flags_o`` exactly ``CVT_LAT``
cycles later and at no other time; the result of an inactive slot, of slot 1
when a 64-bit type is on either side, and the bits above an element must be
zero.

Tests
-----

==================== ========================================================
Test                 Features
==================== ========================================================
cvt_directed         the case tables, every rounding mode, one input a
                     cycle: NaN payloads and signs into every destination
                     (canonical NaN, NV for a signaling NaN; integer
                     saturation), signed zeros and infinities; subnormal
                     sources; the integer boundaries 2^31 - 1, -2^31,
                     2^32 - 1, 2^63 - 1, -2^63, 2^64 - 1 and the FP values
                     just inside and outside them; narrowing FP64 and FP32 to
                     FP16, BF16 and FP32 at overflow and in the subnormal
                     range; each element in slot 0, in slot 1 and alone
cvt_random           biased random sources per pair (specials, subnormals,
                     values near the destination's thresholds or the integer
                     boundaries, integers of every bit length), every pair
                     and mode mixed in consecutive cycles, random active
                     slots and ignored bits, bubbles in 3% of cycles
cvt_pipeline         a valid input every cycle for 2,000 cycles, then gap
                     patterns: every output exactly ``CVT_LAT`` cycles after
                     its input; reset in flight drops the inputs in the
                     pipeline
cvt_residue          the residue checks (misc and convert pipe chapter,
                     Residue checking): the case tables and the random
                     volume again with ``res_err_o`` and ``chk_err_o``
                     watched every cycle (zero without an injection, the
                     conversions per checker counted); per checker
                     (rounder, normalizer, FP to integer) and slot, 12
                     injections through ``inj_i`` with unchecked
                     conversions and bubbles before the first checked one:
                     one ``res_err_o`` pulse of the slot with its output and
                     one ``chk_err_o`` pulse of the checker a cycle later,
                     nothing else; a second request replaces one not taken;
                     reset clears it; slot 1 stays armed over 64-bit pairs
cvt_fp8              FP8 conversions with the residue checks watched:
                     every FP8 code of both formats widened to FP32, FP16
                     and BF16 in every mode, in slot 0 and slot 1 and alone
                     in either; narrowing from FP32, FP16 and BF16 to both
                     formats in every mode with SAT 0 and 1 on the boundary
                     values of ``dv/env/ogv_cvt8_values.py`` (every FP8
                     value and its source-format neighbours, halfway
                     points, the largest finite values and just above them,
                     the subnormal range and below the smallest subnormal,
                     NaN payloads, signaling NaNs, infinities, zeros), each
                     value in both slots; random FP8 conversions
                     (``CVT_RANDOM_PER_PAIR`` per pair label, random modes,
                     slots and bits above the elements) mixed in consecutive
                     cycles with random conversions of the other pairs,
                     whose ``f8_i`` has ``en`` clear and random ``fmt`` and
                     ``sat``; a rounder-checker injection per slot, format
                     and direction, taken by the next FP8 conversion of
                     that slot
==================== ========================================================

Not covered
-----------

- The misc pipe ``ogv_misc`` (short operations, sequencing, spread and
  gather network, tails, completion) is tested at the top level only
  (``test_misc_*`` in the top level test plan).
- The FP8 passes of ``ogv_misc`` (two passes per beat for FP8 with 16-bit
  types, byte-granular tail merge, FP8 element positions in the spread and
  gather network) are tested at the top level only (``test_cvt_fp8*``).
- The bench drives ``f8_i`` only with the legal FP8 pairs (an FP8 side on a
  64-bit or integer type, or SAT on a widening conversion, never reaches the
  core; its result is not specified).
