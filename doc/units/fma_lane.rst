FMA lane datapath
=================

``ogv_fma_lane`` is one 64-bit lane of an FMA pipe: a fixed-latency, fully
pipelined fused multiply-add datapath that accepts one beat per cycle and
never stalls. The pipe (``ogv_fma_pipe``) instantiates one lane per 64-bit
lane of the beat, registers the operands in its operand stage and maps the
command function onto the lane operation. The lane and the floating-point
helpers it uses are listed in ``rtl/fma/lane.f`` (after ``rtl/pkg/ogv_pkg.sv``
and the common cells, of which the lane uses ``ogv_lzc``).
``ogv_fma_lane`` only connects its stage blocks (Stage blocks, below):
formatting and alignment, the multiplier with the FDOT4 product sum, add
and normalize with the 32-bit rounders, FP64 round and pack, and the
residue checkers beside them; the widths of both paths and the control
records passed between the blocks are in ``ogv_fma_lane_pkg``.

Function
--------

Per element, with one rounding of the exact value (IEEE 754-2019
fusedMultiplyAdd)::

  res = round( (neg_prod ? -1 : +1) * a * b + (neg_add ? -1 : +1) * c )
  res = round( (neg_prod ? -1 : +1) * a * b )            when no_add

``a`` is the multiplicand, ``b`` the multiplier, ``c`` the addend.

============== ======================================== =====================
``op_i.fmt``   elements and positions                   result
============== ======================================== =====================
FMT_FP64       one element, [63:0]                      FP64 in [63:0]
FMT_FP32       two, [31:0] (low) and [63:32] (high)     same positions
FMT_FP16/BF16  two, [15:0] and [47:32]                  same positions, bits
                                                        [31:16], [63:48] zero
+ ``widen``    FP16/BF16 a, b at [15:0] and [47:32]     FP32 in [31:0] and
               (exact conversion, one rounding); FP32 c [63:32]
               at [31:0] and [63:32]
============== ======================================== =====================

``widen`` with FP64 or FP32 sources is ignored. In widening mode the addend
``c`` is an FP32 value in the positions of the FP32 result (the formatters
unpack it in the result format): the accumulate forms pass the old FP32
destination word unchanged, and the pipe converts a 16-bit addend of the add
forms to FP32 before the lane (see the FMA pipe, Widening spread). The rounding mode is one of
RNE, RTZ, RDN, RUP, RMM (never RM_DYN). ``flags_o[0]`` holds the flags of the
FP64 or low element, ``flags_o[1]`` those of the high element (zero for
FP64); bit positions are ``FLAG_*`` of ``ogv_pkg``. DZ is never raised.

Numerical rules (one NaN policy and one tininess rule for the whole unit,
matching Berkeley SoftFloat's RISC-V specialization):

- Subnormal inputs and outputs in hardware, no flush to zero.
- Tininess is detected after rounding; UF is raised when the result is tiny
  and inexact. Overflow gives infinity or the largest finite number per
  rounding mode, with OF and NX.
- Every NaN result is the positive canonical quiet NaN of the result format.

Special cases (decided in the formatter, S1; packed by the rounder):

======================================== ================== =================
operands                                 result             flags
======================================== ================== =================
any NaN among a, b (c unless no_add)     canonical qNaN     NV if any sNaN
inf * 0 (also when c is a quiet NaN)     canonical qNaN     NV
inf * x + inf of the opposite sign       canonical qNaN     NV
inf * x (x finite non-zero), c finite    inf, product sign  none
a * b finite, c infinite                 c                  none
zero product, c zero or no_add           signed zero (1)    none
zero product, c finite non-zero          c (through the     none
                                         datapath, exact)
finite non-zero product, c zero or       round(product)     per rounding
no_add
all finite, non-zero                     round(a*b + c)     per rounding
exact zero from cancellation             +0 (-0 in RDN)     none
======================================== ================== =================

(1) A zero product alone keeps its own sign in every mode; the sum of two
zeros keeps a common sign, else it is +0 (-0 in RDN).

Ports and latency
-----------------

========================== ===== =============================================
port                       dir   meaning
========================== ===== =============================================
clk, rst_ni                in    clock, synchronous active-low reset
in_valid_i                 in    a beat is presented this cycle
op_i                       in    ``ogv_pkg::fma_op_t``
dot_i                      in    ``ogv_pkg::fma_dot_t``: FDOT4 beat and the FP8
                                 formats of a and b (Four-way FP8 dot product)
a_i, b_i, c_i              in    [64] operands
early_valid_o              out   early result valid (32/16-bit formats)
early_res_o                out   [64] early result
out_valid_o                out   result valid
res_o                      out   [64] result
flags_o                    out   ``flags_t [1:0]``: [0] FP64/low, [1] high
inj_i                      in    ``ogv_pkg::res_inj_t``: arm a one-shot residue
                                 flip at one checker (block, sub-datapath)
res_err_o                  out   with ``res_o``: a residue checker mismatched
                                 on this beat
chk_err_o                  out   [FMA_NCHK_LANE] per checker, one-cycle pulse
                                 per mismatch (index sub * 8 + checker)
========================== ===== =============================================

- ``out_valid_o`` is exactly 6 cycles after ``in_valid_i`` for every format
  (six register stages from the input to ``res_o``).
- ``early_valid_o`` is exactly 5 cycles after ``in_valid_i`` for FMT_FP32,
  FMT_FP16 and FMT_BF16 (widening or not) and never for FP64;
  ``early_res_o`` then equals the ``res_o`` of the next cycle. The flags are
  not on the early tap (they follow with ``res_o``).
- Valid bits are reset; data registers load with their stage's valid bit and
  are not reset. After reset no result of an earlier beat appears.

Stage map and block diagram
---------------------------

The lane has a wide path (FP64, or the low 32-bit element) and a narrow path
(the high 32-bit element). They share one Booth multiplier; every other base
block exists in a wide and a narrow copy. Narrower formats sit left-aligned
in the significand field of their path (FP32 in the top 24 of the wide path's
53 bits, FP16/BF16 in the top 11/8 bits of 24 or 53), so that the alignment,
addition and normalization are format independent; only the exponent range
and the rounding position depend on the format.

::

            a_i b_i c_i, op_i
                  |
  S1   [format_w (53)]  [format_n (24)]      unpack, classify, subnormal LZC
          |   \            /   |             and shift, signs, exponents,
          |    [booth_enc 29 digits]         LIMIT of the alignment shift,
          |            |                     special cases
  ---------------------------------------------------------------- R1
  S2   [align_w coarse] [mul: PP + 4 CSA] [align_n coarse]
  ---------------------------------------------------------------- R2
  S3   [align_w fine]   [mul: 4 CSA + CPA] [align_n fine]
          |              (product split)     |
          | 161 + sticky   | 106 / 48         | 119 + sticky
  ---------------------------------------------------------------- R3
  S4   [add_w + 2 LZA]                    [add_n + 2 LZA]
       [norm_amt_w]                       [norm_amt_n]
  ---------------------------------------------------------------- R4
  S5   [norm_w] -> top 26 -> [round_lo (24)]  [norm_n] -> [round_hi (24)]
          | 55 + sticky            \         26 + sticky /
  ------------------------------------- R5 (early result) --------
  S6   [round_w (53)]   FP64 only; 32/16-bit formats pass R5
  ---------------------------------------------------------------- R6 = res_o

=====  ======================================================================
Stage  Work
=====  ======================================================================
S1     Three unpackers per path (fields per format, class, subnormal LZC and
       normalizing shift); product and addend signs, special result; exponent
       sum, alignment shift with the LIMIT circuit, normalizer limit;
       multiplier operand fields and Booth recoding.
S2     Partial products (29 rows and the negation row), four 3:2 levels
       (30 to 7 rows); aligners: shift by the multiple of 16.
S3     Four 3:2 levels (7 to 2 rows), 116-bit carry-propagate add with the
       split-mode carry kill; product split into the wide path's 106-bit and
       the narrow path's 48-bit product; aligners: remaining shift and
       sticky.
S4     162-bit and 120-bit compound adders, two anticipators per path, result
       magnitude and sign; normalization shift (the smaller of the count and
       the limit) and the exponent of the normalized top bit.
S5     Normalizers (shift, sticky, exact zero) and result sign; PREC 24
       rounders of the low and high elements (early result).
S6     PREC 53 rounder (FP64); result and flag multiplexer.
=====  ======================================================================

Block widths (wide / narrow). The narrow path is sized for the larger of
the FP32 FMA field and the FDOT4 field (Narrow path, below):

================== ============================ ============================
block              wide path (PREC = 53)        narrow path (PREC = 24)
================== ============================ ============================
``ogv_fma_format`` significands 53, shift 8 b   significands 24, shift 8 b;
                                                16-bit formats left-aligned
``ogv_fma_align``  field 161 + 53 sticky ext.   field 119 + 24 sticky ext.
``ogv_fma_mul``    shared: 56 x 58 field,       (the same array; the high
                   116-bit product              48-bit product)
``ogv_fma_add``    162-bit compound adder,      120-bit compound adder,
                   two 163-bit anticipators     two 121-bit anticipators
``ogv_fma_norm``   161-bit field, 56-bit pad,   119-bit field, 27-bit pad,
                   55 out                       26 out
``ogv_fp_round``   PREC 53 (S6) and 24 (S5)     PREC 24 (S5)
================== ============================ ============================

Stage blocks
~~~~~~~~~~~~

``ogv_fma_lane`` only connects five blocks (one module each, named after its
file in ``rtl/fma/``; widths and the shared control records in
``ogv_fma_lane_pkg``). They are also the lane's layout blocks, each timed
alone from the one SDC: every output that another block registers or
computes with is a register of the block, except the taps and feed-throughs
listed below with their budgets.

==================== ====== ==================================================
block                stages content
==================== ====== ==================================================
``ogv_fma_lane_fmt`` S1-S3  FMA formatters (wide and narrow), FDOT4 formatters
                            of both halves, control selection, multiplier
                            fields and Booth recoding, S1/S2 register, the
                            two-stage aligners (S2 coarse, S3 fine), control
                            to S4, S3/S4 register of the aligned addends
``ogv_fma_lane_mul`` S2-S3  split-mode Booth array (``ogv_fma_mul``), product
                            of each path, FDOT4 products and exact sums of
                            both halves (``ogv_fma_dot_sum``), S3/S4 register
``ogv_fma_lane_add`` S4-S5  FDOT4 zero tests, compound adders with two
                            anticipators per path, normalization shift and
                            exponent, S4/S5 register, normalizers, result
                            signs, the two PREC 24 rounders (the 32-bit
                            formats round in S5 for the early result) with
                            their check's error registers, S5/S6 register
                            (early result, FP64 rounder operands)
``ogv_fma_lane_rnd`` S6     PREC 53 rounder (FP64) with its check's error
                            register, and the result register
``ogv_fma_lane_res`` S1-S6  residue checkers of both paths, FDOT4 checkers,
                            the flips offered to the rounders' checks,
                            injection and beat error (``ogv_fma_res_mulop``,
                            ``ogv_fma_res_path``, ``ogv_fma_res_dot``,
                            ``ogv_fma_res_ctl``), beside the stage blocks
==================== ====== ==================================================

The aligner's second stage is in S3, beside the multiplier's second half,
so the formatting block ends at the S3/S4 register, as the multiplier block
does; nothing else of S3 is in it.

Ports between the blocks (``_sK`` is the stage the value belongs to; R:
driven by a register of the source block):

=================== ========================================== =====================
from -> to          signals                                    kind
=================== ========================================== =====================
fmt -> mul          ``vld_s2``, ``is_fp64_s2``, ``dot_s2``,    R (S1/S2)
                    ``mcand_s2``, Booth digits
                    ``bneg/bone/btwo_s2``
fmt -> mul          ``vld_s3``, ``dsum_w/n_s3``                R (S2/S3)
fmt -> add          ``vld_s4``, ``is_fp64_s4``, ``dot_s4``,    R (S3/S4)
                    ``ctl_w/n_s4``, ``add_w/n_s4``,
                    ``sticky_w/n_s4``, ``dadd_w/n_s4``
mul -> add          ``prod_w/n_s4``, ``dr1/dr2_w/n_s4``        R (S3/S4)
add -> rnd          ``vld_s6``, ``is_fp64_s6``, ``early_res``, R (S5/S6)
                    ``early_flags``, ``rnd_w_s6`` (FP64
                    operands)
add -> lane port    ``early_valid_o``, ``early_res_o``         R (S5/S6)
rnd -> lane port    ``out_valid_o``, ``res_o``, ``flags_o``    R (S6/S7)
add, rnd -> res     rounder check errors                       R (S6/S7)
stage blocks -> res every stage register above, and ``mag``,   R, and the taps below
                    ``neg``, ``toward``, ``sticky``, ``nsh``,
                    ``nlim``, ``ctl_*_s5`` (add, S4/S5)
res -> add, rnd     flips offered to the rounders' checks      tap (below)
=================== ========================================== =====================

Taps (combinational outputs read only by the residue block or by a checker
bound to the lane) and feed-throughs, each with its budget (latest arrival
at the block output, from the clock edge, at the slow corner; the SDC's
500 ps output delay is the budget of every registered output). The budgets
are allocations; no block has been synthesized or timed alone yet, and
``make feedthrough`` does not list the blocks:

============================ ============================================== =========
output                       path                                           budget
============================ ============================================== =========
fmt: ``is_fp64_s1``,         feed-through from ``op_i``, ``a_i``, ``b_i``,  1,250 ps
``fmt_n_s1``, ``cfmt_*_s1``, ``c_i`` (formatters, unpackers); read by the
``nsh_*_s1``                 residue block's S1 predictions
fmt: ``dsh_*``, ``dfar_*``   feed-through from ``op_i``, ``dot_i``, the     not timed
                             operands (FDOT4 formatter); read only by the
                             bound FDOT4 checker (simulation), not loaded
                             in the design
fmt: ``ext_*_s3``            S2/S3 register through the fine shift          1,000 ps
mul: ``dprod_*_s3``          S2/S3 register through the last 3:2 levels     1,000 ps
                             and the 8-bit slot adds
add: ``nsig_*``,             S4/S5 register through the normalizer shift    1,250 ps
``ndrop_*``
res: ``rnd_*_offer``         the armed injection's block and path compare   500 ps
                             (``ogv_fma_res_ctl`` registers, two gates);
                             the low rounder's offer also through the FP64
                             check bit of rnd (one gate, feed-through)
res: ``chk_taken``           taken flips (residue block inputs and the      not timed
                             offers); read only by the bound injection
                             checker
res: ``res_err_o``,          ORs of the checkers' error registers           500 ps
``chk_err_o``
rnd: ``res_err_o`` (the      feed-through of the residue block's beat error 2,000 ps
lane's ``res_err_o``)        (one OR) and the FP64 rounder's S7 comparison  (1,691.4
                             from its check registers (residue trees and    measured)
                             compare)
============================ ============================================== =========

Narrow path
~~~~~~~~~~~

The narrow path carries the high 32-bit element (FP32, FP16, BF16, the
widening forms) and the high half's FDOT4. Its significands are 24 bits
(``PN_PREC``), and its adder field is sized for the larger of the two fields
that use it (``ogv_fma_lane_pkg``):

- FP32 FMA: 3 x 24 + 2 = 74 bits (product 48 bits, two guard positions,
  addend 24 bits).
- FDOT4: 119 bits, derived below.

so ``WF_N`` = 119. The wide path keeps the FP64 geometry (161 bits; its
FDOT4 field is the clamped one of Four-way FP8 dot product).

FDOT4 field of the narrow path, bit ``i`` weighing 2^(i - 59):

======== ===== ====================================================
bits     count content
======== ===== ====================================================
[118:95] 24    the FP32 addend C at the top (its top bit 2^59, or
               2^ec when C is above 2^59); its LSB weighs 2^36
[94]     1     guard: with the sum's sign bit below it, a sum under
               an addend at the top lies two positions below the
               addend's LSB, as the product of an FMA (it then acts
               only on the guard, round and sticky positions)
[93:25]  69    the exact sum S of the four FP8 products, two's
               complement, unit 2^-34 at bit 25 (``DOT_LSB_N``):
               every product is P x 2^(qa + qb) with P < 2^8 and
               qa + qb in [-34, 24], so \|S\| < 4 x 2^8 x 2^24 =
               2^34: 68 magnitude bits and a sign
[24:0]   25    down to 2^-59, the round bit of the smallest result
               with a non-zero sum (below)
======== ===== ====================================================

Why 2^-59 is the bottom. When S is not zero, \|S\| >= 2^-34. An addend
with a bit below 2^-59 has its leading bit at most 23 positions higher, so
\|C\| < 2^-36 and the result \|S + C\| > 2^-34 - 2^-36 > 2^-35: its exponent
is at least -35, its ulp (24 bits) at least 2^-58, its round bit at least
2^-59. Every addend bit below 2^-59 therefore lies below the round bit of
the result, and the rounding only needs to know that such bits exist (the
aligner's sticky bit) and on which side of the truncated sum they put the
exact value: the adder (below) keeps the truncated magnitude or one less.
When S is zero and the addend's bits did not all fit (sticky bit set), the
result is the addend itself, passed raw as for the wide path's clamped
addend. When all four products are zero the addend stays at the top
(exact). No addend is clamped in the narrow path.

Shift limits. The FDOT4 addend shift is 59 - ec, 0 to 208 (FP32 exponents
from -149 to 127); an addend at or above 2^59 (or with four zero products)
stays at the top with shift 0; a shift from 96 puts addend bits below the
field, into the aligner's 24-bit sticky extension; a shift from 119 (the
field width) is far: only the sticky bit is left. The FP32 FMA shift uses
the same field: the formatter's field top exponent is ea + eb + WF - 2P + 1
(ea + eb + 72, the addend at the top with a 47-bit gap above the product),
its LIMIT circuit forces all ones above the 8-bit shift, far from 119.

Widths (every one follows from ``WF_N`` = 119 and ``PN_PREC`` = 24):

- aligner: 119 + 24 = 143-bit vector (sticky extension below the field),
  8-bit shift (coarse by multiples of 16 in S2, the rest in S3);
- adder: one sign bit above the field, a 120-bit compound parallel-prefix
  adder (r and r + 1);
- anticipators: two on the 120-bit operands extended by one bit (121 bits),
  7-bit counts; the count is the magnitude's leading-zero count or one
  less;
- normalizer: the magnitude with a 27-bit pad above (the output width plus
  one), a 146-bit left shift, 8-bit shift amount and limit (the limit is
  clamped to WF + pad = 146), 26 output bits (24 bits, the one place the
  anticipation may fall short, the round bit) and a sticky bit for the 120
  bits below and the aligner's sticky;
- rounder: PREC 24 on the 26 normalizer bits.

Before FDOT4 the narrow path was the 74-bit FP32 field; with FDOT4 in the
FP64 geometry it was 161 bits (a 162-bit adder, two 163-bit anticipators, a
161-bit normalizer with 55 output bits, a 214-bit aligner and a 106-bit
product field).

Formatter (S1)
~~~~~~~~~~~~~~

``ogv_fma_format`` unpacks a, b and c with ``ogv_fp_unpack`` (subnormal
significands normalized with ``ogv_lzc`` and a shift, their exponent
emin - shift), so the product of two significands is always in
[2^(2P-2), 2^(2P)). Adder field of WF = 3P + 2 bits: the product occupies
[2P-1:0], the unshifted addend [WF-1:2P+2] (two guard positions between the
addend's LSB and the product's MSB). The exponent of the field's top bit is
ea + eb + P + 3 and the addend shift is sh = ea + eb + P + 3 - ec:

- sh <= 0: the addend stays at the top (the product then lies at least two
  bits below the addend's LSB and affects only the guard, round and sticky
  positions, with the same outcome as at its true position); the field's top
  exponent is ec.
- LIMIT circuit (after "Formal Verification of the VAMP Floating Point Unit",
  section 3.3, circuit LIMIT): when any bit of sh above the shift width is set
  the shift is forced to all ones; a shift at or beyond WF is "far": the
  addend contributes only a sticky bit, exactly.
- A zero product passes the addend through unshifted; an absent or zero
  addend is far out with a zero significand.

It also computes the normalizer's limit (top exponent - emin, clamped to
[0, WF]) and the Booth digits of the multiplier (``ogv_fma_booth_enc``).

Split-mode multiplier (S2, S3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One radix-4 Booth array, after "SIMD Multi Format Floating-Point Unit on the
IBM z15", section III (multiplier reuse with partial-product suppression)::

  multiplicand field (56 bits)   multiplier field (58 bits)
  FP64:  [52:0] = sig_a          [52:0] = sig_b, [57:53] = 0
  split: [55:32] = a_hi (24)     [55:32] = b_hi, [31:24] = 0, [57:56] = 0
         [31:24] = 0             [23:0]  = b_lo
         [23:0]  = a_lo (24)

29 Booth digits (digit j from multiplier bits 2j+1, 2j, 2j-1). In split mode
digits 0..12 depend only on b_lo, digits 13..15 are zero and digits 16..28
depend only on b_hi. Each partial-product row is split into a low half
(multiplicand [31:0]) and a high half (multiplicand [55:32]), suppressed
separately: rows of the low digits use only a_lo and their sign extension is
cut at bit 64; rows of the high digits use only a_hi, their bits below
2j + 32 are dropped and their negation +1 moves to bit 2j + 32. The 3:2
compressor tree and the carry-propagate adder kill the carry into bit 64 in
split mode, so::

  FP64:  prod[105:0]   = sig_a * sig_b
  split: prod[47:0]    = a_lo * b_lo      prod[111:64] = a_hi * b_hi

Partial products: 29 rows + 1 row of negation bits = 30 rows of 116 bits,
reduced 30 -> 20 -> 14 -> 10 -> 7 in S2 (register of 7 rows) and
7 -> 5 -> 4 -> 3 -> 2 in S3, then a 116-bit Kogge-Stone carry-propagate add
(``ogv_fp_add_pp``). No ``*`` operator is used. The low product moves to the
top of the wide path's 106-bit product field (``<< 58``).

Aligner (S2, S3)
~~~~~~~~~~~~~~~~

``ogv_fma_align`` shifts the addend, placed at the top of a WF + P bit
vector (field plus a P-bit sticky extension), right by the limited shift: S2
by the multiple of 16, S3 by the remainder; the extension ORs into the sticky
bit. Nothing falls off the vector for a shift below WF; a far shift gives an
empty field and sticky = (addend non-zero).

Adder with leading-zero anticipation (S4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ogv_fma_add``: effective subtraction when the product and addend signs
differ. With x = product and y = ~addend (one sign bit above the field), a
compound Kogge-Stone adder gives r = x + y and r + 1. Then prod - add = r + 1
when r + 1 is not negative, else add - prod = ~r (end-around form, no
magnitude comparison; the result takes the addend's sign). When the aligner's
sticky bit is set the +1 is left out: the addend is then below the product's
LSB, the result is positive and truncated with the sticky bit still set.

Two leading-zero anticipators (``ogv_fma_lza``) run in parallel with the
adder on the same operands, extended by one bit below the LSB: one with the
carry-in (positive result), one without (negative result, whose leading ones
are the leading zeros of ~r). The indicator of each position is formed from
the transfer, generate and zero signals of the position and its neighbours;
its leading-zero count (``ogv_lzc``) equals that of the magnitude or is one
less, never more. The count matching the result sign is selected.

Normalizer (S5)
~~~~~~~~~~~~~~~

``ogv_fma_norm`` shifts left by min(LZA count, limit): the limit keeps the
exponent at or above emin, so a result below 2^emin stays denormalized for
the rounder ("Formal Verification of the VAMP Floating Point Unit",
section 3.2.2, eta-computation). The anticipation may leave the leading one
one place below the top: the rounder corrects that in its rounding position
(below). Exact zero (magnitude and sticky zero) selects the zero sign rule.

Rounder (S5 and S6)
~~~~~~~~~~~~~~~~~~~

One module, ``ogv_fp_round`` (see the rounder chapter), in three instances:
PREC 24 in S5 for the low element (top 26 bits of the wide normalizer, the
rest as sticky) and for the high element, PREC 53 in S6 for FP64. No value
is rounded twice. Every residue check compares in the stage after its
rounding, on its operands registered at the end of the rounding stage
(``REG_CHK = 1``): the two PREC 24 instances in S6 (``chk_en_i`` the S5
valid bit), since in S5 they follow the normalizer's shift; the PREC 53
instance in S7 (``chk_en_i`` an FP64 beat in S6), the cycle its beat's
result is out. The FP64 rounder's compare was in S6, after the rounder
itself; that path, the rounder, its residue trees and the comparison in one
cycle, missed the 250 ps unit margin in an FMA pipe's synthesis (+244.4 ps,
README results table).

Timing
------

Target 2.5 ns per stage at the ASAP7 slow corner (32-bit add about 1.1 ns,
16x16 multiply about 1.5 ns). One wide add or shift per stage, log-depth
structures: Kogge-Stone adders for the 116-bit product, the 162-bit sum and
the rounder increments; tree leading-zero counters; mux-level shifters.

Measured with ``NUM_CORES=2 bash syn/run_synth.sh edge ogv_fma_lane``
(OpenROAD-flow-scripts synthesis of the lane alone, ASAP7, ``syn/config.mk``
and ``syn/constraints.sdc``: clock 2,500 ps, 500 ps input and output delay on
every port; timing of the synthesized netlist, before placement, ideal
clocks): 42,245 cells, 5,020 square micrometres of cell area, 2,236
flip-flops; worst setup slack +528.8 ps at the slow corner (WC), total
negative slack 0, worst hold slack +48.9 ps. No path fails.

Worst setup slack per stage, from OpenSTA on the same netlist and
constraints (``find_timing_paths -to`` the registers that end each stage):

=====  ============  =========  ================================================
Stage  registers     slack, ps  worst path
=====  ============  =========  ================================================
S1     302 (R1)      528.8      ``op_i`` (input, 500 ps delay) to the top
                                exponent of the wide path: format decode,
                                subnormal count, exponent sums, alignment
                                shift sign and the top-exponent selection
S2     941 (R2)      1,676.7    split-mode select to the partial products
                                and the first four 3:2 levels
S3     458 (R3)      1,088.8    four 3:2 levels and the 116-bit
                                carry-propagate add (high product)
S4     304 (R4)      931.7      162-bit adder or anticipator, count
                                selection, normalization shift and exponent
S5     153 (R5)      937.6      normalizer shift and the PREC 24 rounder
S6     72 (R6)       1,045.3    PREC 53 rounder and the result multiplexer
=====  ============  =========  ================================================

With the FP32 widening addend (the addend unpacker takes the result format)
the same command gives 42,679 cells and a worst setup slack of +351.3 ps at
the slow corner (hold +47.9 ps), at the S1 register of the wide path's
normalizer limit (``op_i.fmt`` through the addend format select, the addend
unpacker and the limit); the per-stage table above predates that change.

With the residue generators and checkers (Residue checking, below) the same
command (``NUM_CORES=1``) gives 62,931 cells and 7,310 square micrometres;
worst setup slack +169.2 ps at the slow corner, total negative slack 0, worst
hold slack +48.7 ps. The worst endpoint is the normalizer checker's error
register of the wide path (the registered normalization shift through the
residue rotations and the comparison); the worst datapath endpoints are S1
control registers of the wide path (``ctl_w_s2``, +200.0 ps, against +351.3
ps before: the residue generators load the unpacker outputs). No datapath
register moved and the stage count is unchanged.

With the normalizer and 32-bit rounder checks compared in S6 (Residue
checking, below; RTL of commit 7d3550e) the same command (``NUM_CORES=2``, on
the shared machine at a load of about 26) gives 61,214 cells and 7,113 square
micrometres; worst setup slack +105.2 ps at the slow corner, total negative
slack 0, worst hold slack +47.5 ps. The twelve worst endpoints are all S1
control registers of the wide path (``ctl_w_s2``, +105.2 to +169.3 ps; the
narrow path's ``ctl_n_s2`` +189.0 ps): ``op_i.fmt`` (input, 500 ps delay)
through the unpackers' exponents, the exponent sums of the alignment shift
(carry-propagate adders, one after the other), the top-exponent selection and
the normalizer limit. The moved checks, from OpenSTA on the same netlist
(``find_timing_paths -to`` the named registers): the S5 endpoints the
normalizers and rounders feed, the normalizer's group residues +1,018.6 ps,
the 32-bit rounders' check operand registers +713.8 ps, the early result
register +521.6 ps; the S6 comparisons, wide and narrow normalizer
+961.2 and +1,085.3 ps, 32-bit rounders +944.1 and +932.7 ps; the FP64
rounder's check in S6 (unchanged, ``REG_CHK = 0``) +317.5 ps; the adder check
+640.9 ps. This run does not reach the 250 ps margin of the architecture
chapter (Timing between units) on its S1 input path. The S1 exponent sums
were then rewritten with carry-save adders and parallel-prefix adders
(``ogv_fp_add_pp``), so that the alignment shift's sign no longer waits for
two carry-propagate adders in a row (RTL of commit 9292a39); the synthesis
of that RTL was started but had not finished when this was written, so its
margin is not shown.

In the pipe the lane's inputs come from the operand-stage registers, so the
500 ps input delay of the S1 figure is an assumption of the stand-alone run.
Placement and routing have not been run for the lane.

With FDOT4 (RTL of commit 561e12f; the later move of the FDOT4 blocks into
``ogv_fma_dot_path`` changes no logic and was not synthesized again), the
lane behind the input register stage of ``syn/wrap/ogv_fma_lane_syn.sv``
(operation, FDOT4 control and operands registered as the pipe's operand
stage registers them, so the 500 ps input delay above no longer sits on the
lane's S1 paths): ``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash
syn/run_synth.sh edge ogv_fma_lane_syn`` gives 91,097 cells and 10,530.4
square micrometres (before FDOT4, without the wrapper: 61,775 cells and
7,196.6; the growth is the narrow path's 161-bit geometry and the FDOT4
blocks, whose shares were not measured apart); worst setup slack +298.6 ps at
the slow corner, total negative slack 0, worst hold slack +48.8 ps. The five
worst endpoints: the FP64 rounder's residue check (``rnd_w_err_q``, S6,
+298.6 ps, unchanged logic), the narrow and wide paths' normalized exponents
(``nexp_n`` +389.6 and +406.5 ps, ``nexp_w`` +415.7 ps, S4) and the narrow
path's FDOT4 sum residue prediction (``pred_sum_s4``, S3, +415.5 ps). The
FMA pipes (``ogv_fma_pipe_syn``) were not synthesized with FDOT4, and no
per-stage table was made for this run.

Narrow path for FP32 and FDOT4 (Narrow path, above), the same command
(``TMPDIR=/tmp NUM_CORES=1 nice -n 10``, on the shared machine at a load
average of 20 to 31): the RTL before it (commit 1ff9df1, the narrow path in
the FP64 geometry) gives 90,449 cells, 10,435.2 square micrometres, 3,841
flip-flops, worst setup slack +381.2 ps at the slow corner (the FP64
rounder's residue check, ``nexp_w_s6`` to ``rnd_w_err_q``), total negative
slack 0, worst hold slack +48.0 ps; the narrow path of 119 bits (commit
2a76076) gives 84,589 cells, 9,839.2 square micrometres, 3,638
flip-flops, worst setup slack +404.4 ps (the wide aligner's second-stage
residue check, ``add_w_s4`` to its error register; the FP64 rounder's check
+409.2 ps), total negative slack 0, worst hold slack +47.7 ps. The
specification's limit for the lane with FDOT4, 20% over the 61,775 cells
before FDOT4 (74,130 cells), is not met: 84,589 cells are 36.9% over. The
narrow path's resizing saved 5,860 cells; the rest of the growth is in the
FDOT4 blocks and the FDOT4 operands of the shared blocks (the per-element
partial-product suppression, eight product shifters into the 66-bit sum
field, the sums' carry-save rows and registers, the adders' FDOT4 operand
reduction, the FDOT4 residue checks), whose shares were not measured apart.

Stage blocks and the FP64 rounder's check in S7 (commit ff812e3), the same
command: 86,094 cells, 10,091.5 square micrometres, 3,759 flip-flops (the
check's operand registers of the FP64 rounder added); worst setup slack
+308.6 ps at the lane's ``res_err_o`` output (the FP64 rounder's check
registers through its residue trees and comparison to the output, arrival
1,691.4 ps against the SDC's 500 ps output delay), total negative slack 0,
worst hold slack +48.7 ps. Every register-to-register path has at least
+535.3 ps (the narrow FDOT4 sum's residue prediction ``pred_sum_s4``, S3;
then the wide aligner's second-stage check +548.4 ps and the wide
normalized exponent +549.2 ps); the FP64 rounder's check, the worst
endpoint before (+381.2 ps on the RTL of 1ff9df1, +244.4 ps in an FMA
pipe's synthesis), no longer ends in S6. The stage blocks were not
synthesized alone, and the FMA pipes were not synthesized with this lane:
the pipe's path from the lane's ``res_err_o`` (1,691.4 ps) to its completion
registers is not timed.

Four-way FP8 dot product (FDOT4)
--------------------------------

With ``dot_i.en`` set the lane computes, per 32-bit sub-datapath (the wide
path for bits [31:0], the narrow path for bits [63:32]), one FDOT4 (programming
model, FP8 and the four-way dot product)::

  res[h] = round( c[h] + a[h][0] x b[h][0] + a[h][1] x b[h][1]
                       + a[h][2] x b[h][2] + a[h][3] x b[h][3] )

``a[h][k]`` is byte ``k`` of the 32-bit half ``h`` of ``a_i`` (format
``dot_i.fmt_a``: 0 E4M3, 1 E5M2), ``b[h][k]`` byte ``k`` of that half of
``b_i`` (``dot_i.fmt_b``), ``c[h]`` the FP32 addend in that half of ``c_i``,
``res[h]`` the FP32 result at the same position; one rounding with
``op_i.rm``, flags per half in ``flags_o[h]``. The pipe sets ``op_i.fmt`` to
FMT_FP32 and ``widen``, ``neg_prod``, ``neg_add``, ``no_add`` to zero with
it. Latency and throughput are those of FP32: one beat (eight FP8 products)
per cycle, ``early_valid_o`` 5 and ``out_valid_o`` 6 cycles after
``in_valid_i``. With ``dot_i.en`` low the lane is unchanged; ``dot_i`` is
``ogv_pkg::fma_dot_t``.

Numbers. An FP8 operand is ``M x 2^q`` with a 4-bit integer significand
``M`` and ``q`` from the biased exponent ``E`` (``E' = max(E, 1)``, the
hidden bit ``E != 0``): E4M3 ``M = {hidden, m2, m1, m0}``, ``q = E' - 10``
(-9 to 5); E5M2 ``M = {hidden, m1, m0, 0}``, ``q = E' - 18`` (-17 to 12).
Infinities and NaNs have ``M = 0`` in the datapath (the formatter's special
result replaces the value). A product is ``P x 2^(qa + qb)`` with ``P = Ma x
Mb < 2^8`` and ``qa + qb`` in [-34, 24]; its position in the fixed-point
frame is ``e = qa + qb + 34`` (0 to 58). The exact sum of the four signed
products is a 69-bit two's complement number ``S`` in units of 2^-34
(``|S| < 2^68``): every FP8 product is exact in it, so nothing is rounded
before the FP32 rounder.

Multiplier in FDOT4 mode. The shared Booth array of the split mode carries
the eight element pairs; each pair's partial products are suppressed to its
own multiplicand element (after "SIMD Multi Format Floating-Point Unit on the
IBM z15", section III, applied per 8-bit element pair). Element ``m`` of half
``h`` sits at bit ``O = 32h + 6m`` of the multiplicand field and of the
multiplier field (bits ``O+4``, ``O+5`` of the multiplier zero), so its
three Booth digits are ``16h + 3m .. 16h + 3m + 2`` (the top one never
negative) and its product lands at bit ``64h + 12m`` of the 116-bit product,
in a 12-bit slot. A row of digit ``j`` of element ``m`` sees only bits
``[O+3:O]`` of the multiplicand, keeps only bits ``[64h+12m+11 : 2j+O]``
(its sign extension stops at the slot's top, its bits below the row's start
are dropped) and takes its negation +1 at bit ``2j + O``; the 3:2 tree kills
the carry into every slot boundary. The four products of a half are added
from the tree's last two rows by four 8-bit adders (``P`` is the slot sum
modulo 2^8), in S3 beside the shared 116-bit adder, which is not used for
FDOT4.

Fixed-point sum (S3, ``ogv_fma_dot_sum``). Each product is shifted left by
its ``e`` into a 66-bit field; a negative product is complemented
(``~X = 2^66 - 1 - X``); the four rows are reduced to two carry-save rows
``R1``, ``R2`` (4:2, two full-adder levels) and registered at the end of S3,
so that ``R1 + R2 = S + n x 2^66`` with ``n`` the number of negative
products (their +1s and the bias come back as a constant in S4).

Adder field, wide path (the low half). The sum enters the 161-bit field as
the product term: field bit ``i`` weighs 2^(i - 101), so ``S``
occupies bits [135:67] (units 2^-34 at bit 67) and the field's top bit weighs
2^59. The FP32 addend is aligned as in an FMA, with a shift ``sh = 59 - ec``
(``ec`` its exponent): at ``sh <= 0`` it stays at the top (its significand's
LSB is then at least 2^36, and ``|S| < 2^34`` lies two or more positions
below it, so only the guard, round and sticky positions see it, as for an
FMA's product); a shift above 137 is clamped to 137, so that the addend's 24
bits always stay in the field (no sticky bit in FDOT4). A clamped addend is
below 2^-77 and the clamp does not change the rounded result while ``S`` is
non-zero (the result is then at least 2^-35, its rounding position at least
2^-58); the one case where the clamped position matters, ``S = 0`` after
cancellation of non-zero products, is detected in S4 and the result is the
addend itself (``c[h]`` unchanged, no flags), selected ahead of the early
result register. When all four products are zero the addend stays at the top
(exact, as for a zero product in an FMA). The narrow path (the high half)
has the same top bit (2^59) and the same sum position relative to it, in its
119-bit field with the sum's unit at bit 25; it does not clamp: the bits of
an addend below 2^-59 reach the aligner's sticky bit (Narrow path, above).

Adder in FDOT4 mode (S4, ``ogv_fma_add``). With ``L`` the field bit of the
sum's unit (67 wide, 25 narrow) and ``X = S x 2^L - d`` (``d =
1`` when the addend is added, 0 when it is subtracted) the sum is always
formed as ``D = X + Y + 1`` with ``Y = C`` or ``~C``: ``R1``, ``R2`` (at bit
``L``), the constant ``n x 2^L - n x 2^(L + 66) - d`` and ``Y`` are reduced by two
3:2 levels to the compound adder's two operands, beside the FMA operands
(a multiplexer). The compound adder's ``r`` and ``r + 1`` give the magnitude
``r + 1`` (result not negative) or ``~r`` (negative), and the two
anticipators work as for an FMA subtraction; the result sign is the sign of
the sum. With the aligner's sticky bit (narrow path only: addend bits below
the field, a value ``t`` in (0, 1) field units) the exact sum is ``D + t``
(added addend) or ``D - t`` (subtracted); ``D`` is then not zero and has the
sign of ``S`` (\|C\| < 2^-36 <= \|S\|), and when ``t`` lies towards zero
(``toward``: sign of ``D`` differs from the direction of ``t``) the
magnitude is ``|D| - 1`` plus the sticky bit: ``r`` for ``D > 0``,
``~(r + 1)`` for ``D < 0``, with the other anticipator (that of ``r``, or of
``r + 1``), so that the count is again exact or one short. Otherwise it is
``|D|`` plus the sticky bit. Every value in the open interval between two
field units rounds alike, since the round bit of every such result is at
least one field unit (2^-59). For ``S = 0`` (``ogv_fma_dot_zero``, an input
of the adder) ``toward`` is off and the exact ``|D|`` is kept, whose result
the addend pass replaces. Normalizer, limit, rounder and flags are the FP32 ones; the
normalizer limit is that of FP32 from the field's top exponent (59, or the
addend's exponent when it stays at the top).

Narrow path: see Narrow path above for its field (119 bits, the FDOT4
field being the larger of the two) and widths; its PREC 24 rounder takes the
26-bit normalizer output and the sticky bit.

Special cases (S1, ``ogv_fma_dot_fmt``): the table of the programming model
is decided per half from the classes of the eight FP8 operands and the
addend, and passed to the rounder as ``spec`` (qNaN, infinity, zero) with NV.
A NaN (E4M3 ``S.1111.111``, E5M2 exponent 31 with a non-zero fraction) or
an ``inf x 0`` or an ``inf - inf`` among the infinite terms gives qNaN; an
E5M2 signaling NaN (fraction ``01``) or a signaling NaN addend, ``inf x 0``
and ``inf - inf`` raise NV. Infinite terms of one sign give that infinity.
Four zero products and a zero addend give the signed-zero rule (one common
sign, else +0 or -0 in RDN); a cancellation to zero gives +0, or -0 in RDN,
from the datapath as for an FMA.

Residue checks of the FDOT4 blocks (``ogv_fma_res_dot``, one per path;
identities mod 15, 2^4 = 1):

=== ================= ===== ====================================================
#   block             stage identity checked
=== ================= ===== ====================================================
0   FP8 operand       S2    res(multiplicand half) = sum over m of
    fields                  res(raw_m) x 2^(6m + f) for a and for the Booth
                            digits' value of b, with ``raw`` the element's
                            {hidden, fraction} from the raw operand and ``f``
                            1 for E5M2 (0 for E4M3); replaces the a and b
                            identities of the formatter check for FDOT4 beats
                            (the addend's is unchanged)
3   FP8 products      S4    sum over m of res(P_m) = sum over m of res(Ma_m) x
                            res(Mb_m): the products of the 8-bit adders against
                            the element operands of the array (2^12 = 1)
3   fixed-point sum   S4    res(R1) + res(R2) = sum over k of res(t_k), with
                            ``t_k = rot(res(P_k), e_k)`` for a positive and
                            ``3 - rot(res(P_k), e_k)`` for a negative product
                            (2^66 - 1 = 3 mod 15)
4   adder             S5    res(mag) = res(X) + res(Y) + 1 (not negative) or
                            -(res(X) + res(Y)) - 1 (negative), one less with
                            ``toward`` (res(X) + res(Y), or -(res(X) +
                            res(Y)) - 2), res(X) = 2^L x (res(R1) + res(R2))
                            + (2^L - 2^(L + 66)) n - d (wide: 2^3 (res(R1) +
                            res(R2)) + 6n - d; narrow: 2^1 (...) + 9n - d),
                            res(Y) = res(C) or -res(C) - 1
=== ================= ===== ====================================================

The FP8 product and fixed-point sum checks replace the multiplier check for
FDOT4 beats and report in the multiplier's slot (block BLK_MUL of the
sub-datapath): both compare in S4 on the same beat, so one beat gives at
most one report; an injection into that slot flips the observed residue of
both. The FDOT4 adder identity replaces the FMA adder identity in slot 4
(BLK_ADD) for FDOT4 beats. The aligner, anticipator, normalizer and rounder
checks are unchanged. A check is active for exactly one kind of beat in a
cycle, so the slot's error and injection timing is that of the FMA checks.
Not covered: the FP8 exponents and the shift amounts ``e`` (as the FMA's
exponent paths), the special cases, the ``S = 0`` detection and the addend
pass-through.


Simulation model
----------------

Every multi-level structure is written so that each level is a signal of
its own and each level is a word-wide expression: the prefix levels of
``ogv_fp_add_pp`` (generate block per level), the rows of every 3:2 level of
``ogv_fma_csa_tree`` (unpacked array per level), the partial-product rows
(unpacked array); the Booth digit bits and the split-mode negation bits are
gathered or placed by a loop that is wiring only, followed by word-wide
logic. A level held as one row of a two-dimensional packed array and written
bit by bit is a circular dependency for Verilator (UNOPTFLAT) and yields
bit-by-bit C++ code; the lane has none.

Measured on ``ogv_top`` CONFIG 0 (Verilator 5.052, two compile jobs on a
shared eight-core machine, so the times depend on its load)::

  verilator --cc --build -j 2 --assert --x-assign unique --x-initial unique \
    -Wno-fatal --top-module ogv_top -GCONFIG=0 -f rtl/ogv_top.f -Mdir DIR

and the same with ``--vpi --public-flat-rw`` (the options the cocotb runner
adds for the top-level tests):

========================== ========= ======== ========================= ======== =======
options                    C++ files C++ (MB) of which ``ogv_fma_lane`` wall (s) CPU (s)
========================== ========= ======== ========================= ======== =======
as above                   69        35.0     19 files, 22.6 MB         119      180
``--vpi --public-flat-rw`` 133       75.2     26 files, 36.3 MB         268      471
========================== ========= ======== ========================= ======== =======

The wall times were taken at a machine load of eight to nine; an earlier run
of the same builds at loads of 8 and 14 took 124 s and 371 s. No UNOPTFLAT
warning is reported.

The largest remaining part of the lane model is its ten leading-zero
counters (``ogv_lzc``: one per anticipator, one per unpacker), whose tree has
one generate block per node: verilated alone with ``--vpi
--public-flat-rw``, a 163-bit ``ogv_lzc`` gives 0.76 MB of C++ and the
whole lane 7.3 MB.

The lane testbench (``python dv/tests/fma_lane/run.py``, CI mode: 620,603
element triples, 0 mismatches) took 125 s: build 52 s, simulation 72 s. With
the residue checkers: 624,923 triples, 0 mismatches, 0 residue checker
errors, 115 s (build 49 s, simulation 66 s). With the normalizer and 32-bit
rounder checks compared in S6 (RTL of commit 7d3550e) and again with the S1
exponent adders (commit 9292a39): 624,923 triples, 0 mismatches, 0 residue
checker errors, 0 protocol errors (``--jobs 1``; 699 s and 1,813 s on the
shared machine at a load of 12 to 34).

Residue checking
----------------

Every base block of both paths has mod-15 residue generation on its inputs
and outputs and a checker of its own (architecture, section 6; "SIMD Multi
Format Floating-Point Unit on the IBM z15", section IV). Residues are formed
by the common cell ``ogv_residue15``; the arithmetic on residues is in
``ogv_fpu_pkg`` (``res_add``, ``res_sub``, ``res_neg`` as the complement,
``res_rot`` and ``res_rotr`` as rotations, ``res_mul``, ``res_eq`` with 15 and
0 equal). Since 2^4 = 1 mod 15, a shift by k multiplies a residue by
2^(k mod 4), a left rotation of its four bits by k mod 4; the residue of a
concatenation {x, y} with y of n bits is res(x) * 2^n + res(y). The checks
cover the bits a block shifts out or rounds away, so a correct block never
mismatches, for any operands, format or rounding mode.

``ogv_fma_res_path #(PREC)`` holds the generators and checkers of one path
(one instance per path); ``ogv_fma_res_mulop`` forms the multiplier operand
residues of both paths from the shared array's operands; the rounder's check
is inside ``ogv_fp_round`` (rounder chapter); ``ogv_fma_res_ctl`` holds the
injection and joins the checkers' errors to the beat. ``ogv_fp_res_chk`` is
the checker: it compares a residue predicted from the block's inputs with
the residue generated from its outputs while its enable is high (the stage's
valid bit and the path in use), and registers the mismatch.

Identities, with res(x) the residue of x read as an unsigned integer (the
checkers of a path are numbered as ``ogv_pkg::fma_chk_block`` gives them):

=== ============== ===== ========================================================
#   block          stage identity checked
=== ============== ===== ========================================================
0   formatter      S2    res(op) = res(raw) * 2^(f + n) for a, b and c: raw is
                         {hidden bit, fraction} of the element (0 for infinity
                         and NaN), f the place of the format in the path's frame
                         (PREC - format precision; 24 - precision for a and b of
                         a split-mode wide path), n the subnormal normalization
                         shift (``nsh_*_o`` of the formatter, mod 4). op is the
                         multiplicand field of this path's element, the value
                         the Booth digits encode (sum of d_j * 4^j, so the
                         recoder is checked too) and the addend significand
1   aligner (1)    S3    res(coarse) = res(sig_c) * 2^WF: the first stage's
                         shift by a multiple of 16 keeps the residue and nothing
                         leaves the WF + PREC bit vector
2   aligner (2)    S4    res(add) * 2^PREC + res(ext) = res(coarse) * 2^(-s):
                         s is the second stage's shift (mod 4), ext the bits
                         shifted below the field (the sticky extension). The
                         aligner checks are off for a far addend (only a sticky
                         bit is left)
3   multiplier     S4    res(prod) = res(mcand) * res(mplier); in split mode per
                         product: the wide path's low product sits 58 bits up in
                         its field (* 2^58 = * 4), the narrow path's high
                         product uses the high operand halves. 2^32 = 1 mod 15,
                         so the suppressed partial-product halves leave each
                         32-bit product's residue exact
4   adder          S5    addition res(mag) = res(prod) + res(add); subtraction
                         res(prod) - res(add) (the +1 of the end-around form
                         included), minus 1 when the aligner's sticky bit left
                         the +1 out, res(add) - res(prod) for a larger addend
                         (the complement ~r)
5   LZA            S5    not a residue: the anticipated shift, unless limited
                         by emin, leaves the leading one of a non-zero
                         magnitude in the top two bits of the normalizer output
                         (count exact or one less)
6   normalizer     S5/S6 res(sig) * 2^(WF + 1) + res(drop) = res(mag) * 2^shift:
                         drop is every bit below the output (the sticky bits);
                         S5 forms the residue of each 16-bit group of {sig,
                         drop} and the prediction, S6 sums the registered group
                         residues (2^16 = 1 mod 15) and compares
7   rounder        S5/S6 in ``ogv_fp_round``: the rounded significand, the bits
                         dropped by the denormalizing shift and by the rounding
                         against the input significand and the increment;
                         compared in S6 (32-bit rounders: on their S5 operands,
                         registered)
=== ============== ===== ========================================================

The formatter's checker compares three residue pairs (a, b, c) and reports one
error. The adder, LZA and normalizer checks apply to beats without a special
result: the datapath value of an infinity or NaN operand is a zero
significand that does not meet the adder's input contract and is discarded.
The narrow path's checkers are off for FP64 (the path is idle); the 32-bit
rounders check the 32-bit and 16-bit formats (their S5 rounding, compared in
S6), the PREC 53 rounder FP64 (its S6 rounding, compared in S7), and both
report as checker 7 of the wide path. Both can compare in one cycle (an FP64
beat in S7 and a 32-bit beat behind it in S6): their errors then share the
one report of that cycle, and a flip offered to checker 7 goes to the FP64
check only, so that one injection gives one error.

Timing: the checkers read the stage registers the datapath already has and
their own prediction registers (loaded with the stage valid bit), and each
registers its mismatch: no datapath register moves and no residue logic sits
on a datapath path, so the stage latencies and the dependent-issue figures do
not change. The normalizer's and the 32-bit rounders' outputs exist only
after the S5 shift; a residue tree and a comparison behind that shift in the
same cycle left S5 without its timing margin (Timing, above), so these checks
register their operands at the end of S5 (normalizer: the 14 or 7 residues
of the 16-bit groups of its output and its prediction; rounders: the operands
of the rounder chapter's Registered check) and compare in S6, gated by a
registered copy of their S5 enable. A checker's error is visible one cycle
after the stage it compares in (``chk_err_o``): formatter at S3, aligner
first stage at S4, multiplier and aligner second stage at S5, adder and LZA
at S6, normalizer and the 32-bit rounders at S7, the cycle the beat's
``res_o`` is out, and the FP64 rounder at S8, one cycle after its beat's
``res_o`` (it was S7 while it compared in S6). ``ogv_fma_res_ctl`` carries
the earlier errors down with the beat (data registers loaded with the stage
valid bit) so that ``res_err_o`` comes with the beat's ``res_o``; the S7
errors join it there directly, and the FP64 rounder's S7 comparison joins it
combinationally in ``ogv_fma_lane_rnd`` (its latest arrival at ``res_err_o``
is in the Stage blocks table), so the lane's latencies and the completion's
timing are unchanged: an FP64 beat with a rounder error still completes with
its machine check. The safety manager receives that checker's report one
cycle later than before; the architecture's fault latency (8 cycles from the
checker to the fault outputs) is measured again at the top level
(Verification).

Not covered by a residue: the exponent paths, signs, classes and special
results; the aligner for a far addend (only its sticky bit is left); the
adder, LZA and normalizer for beats with a special result; the rounder's
exponent rounding, overflow selection and packing; the early-result and
result multiplexers after the rounders; the pipe's operand and hold
registers. The LZA check is a position check, not a residue: it catches an
anticipation that falls more than one place short, not one that is one place
short (which the rounder corrects by design).

Planted faults: each applied to a copy of the repository (never to the
product), then ``python dv/tests/fma_lane/run.py --quick`` on the copy
(42,923 element triples; the lane bench counts result mismatches and residue
checker errors):

=========================================== ============ ================
planted fault                               mismatches   residue errors
=========================================== ============ ================
adder: end-around +1 also with the sticky   505          3,684
bit (``carry_in = eff_sub_i``)
normalizer: output bit 3 stuck at 0         4,756        15,166
multiplier: the +1 of negative high rows    8,549        36,328
dropped in split mode (``neg_bits``)
aligner: addend field bit 7 stuck at 1      13,403       40,261
rounder: dropped bits kept in the           0            12,839
unincremented significand (not visible in
the packed result, seen by the check)
multiplier: split-mode carry kill one bit   0            0
lower (by reasoning the carry into that
bit is always 0 in split mode: equivalent)
=========================================== ============ ================

Injection: ``inj_i.valid`` (one cycle) arms the flip for checker
(``inj_i.block``, ``inj_i.sub``); a later request replaces one not yet
applied. The checker applies it at its next enabled check (it flips bit 0 of
the observed residue, which always mismatches) and disarms it, so exactly one
mismatch is reported. Block codes that are not FMA checkers (divide,
convert) arm nothing in the lane. For the rounder of the wide path the flip
goes to the rounder in use (the PREC 24 rounder's check of a 32-bit or
16-bit beat in S6, the PREC 53 rounder's of an FP64 beat in S7; the FP64 one
when both compare in a cycle).

Verification
------------

The lane is tested against softfloatpy (FP64, FP32, FP16 and the widening
forms) and an exact-arithmetic model (BF16) by the lane testbench described
in the FMA lane test plan. The FDOT4 mode is driven by the bench's
``test_lane_fdot4`` (FMA lane test plan, FDOT4), whose expected values come
from the FP8 part of the reference model (``fdot4_ref`` in
``dv/model/fp8.py``, written from the programming model and checked by its
self-test ``dv/model/test_fp8.py``). On the RTL of c595673 it passes with
no mismatch, no early-result or protocol error and no residue checker
error in CI mode (``python dv/tests/fma_lane/run.py``: 3,574 to 3,576
FDOT4 elements per format pair) and in the long run (``run.py --full``:
every operand byte pair and 100,000 random beats per format pair, 166,436
elements per format pair); both runs simulated the FDOT4 test module
alone. The existing tests of the bench pass with the FDOT4 logic in the lane (FDOT4
control low) and the narrow path in the wide geometry. Lint (Verilator ``-Wall`` with ``lint/*.vlt``,
slang) of ``ogv_top`` in both configurations and the Yosys elaboration check
(``read_slang``, ``hierarchy; proc; check -assert``: no latch, loop, undriven
or multiply driven net) of ``ogv_fma_lane`` alone are clean. Synthesis timing
is in the timing section above. The lane testbench runs with every residue
checker of both paths in and fails on any checker error (``chk_err_o``) and
on a ``res_err_o`` beat; its injection input is tied off (injection is tested
at the top level).

Narrow path, stage blocks and the FP64 rounder's check in S7. The lane
bench in CI mode (``python dv/tests/fma_lane/run.py``) passed on the RTL of
2a76076 (narrow path) and of 3d50ada (stage blocks): 625,621 FMA element
triples (FP64 101,259, FP32 106,968, FP16 104,224, BF16 104,056, widening
FP16 104,596 and BF16 104,518) and 14,298 FDOT4 elements (3,574 to 3,576
per format pair), 0 mismatches, 0 early-result mismatches, 0 protocol
errors, 0 residue checker errors. The first run of the narrow path found 39
residue checker errors (adder and normalizer of the narrow path, results
correct) on FDOT4 beats whose sum is zero after an addend that left the
sticky bit: the adder then formed ``|D| - 1`` from ``D = 0``; the
``toward`` case is now off for a zero sum (``dot_zero_i``). On the RTL of
ff812e3 the long run (``run.py --full --jobs 1``: every operand byte pair
and 100,000 random beats per FP8 format pair) passed: 166,436 FDOT4
elements per format pair (665,744 in all) and 658,261 FMA element triples
(FP32 139,608 with the FP32 beats beside FDOT4), 0 mismatches, 0
early-result mismatches, 0 protocol errors, 0 residue checker errors
(2,881 s). Top level, CONFIG 1 (``python
dv/tests/top/run.py --config 1 --tests test_residue_fault,test_fma_fp64,
test_lane_compare,test_fma_fp32,test_fma_fp16_bf16,test_fma_widen --jobs
1``, seed 12): all six pass; ``test_residue_fault`` measures 34 fault
latencies from the stage its table names for the checker (S6 for every
rounder), 33 at +2 cycles to ``fault_level_o`` and +4 to ``irq_fault_o``,
and the FP64 rounder's at +3 and +5 (its compare is now in S7; within the
8-cycle limit); the FP64 rounder's injection completes the FMA with a
machine check as before. ``test_perf_fma_latency`` in CONFIG 1 (the same build,
``--reuse-build``): dependent chains of 6 cycles for FP32, FP16 and BF16 and
7 for FP64 (the targets are set at CONFIG 0). CONFIG 0 was not run (its
build did not finish on the shared machine in the time available). Formal (``dv/formal``: ``fma_align`` p53 and
p24, ``fma_res_far`` p53 and p24, ``eqy_m01`` p53 and p24) proved on the
RTL of 2a76076; the later commits do not change the files these tasks
read. The Yosys elaboration check (``read_slang``; ``hierarchy; proc;
check -assert``) of ``ogv_fma_lane`` alone passed on the RTL of ff812e3.
