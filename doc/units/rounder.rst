Single-rounding rounder
=======================

``ogv_fp_round`` (``rtl/fpu_common/``) is the one rounder of the unit: the
FMA lanes, the misc and convert pipe's converters and the divide unit use
it. It rounds an unrounded value once to a format
chosen at run time, denormalizing before rounding, and packs the result with
its flags. Its construction follows "Formal Verification of the VAMP Floating
Point Unit", section 3.2 (eta-computation, sticky collapse, significand
rounding, post-normalization, exponent rounding) and "SIMD Multi Format
Floating-Point Unit on the IBM z15", section II.F (leading-zero correction
combined with rounding). The rounding is purely combinational; the parameter
``REG_CHK`` chooses where its residue check is compared (below).

Files (all in ``rtl/fpu_common/``, listed in ``rtl/fma/lane.f``):
``ogv_fp_round_core`` is the rounding datapath and gives the residue check's
operands; ``ogv_fp_round_rchk`` generates their residues and compares them;
``ogv_fp_round`` is the module every caller instantiates: the core, the
residue of the input significand and the comparison, with the check's
operand registers between them when ``REG_CHK = 1``. ``res_o`` and
``flags_o`` are the same function with the same paths for both values of
``REG_CHK``.

Parameters and ports
--------------------

``ogv_fp_round #(PREC = 53, DENORM = 1, REG_CHK = 0, FP8 = 0)``; ``SW = PREC +
2`` is the significand input width. ``FP8 = 1`` adds the FP8 results (below);
with ``FP8 = 0`` the ``f8_i`` input is unused and the rounder's logic is that
of the formats of ``fmt_i`` alone. PREC is the widest precision the instance supports:
53 handles FP64, FP32, FP16 and BF16; 24 handles FP32, FP16 and BF16 (FP64
packs a zero fraction and must not be selected). ``DENORM = 0`` is for a
caller that denormalizes itself (``exp_i`` is then never below emin): the
right shift of step 1 then only applies the one-place correction.
``REG_CHK = 0`` compares the residue check in the rounding cycle;
``REG_CHK = 1`` registers its operands and compares one cycle later
(Registered check, below).

================ ===== ==========================================================
port             dir   meaning
================ ===== ==========================================================
clk              in    clock of the check operand registers (``REG_CHK = 1``);
                       unused with ``REG_CHK = 0``
chk_en_i         in    load the check operand registers (``REG_CHK = 1``: the
                       caller's round-stage valid bit); unused with
                       ``REG_CHK = 0``
fmt_i            in    ``ogv_pkg::fp_fmt_e``: result format (the descriptor:
                       precision, bias, emin and emax come from
                       ``ogv_fpu_pkg::fmt_prec/fmt_bias/fmt_emin/fmt_emax``)
f8_i             in    ``ogv_fpu_pkg::fp8_rnd_t`` {en, fmt, sat} (``FP8 = 1``):
                       with ``en`` the result is FP8 of format ``fmt`` instead
                       of ``fmt_i``; ``sat`` saturates; default zero (no FP8
                       result), so the callers without FP8 leave it open
rm_i             in    ``ogv_pkg::rm_e``: RNE, RTZ, RDN, RUP or RMM
sign_i           in    sign of the value (also the sign of an exact zero)
exp_i            in    ``ogv_fpu_pkg::exp_t`` (14-bit two's complement):
                       unbiased exponent of ``sig_i[SW-1]``
sig_i            in    [SW] unrounded significand, fixed point:
                       value = sig_i * 2^(exp_i - SW + 1)
sticky_i         in    OR of every bit of the exact value below ``sig_i[0]``
spec_i           in    ``ogv_fpu_pkg::spec_e``: SPEC_NONE rounds the value;
                       SPEC_ZERO, SPEC_INF, SPEC_QNAN override the result
spec_sign_i      in    sign of an overriding zero or infinity
spec_flags_i     in    ``flags_t`` reported with an override (e.g. NV)
res_o            out   [64] packed result in the low bits of the format,
                       zeros above (FP32 in [31:0], FP16/BF16 in [15:0])
flags_o          out   ``flags_t``: NX, UF, OF (DZ and NV only through
                       spec_flags_i)
res_inj_i        in    flip bit 0 of the output-side residue in the comparison
                       cycle (injection: the check then mismatches)
res_err_o        out   residue mismatch (combinational: of this rounding with
                       ``REG_CHK = 0``, of the rounding captured in the
                       previous cycle with ``REG_CHK = 1``; the caller gates it
                       with the valid bit of that cycle and registers it)
================ ===== ==========================================================

Input contract
--------------

- The leading one of ``sig_i`` is at ``sig_i[SW-1]``, or one place lower
  (``sig_i[SW-2]``: a leading-zero anticipator fell one short), or anywhere
  when the value is below 2^emin of the format (the caller stops normalizing
  at emin or does not normalize a tiny value at all).
- ``exp_i`` may lie below emin by any amount (the rounder denormalizes) and
  above emax (overflow).
- A narrower result format rounds at a lower position of the same ``sig_i``:
  the kept bits are always the top ``fmt_prec(fmt_i)`` bits of the aligned
  significand, followed by the guard and round bits; everything below
  collapses into the sticky bit. A caller left-aligns its significand; bits
  beyond SW go into ``sticky_i``.
- An exact zero is ``sig_i = 0`` with ``sticky_i = 0``; the result is a zero
  of sign ``sign_i`` without flags (the caller chooses the sign, e.g. +0 for
  x - x except in RDN).

The leading-zero correction indication is the top bit of ``sig_i`` itself: a
zero there moves the rounding position one place down instead of a second
normalization shift.

Algorithm
---------

1. Correction and denormalization (one right shift): corr = !sig_i[SW-1];
   e_c = exp_i - corr; d = max(0, emin - e_c). The significand extended by
   one bit below is shifted right once by (1 - corr) + d, limited to SW + 1
   (every bit out); the bits shifted out collapse into a sticky bit. The
   aligned significand's top bit then weighs 2^max(e_c, emin). Rounding after
   this denormalization is the single rounding; the double-rounding pitfall of
   rounding first at full precision and then denormalizing ("Formal
   Verification of the VAMP Floating Point Unit", section 5.2) cannot occur.
2. Sticky collapse and rounding decision: for the format's LSB position the
   guard bit, the round bit and the sticky (bits below, shift sticky,
   ``sticky_i``) give the increment: RNE guard & (round | sticky | lsb);
   RMM guard; RUP (+) and RDN (-) guard | round | sticky; RTZ never.
3. Significand rounding: the bits below the LSB are filled with ones and one
   Kogge-Stone incrementer (``ogv_fp_add_pp``) adds 1 at bit 0, which carries
   into the LSB; the unincremented value is the truncation.
4. Post-normalization: a carry out of the top gives significand 1.0 and
   exponent + 1; a denormalized value that rounds up into the top bit becomes
   the smallest normal.
5. Exponent rounding: overflow when the result exponent exceeds emax: infinity
   in RNE and RMM, toward the sign's infinity in RUP/RDN, otherwise the
   largest finite number; OF and NX.
6. Flags: NX when guard, round or sticky is set (or overflow). Tininess after
   rounding: the aligned value is below 2^emin and is not brought to 2^emin by
   a rounding at full precision with unbounded exponent (that rounding would
   keep one more bit: it reaches 2^emin only when the denormalized result
   rounded up into the normal range, the guard bit is set and the rounding
   decision with LSB 1, guard = round bit, sticky = sticky is up). UF = tiny
   and inexact. This is the rule of Berkeley SoftFloat's RISC-V
   specialization.
7. Packing per format; ``spec_i`` overrides with a signed zero, a signed
   infinity or the positive canonical quiet NaN (``QNAN_*`` of ``ogv_pkg``)
   and reports ``spec_flags_i``.

FP8 results (``FP8 = 1``)
-------------------------

With ``f8_i.en`` the rounder rounds to the OCP OFP8 format ``f8_i.fmt``: the
descriptor is ``ogv_fpu_pkg::fp8_prec/fp8_bias/fp8_emin/fp8_emax`` (E4M3:
precision 4, bias 7, emin -6, emax 8; E5M2: precision 3, bias 15, emin -14,
emax 15), so steps 1 to 6 above are unchanged: the same denormalizing shift
below the FP8 emin, one rounding at the FP8 LSB, tininess after rounding and
the flags. Differences, all in packing and overflow:

- E4M3 has no infinity and uses ``S.1111.111`` for its NaN, so its largest
  finite value is ``1.110 x 2^8`` (448): a rounded value ``1.111 x 2^8`` (the
  exponent at emax, no carry, the three fraction bits ones) is an overflow,
  as is any exponent above emax.
- Overflow result: E5M2 as every IEEE 754 format (infinity in the modes that
  round to it, else the largest finite value 57,344); E4M3 the canonical NaN
  ``0x7F`` in the modes that IEEE 754 makes infinite, else 448 of the sign;
  with ``f8_i.sat`` the largest finite value of the sign in every mode. OF
  and NX in every case.
- Overrides: SPEC_QNAN is ``0x7F`` (E4M3) or ``0x7E`` (E5M2); SPEC_INF is
  the E5M2 infinity or the E4M3 NaN, or with ``f8_i.sat`` the largest finite
  value of ``spec_sign_i``; the flags are ``spec_flags_i`` (the caller
  raises NV for an infinity to E4M3 without saturation).
- The result is in ``res_o[7:0]``, zeros above.

The residue check is unchanged: its LSB position (``pos``) and mask are the
FP8 format's. The FP8 constants are multiplexed in front of the exponent,
shift and mask logic; with ``FP8 = 0`` the multiplexers are constant and
only the ``fmt_i`` logic remains, so the FMA lanes and the divide unit keep
their rounder. The misc and convert pipe's converter slots use ``FP8 = 1``
(misc and convert pipe chapter, FP8 conversions).

Residue check
-------------

The rounder is a base block with its own mod-15 residue check (architecture,
section 6). With XW = SW + 1 the width of the extended significand and
T = {sig_i, 0} * 2^XW, the denormalizing shift by r places gives
aligned * 2^XW + low = T / 2^r exactly (low: the XW bits shifted below the
aligned significand), and the rounding gives
rounded = (aligned & keep) + inc * 2^pos (keep: the kept bits of the format,
pos: the LSB position in the XW-bit increment result). So, mod 15::

  (res(rounded) + res(aligned & ~keep)) * 2^XW + res(low)
      = res(sig_i) * 2^(1 + XW - r) + inc * 2^(pos + XW)

Every bit that the shift or the rounding drops is in the left side, the
increment on the right, so a correct rounding never mismatches; the
overflow, packing and special-result multiplexers after the significand are
not covered (no residue relation). Every instance has the check, since it is
part of the module: the FMA lanes' PREC 53 rounder compares it in its
rounding stage S6 (``REG_CHK = 0``); the FMA lanes' PREC 24 rounders (S5,
checker 7 of each path), the divide lane and the converters of the misc and
convert pipe one cycle later (``REG_CHK = 1``);
each caller gates ``res_err_o`` with its valid bit, registers it and reports
it to the safety manager under its own block code (rounder 5 in the FMA
lanes, divide 6, convert rounder 7).

Registered check (``REG_CHK = 1``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the same cycle the check puts three residue trees (of ``rounded``, of the
bits dropped by the rounding and of ``low``) and the comparison after the
incrementer and the shifter. Where that stage has no room (the divide
lane's round stage, divide and square root chapter, Timing; the converter
slot's stage 3, misc and convert pipe chapter, Residue checking; the FMA
lane's S5, where the 32-bit rounders follow the normalizer's shift, FMA lane
chapter, Residue checking), the caller sets ``REG_CHK = 1``. In a cycle with ``chk_en_i`` high (the caller's round
stage valid) the module registers the check's operands: ``rounded`` (XW
bits), the bits dropped by the rounding (SW), the bits dropped by the shift
(XW), the residue of ``sig_i`` (4 bits, formed in the stage: ``sig_i`` is an
early input), the increment and the shift and LSB positions mod 4 (5 bits),
3 SW + 11 bits in all. In the next cycle the residue trees and the
comparison work on those registers: ``res_err_o`` is then the mismatch of the
captured rounding (combinational from the operand registers), and
``res_inj_i`` in that cycle flips its residue bit. The caller gates
``res_err_o`` with a registered copy of its round-stage valid bit, so its
error is known one cycle later than with ``REG_CHK = 0``. The operand
registers are datapath registers (loaded with ``chk_en_i``, not reset); the
caller's valid bit is reset. The identity and its coverage are the same as
above.

With ``REG_CHK = 0`` the module has no register: ``clk`` and ``chk_en_i``
are unused (the FMA lane's PREC 53 instance connects the clock and ties
``chk_en_i`` low), so one module serves every caller and the two variants
cannot drift apart.

Use by other units
------------------

- FMA lanes: the normalizer output (top SW bits, sticky, exponent of the top
  bit) connects directly; the lane uses PREC 24 instances in S5 for the
  32-bit and 16-bit formats (``REG_CHK = 1``: checked in S6) and a PREC 53
  instance in S6 for FP64 (``REG_CHK = 0``).
- FP-to-FP conversion (e.g. FP64 -> FP16 narrowing into the subnormal range):
  unpack the source with ``ogv_fp_unpack`` (normalized significand, unbiased
  exponent), pass its top SW bits left-aligned (the PREC 53 instance takes
  {significand, 2'b00}; a PREC 24 instance the top 26 bits, the rest ORed into
  ``sticky_i``), exp_i = source exponent, fmt_i = destination: the rounder
  denormalizes below the destination's emin and rounds once. NaN and
  infinity sources use spec_i.
- Integer-to-FP conversion: normalize the integer magnitude with ``ogv_lzc``
  and a left shift, take the top SW bits, OR the rest into ``sticky_i``,
  exp_i = (integer width - 1 - leading zeros).
- Divide and square root: quotient significand in (1/2, 2) placed with its
  weight-1 bit at ``sig_i[SW-1]`` (a quotient below 1 has its leading one one
  place lower, which the correction handles), exp_i = exponent difference
  (halved for the square root); sticky_i = remainder non-zero.
- Not covered: FP-to-integer conversion, which rounds at the binary point of
  the integer rather than at a format precision; the convert pipe needs its
  own integer rounding step for it.

Timing
------

Right shift (log-depth mux levels, up to SW + 1 places), guard/round/sticky
OR trees, one incrementer of SW + 1 bits (``ogv_fp_add_pp``, one prefix
level per signal), exponent add and compare, pack multiplexers. The PREC 24
instance shares stage S5 with the FMA normalizer; the PREC 53 instance has
stage S6 to itself.

Measured in the synthesis of the FMA lane (``NUM_CORES=2 bash
syn/run_synth.sh edge ogv_fma_lane``, ASAP7 slow corner, 2,500 ps clock,
before placement; see the FMA lane chapter, timing section): the worst path
of S5 (normalizer shift, then a PREC 24 rounder) has +937.6 ps of setup
slack, that of S6 (the PREC 53 rounder and the lane's result multiplexer)
+1,045.3 ps. With the PREC 24 instances' checks registered
(``REG_CHK = 1``, RTL of commit 7d3550e; FMA lane chapter, Timing) the same
command gives, from OpenSTA on its netlist: the PREC 24 check operand
registers at the end of S5 +713.8 ps, their comparisons in S6 +944.1 and
+932.7 ps, and the PREC 53 instance's comparison in S6 (``REG_CHK = 0``)
+317.5 ps, the lowest of the rounder checks. The rounder has not been
synthesized on its own.
