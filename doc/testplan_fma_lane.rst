FMA lane test plan
==================

The FMA lane (``ogv_fma_lane``) has a testbench of its own, written from the
lane specification (its port list, element layout, latency and arithmetic
rules) and not from the RTL. It lives in ``dv/tests/fma_lane``; its directed
case tables are in ``dv/tests/cases/fma_lane``.

Running it
----------

``python dv/tests/fma_lane/run.py`` (CI mode) or ``... run.py --quick``.
The runner

1. cross-checks the two independent references (below) on biased random
   triples: 4,000 per format in CI mode, 500 in quick mode;
2. builds the lane with Verilator from ``rtl/fma/lane.f``, the shared
   package and the common cells that ``lane.f`` names as prerequisites
   (``rtl/common/common.f``), inside the simulation wrapper
   ``ogv_fma_lane_tb`` (it packs the lane's inputs and outputs into one word
   each, adds the residue error outputs to the response word; no logic), with ``--assert``, ``--x-assign unique`` and
   ``--x-initial unique``, at most two compile jobs;
3. runs the four cocotb tests with random initial state
   (``+verilator+rand+reset+2``, seed 1);
4. prints, per format, the element triples checked, the result mismatches
   and the early-output mismatches, the protocol errors and the residue
   checker errors (every checker of both paths on every cycle, through
   ``chk_err_o``, and ``res_err_o`` with each result; the wrapper ties the
   injection input off), and exits non-zero on any failure, a build or
   simulation that does not finish, or a test that does not report (a
   summary without the residue count counts as a residue error).

Formats are counted as FP64, FP32, FP16, BF16, W_FP16 and W_BF16 (widening
FP16 and BF16 sources to FP32 results). A "vector" is one element triple
(a, b, c): one per FP64 lane word, two per word for the other formats.

In the widening forms a and b are 16-bit elements at bits [15:0] and
[47:32], and the addend c is an FP32 element per 32-bit half, ``c[31:0]``
for the low element and ``c[63:32]`` for the high one, at the positions of
the FP32 result. The result is one fused FP32 operation: a and b converted
exactly to FP32, one rounding, the flags of that one operation.

How expected values are made
----------------------------

- FP64, FP32 and FP16: Berkeley SoftFloat through softfloatpy
  (``f64_mul_add``, ``f32_mul_add``, ``f16_mul_add``, and ``f64_mul`` etc.
  when the addend is absent), with the rounding mode set and the exception
  flags cleared and read around every call. Negation is applied to the
  operands' sign bits first (it is exact).
- Widening FP16: ``f16_to_f32`` of a and b (exact), then ``f32_mul_add``
  with the FP32 addend c; the flags are the union. ``f16_to_f32`` raises
  invalid for a signaling NaN and returns a quiet NaN, so a signaling NaN
  among a and b raises invalid once, as the one fused operation does.
  Widening BF16: the FP32 value of a BF16 operand is its bits shifted left by
  16 (exact, a signaling NaN stays signaling and ``f32_mul_add`` raises
  invalid for it), then ``f32_mul_add`` with c.
- Widening, round to nearest even, finite operands and a nonzero sum: the
  exact value of a * b + c is also formed from the sources as converted by
  ml-dtypes (``bfloat16``, for W_BF16) or numpy (``float16``, for W_FP16)
  and rounded once to ``float32`` (round-to-odd to float64, then the numpy
  cast); SoftFloat's result must agree on every call or the test fails.
- BF16: an exact-arithmetic model (``exact_fma.py``) forms the product and
  sum as Python ``fractions.Fraction`` values and rounds once, in all five
  rounding modes, with the lane's rules: tininess after rounding, underflow
  when tiny and inexact, the canonical quiet NaN, invalid for signaling NaN
  operands, infinity times zero (also with a quiet-NaN addend) and opposite
  infinities. For round-to-nearest-even the result is taken from ml-dtypes:
  the exact value is rounded to float64 with round-to-odd (sticky in the
  last bit), then cast to ``bfloat16``, which is one correct rounding; the
  exact model must agree on every call or the test fails.
- The same exact model is compared with SoftFloat for FP64, FP32, FP16 and
  both widening forms (FP32 addend) in the runner's cross-check, so a fault in either reference
  stops the run before simulation. The cross-check was shown to catch a
  changed tininess rule.
- The multiply-only operation (``no_add``) ignores the addend: the tables
  put a signaling NaN on that input and expect no invalid flag.

Checks on every lane input
--------------------------

- Every element's result bits and its five flags (``flags_o[0]`` for FP64
  or the low element, ``flags_o[1]`` for the high element).
- Result bits outside the elements are zero (FP16/BF16: bits [31:16] and
  [63:48]); for FP64, ``flags_o[1]`` is zero (there is no second element).
- Latency, exactly: the scoreboard is keyed by the cycle in which an output
  is due. ``out_valid_o`` six cycles after the input, for every format;
  ``early_valid_o`` five cycles after it for FP32, FP16, BF16 and the
  widening forms, with ``early_res_o`` equal to the expected result; no
  ``early_valid_o`` for FP64. A result one cycle early or late counts as a
  missing and a spurious output.
- No output without an input: every ``out_valid_o`` or ``early_valid_o``
  with nothing due is an error. While idle the data inputs carry changing
  junk with ``in_valid_i`` low.

FDOT4 (four-way FP8 dot product)
--------------------------------

The FDOT4 mode of the lane (``dot_i``, FMA lane chapter, Four-way FP8 dot
product) is driven by the same bench. Stimulus: a lane input is ``a_i``,
``b_i`` (eight FP8 bytes each, byte ``4h + k`` is element ``k`` of half
``h``), ``c_i`` (two FP32 addends) and ``dot_i = {en, fmt_a, fmt_b}`` with
``op_i.fmt`` FMT_FP32 and the sign and ``no_add`` bits zero; the format
pair is counted as ``D_E4E4``, ``D_E4E5``, ``D_E5E4`` and ``D_E5E5`` (a
format, b format). The bench packs ``dot_i`` beside ``op_i`` in its
stimulus word (``lane_ref.pack_dot``) and checks each half's FP32 result and
flags and the latencies as for FP32.

Expected values come from ``fdot4_ref(a_bytes, b_bytes, c_bits, fmt_a,
fmt_b, rm)`` imported from ``dv/model/fp8.py`` (four FP8 bytes each, the
FP32 addend bits; returns the FP32 result bits and the flags). That model
is written from the programming model's FDOT4 definition by an engineer
other than the lane's designer: FP8 decode from ml-dtypes
(``float8_e4m3fn``, ``float8_e5m2``), the sum of the four products and the
addend as an exact ``Fraction``, one rounding to FP32 in the mode, the
special-case table. Until it exists the FDOT4 tests fail (a missing model
is a failing check, never a skip).

Stimulus classes (``dv/tests/fma_lane/dot_gen.py``):

- every E4M3 and E5M2 operand byte against a set of partner bytes (zeros of
  both signs, subnormals, the largest values, NaNs, infinities), so every
  operand pair of each format pair occurs (256 x 256 per format pair in
  ``--full``, a stride of that grid in CI mode);
- subnormal, NaN, infinity and zero products in one of the four positions
  with normal products in the others, and ``inf x 0``, ``inf - inf`` among
  products and against an infinite addend;
- massive cancellation: products that cancel exactly or to a few low bits,
  and an addend that cancels the largest product, leaving the smallest
  (2^-34) or a tiny clamped addend (the ``S = 0`` pass-through); in the high
  half (the narrow path) the same tiny addends lie partly or wholly below
  the field and reach the aligner's sticky bit (whether both directions of
  the sticky bit against the sum's sign are drawn is not measured);
- results near FP32 overflow (addend at the largest finite value, products
  pushing over it in every mode) and underflow (subnormal addends with zero
  or cancelling products);
- random bytes and addends with a random exponent near the products'
  range, in all five rounding modes: at least 100,000 FDOT4 per format pair
  in the long run (``--full``), 2,000 per pair in CI mode.

Residue checks: every checker is on during the FDOT4 tests and any checker
error fails them, as for the other formats.


Tests
-----

``lane_directed``
   Every line of the case tables, back to back, one input per cycle. A line
   gives format, rounding mode (or all five), operation kind (or all four
   fused sign variants) and operands; a single 32/16-bit element is run in
   the low element with a fixed exact companion triple in the high element
   and again the other way round. Tables (10,920 lane inputs in all):

   - ``fp32_half_pairs``: one element NaN (quiet, signaling) or subnormal,
     or with invalid, overflow or underflow, the other normal, both orders;
     also FP16, BF16 and the widening forms.
   - ``cancellation``: exact (x*y - x*y, every mode: the zero sign) and near
     cancellation, products with all-ones low halves, cancellation into the
     subnormal range.
   - ``far_addend``: addend far below and far above the product (gap wider
     than the significand), with and without sticky bits from the product,
     ties at half a unit in the last place, gaps just inside and outside the
     significand width, subtraction across the gap.
   - ``subnormal_boundary``: exact largest subnormal and smallest normal
     plus one ulp, products half a quantum below the smallest normal
     (rounding up into the normal range, underflow still raised), products
     tiny before rounding but not after it (the tininess rule decides
     underflow per mode), underflow to zero and to the smallest subnormal,
     subnormal times large.
   - ``overflow``: twice the largest value and products far beyond the range
     in every mode and both signs, the largest value plus half an ulp (tie),
     just below and above it, a large product brought back into range by the
     addend, an infinite addend with an overflowing product (no overflow
     flag).
   - ``zero_signs``: x - x, zero products plus zeros of all sign
     combinations, zero products with ``no_add``, underflow to zero with
     both signs, in every rounding mode.
   - ``inf_nan``: infinity times zero with number, infinity, quiet and
     signaling NaN addends; opposite infinities; quiet and signaling NaNs in
     every operand position; signaling NaN only on the ignored addend.
   - ``extremes``: largest and smallest normal and subnormal operands.
   - ``widening_addend``: widening forms with FP32 addends that no 16-bit
     addend can carry: significand bits below bit 16 that decide the
     rounding, exact and one-ulp cancellation against full-width products,
     FP32 subnormal addends (exact, sticky-only, cancellation into the FP32
     subnormal range, underflow), far-out addends both ways, the FP32
     largest finite value and overflow, FP32 infinities and quiet and
     signaling NaNs (also signaling NaNs whose upper 16 bits read as an
     infinity), signaling NaN sources (invalid once), multiply-only with a
     signaling NaN on the ignored FP32 addend, and different addends per
     element in both positions.
   - ``multiplier_course_vectors``: the multiplication vectors of the
     "Floating Point Multiplier" course project (Hardware and Software
     Codesign final project, ECE 587), section 3.8, table 3.8, typed in, and
     the same operands in all modes and as fused operations. Expected values
     come from SoftFloat; the table's comments say where the document's
     figures were read with judgement and where its printed results differ
     (its trap-enabled overflow row; one row printed as inexact although
     exact).

``lane_random``
   100,000 element triples per format in CI mode (3,000 with ``--quick``),
   all six formats, all rounding modes, all four sign variants and 10 %
   multiply-only, mixed in consecutive cycles, with 3 % bubbles. Operands
   are biased (``operand_gen.py``): uniform bits, normals, special values
   (signed zeros, infinities, quiet and signaling NaNs with random payloads,
   largest value, smallest normal, smallest and largest subnormal),
   subnormals, products near the smallest normal and near overflow, addends
   aligned within three binades of the product (cancellation), at any gap
   up to twice the significand width plus eight, far from it (gap from the
   significand width plus two to three times it), both directions, the
   negated rounded product with or without one ulp offset, and zero
   results; significands favour all-ones, all-zeros, single-bit and
   run patterns. The widening streams draw 16-bit a and b and an FP32
   addend (``WideningGen``): FP32 special addends (zeros, infinities, quiet
   and signaling NaNs, largest finite value, smallest normal, subnormals)
   with any sources, FP32 subnormal addends, addends within three binades of
   the exact product, at any gap up to 53 binades and from 25 to 76
   binades away (the FP32 significand width), the product rounded to FP32
   and negated (exact cancellation) or moved by one or more ulps or in its
   low significand bits, FP32 results near the smallest normal and near
   overflow, and zero results. A worker process generates the stream in chunks while the
   simulation runs; the stream does not depend on that.

``lane_reset_under_traffic``
   48 rounds: the pipeline is filled to one to eight inputs, reset is held
   for one to three cycles with ``in_valid_i`` high on fresh inputs, then
   traffic resumes at once. No result of an input before or during reset
   may appear; results after it must again be exact in value and latency.

``lane_unused_input_bits``
   2,000 inputs of FP16, BF16 and both widening forms with random bits in
   operand bits [31:16] and [63:48] (widening: of a and b; the FP32 addend
   uses all of c); the results must equal those of the elements alone. This reads the specification's "one element per 32-bit
   half in bits [15:0] and [47:32]" as: the other input bits are ignored.
   It is a separate test so that a lane that requires them to be zero fails
   here alone.

Seeds
-----

Named seeds in ``lane_config.py``: ``mix`` (format, mode, sign variant and
bubble choices), one per format (``FP64``, ``FP32``, ``FP16``, ``BF16``,
``W_FP16``, ``W_BF16``), ``reset`` and ``input_bits``. Each random chunk
seeds its generators from the named seed and the chunk number. The
reference cross-check uses seed 20261218. The Verilator seed is 1.

Results
-------

The runner prints the counts of its last run; this plan states only what is
run. The measured run time, on two cores, is given in the README's measured
results.

Not tested here
---------------

- The FMA pipe around the lane (operand stage, forwarding, writeback, the
  command-function mapping onto ``fma_op_t``); the pipe and top-level tests
  cover them.
- Residue checking and error injection in the lane, if the lane carries
  them: the specification of the lane given to this testbench has no such
  ports.
- Rounding-mode values 5 to 7 (the pipe resolves the dynamic mode before the
  lane) and ``widen`` with FP64 or FP32 sources (not a legal operation).
- Divide-by-zero is never expected (an FMA cannot raise it); the flag is
  still compared and must stay clear.
- Coverage is not collected by this testbench; the random stream's scenario
  mix is the only measure of what it reaches.
- Exhaustive FP16 or BF16 sweeps; the random stream samples them.
