Misc and convert pipe (``misc``)
================================

The misc and convert pipe executes the MISC class of the programming model:
compare (FEQ, FLT, FLE), minimum and maximum (MIN, MAX), classify (CLASS),
sign injection (SGNJ, SGNJN, SGNJX), scalar broadcast (MVVF), register move
(MVVV), element-to-response move (MVFS) and conversions (CVT) among FP64,
FP32, FP16 and BF16, to and from int32, uint32, int64 and uint64, and between
FP8 (E4M3, E5M2) and FP32, FP16 and BF16. Every
rounded convert result goes through the shared single-rounding rounder
``ogv_fp_round`` (rounder chapter). The pipe has one instruction queue, one
client of the VRF shared read port, one scoreboard client, one writer of the
writeback network and one completion port.

Files: ``rtl/misc/misc.f`` (design), ``rtl/misc/misc_chk.f`` (bound checker,
simulation only).

Structure
---------

==================== ========================================================
Module               Function
==================== ========================================================
``ogv_misc``         unit: instruction queue, read sequencer, operand
                     registers, spread network, lanes, converters, gather
                     and tail merge, result queue, write and completion
``ogv_misc_lane``    short operations of one 64-bit lane word (one FP64, two
                     FP32 or four FP16/BF16 elements), combinational
``ogv_misc_elem``    short operations of one element of 64, 32 or 16 bits
``ogv_misc_cvt``     converter core of one lane: two conversion slots
                     (``ogv_misc_cvt_slot``: unpack, shift and rounding
                     stages, residue checkers; FP8 unpacker
                     ``ogv_misc_fp8_unpack``), ``CVT_LAT`` pipeline stages
``ogv_misc_pkg``     latencies, conversion geometry, step and pass records
``ogv_misc_chk``     bound checker of the unit's handshakes
==================== ========================================================

Operation semantics
-------------------

``a`` is the VS1 element, or the scalar when VSCALAR is set (MVVF: always the
scalar); ``b`` is the VS2 element; SEW is the element width and FMT its FP
format (for every MISC function except CVT, FMT must match SEW). Results are
written to the elements below VL of the destination group; elements at index
VL or above keep their old values.

- MIN, MAX: IEEE 754-2019 minimumNumber and maximumNumber of ``b`` and
  ``a``. A NaN operand (quiet or signaling) loses to a number; when both are
  NaN the result is the positive canonical quiet NaN of FMT. -0 is below +0.
  NV is raised when either operand is a signaling NaN; no other flag. When
  the two operands are equal numbers (same encoding) the result is ``b``.
- SGNJ, SGNJN, SGNJX: the bits of ``b`` with the sign bit replaced by the
  sign of ``a``, by its inverse, or by the exclusive or of both signs. No
  flags; NaNs are not canonicalized.
- FEQ (quiet), FLT, FLE (signaling): the element is all ones (SEW bits) when
  ``b == a``, ``b < a`` or ``b <= a`` holds, else zero. A NaN operand makes
  the relation false. FEQ raises NV only for a signaling NaN operand; FLT and
  FLE raise NV for any NaN operand. -0 equals +0.
- CLASS: a 10-bit mask of ``b`` with exactly one bit set, zero-extended to
  SEW: bit 0 -inf, 1 negative normal, 2 negative subnormal, 3 -0, 4 +0,
  5 positive subnormal, 6 positive normal, 7 +inf, 8 signaling NaN, 9 quiet
  NaN. No flags.
- MVVF: every element below VL is the scalar (its low SEW bits). No flags.
- MVVV: the element is ``b``, bit for bit. No flags.
- MVFS: reads beat 0 of VS2 whatever VL is (also when VL is 0) and writes
  no register; the OK response's RESULT field is element 0 of VS2 (its low
  SEW bits), zero-extended to 64 bits. No flags.
- CVT: convert every element below VL of VS2 from STYPE to DTYPE, as below.

Conversion semantics
~~~~~~~~~~~~~~~~~~~~

STYPE and DTYPE are element types (0 FP64, 1 FP32, 2 FP16, 3 BF16, 4 int32,
5 uint32, 6 int64, 7 uint64); SEW is the width of STYPE, and FMT is not
used. Every pair of types is a command except integer to integer.

- The conversion is rounded once with the instruction's resolved rounding
  mode (FP to FP, integer to FP), through ``ogv_fp_round``: the source is
  exact in the rounder's input, the rounder denormalizes before rounding
  and rounds once. Tininess is detected after rounding; UF is raised when
  the result is tiny and inexact; overflow gives infinity or the largest
  finite number per rounding mode with OF and NX; NX on any inexact result.
- A NaN result is the positive canonical quiet NaN of DTYPE (FP64
  ``0x7FF8000000000000``, FP32 ``0x7FC00000``, FP16 ``0x7E00``, BF16
  ``0x7FC0``); NV is raised when the source is a signaling NaN. A zero or an
  infinity converts to the zero or infinity of the same sign without flags.
  A conversion between equal FP types returns the source unchanged except
  for NaNs, which are canonicalized as above.
- Integer to FP: the signed or unsigned integer value, rounded once; an
  integer zero gives +0. Only NX and, for an integer beyond the range of the
  destination format (e.g. int64 to FP16), OF are raised.
- FP to integer: rounded to an integer with the instruction's rounding mode,
  then saturated: NaN and positive overflow give the largest value of the
  type, negative overflow the smallest (0 for unsigned), with NV; an inexact
  in-range result raises NX. Overflow is decided on the rounded value: for
  int32 the range is ``[-2^31, 2^31 - 1]``, uint32 ``[0, 2^32 - 1]``, int64
  ``[-2^63, 2^63 - 1]``, uint64 ``[0, 2^64 - 1]``; +inf is positive overflow
  and -inf negative overflow. A negative source that rounds to zero is in
  range for an unsigned type (result 0, NX when inexact). This is Berkeley
  SoftFloat's RISC-V specialization.

Destination group and legality
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A convert reads elements of the source width ``sw`` (= SEW) and writes
elements of the destination width ``dw``; VL counts elements. The source
group is LMUL registers; the destination group is ``max(1, LMUL x dw /
SEW)`` registers, and VD must be aligned to it. A destination group of more
than 8 registers is illegal (e.g. LMUL 8 with a 16-bit source and a 32-bit
destination). When ``dw != sw`` the destination group must not overlap the
source group (the two groups overlap when VD and VS2 fall in the same
aligned group of the larger size); an overlapping convert of equal widths
is legal. VD is not checked for MVFS, which writes no register (the
register groups checked are those written or read). The decoder sets
``src_beats = ceil(VL x sw / BEAT)`` and
``dst_beats = ceil(VL x dw / BEAT)``; for MVFS ``src_beats = 1`` and no
destination beat.

FP8 conversions
~~~~~~~~~~~~~~~

CVT with the command bit F8CVT converts between an FP8 format (E4M3 or
E5M2, chosen by F8A: 0 E4M3, 1 E5M2) and FP32, FP16 or BF16. The FP8 side's
type field is zero; the other names the FP32, FP16 or BF16 side:

========= ====== ====== ===== =================================================
direction STYPE  DTYPE  SEW   destination group
========= ====== ====== ===== =================================================
widening  0      1/2/3  8     ``max(1, LMUL x dw / 8)`` registers, dw 32 or 16
narrowing 1/2/3  0      32/16 ``max(1, LMUL x 8 / SEW)`` registers
========= ====== ====== ===== =================================================

Illegal: F8CVT with both type fields non-zero, with FP64 or an integer type
on the other side, or with a SEW that does not match the source; SAT with a
widening conversion; F8A, SAT or F8CVT set on a MISC function other than
CVT (F8A with F8CVT only). The overlap and group rules of CVT apply with the
widths above. VL counts elements; ``src_beats = ceil(VL x sw / BEAT)``,
``dst_beats = ceil(VL x dw / BEAT)``.

Semantics (one NaN policy and tininess rule as for every conversion):

- Widening is exact: every E4M3 and E5M2 value, subnormals included, is
  representable in FP32, FP16 and BF16 (E4M3 spans 2^-9 to 448, E5M2 2^-16
  to 57,344). Zeros and the E5M2 infinities keep their sign; a NaN gives the
  canonical NaN of DTYPE, with NV for an E5M2 signaling NaN
  (``S.11111.01``). The E4M3 NaN (``S.1111.111``) is quiet. No other flag.
- Narrowing rounds once in the instruction's rounding mode (all five),
  through ``ogv_fp_round`` with the FP8 format's precision (4 or 3 bits) and
  exponent range: the rounder denormalizes first, so a result in the FP8
  subnormal range is rounded once; tininess after rounding, UF when tiny and
  inexact, NX when inexact.
- Overflow, SAT = 0: E5M2 follows IEEE 754 (infinity in RNE, RMM and toward
  the sign's infinity; the largest finite value 57,344 toward zero and away
  from it), OF and NX. E4M3 has no infinity: a result that IEEE 754 rounding
  to a format with E4M3's finite range and an infinity would make infinite
  is the E4M3 NaN ``0x7F`` (OF and NX); otherwise the largest finite value
  448 (OF and NX).
- Overflow, SAT = 1 (OFP8 saturation mode): the largest finite value of the
  sign, 448 or 57,344, with OF and NX, in every rounding mode.
- A source infinity: SAT = 0, the E5M2 infinity of its sign (no flag) or the
  E4M3 NaN with NV; SAT = 1, the largest finite value of its sign, no flag.
- A source NaN gives the canonical FP8 NaN (E4M3 ``0x7F``, E5M2 ``0x7E``),
  with NV for a signaling NaN. Zeros keep their sign.

Where the rules above leave a choice, the unit does this:

- The E4M3 NaN of an overflow (SAT = 0, a mode that IEEE 754 makes
  infinite) and of a source infinity is the canonical ``0x7F`` whatever the
  sign, as every NaN result of the unit is the positive canonical NaN.
- OF on an E4M3 overflow: the value rounded with unbounded exponent and E4M3
  precision exceeds 448 (it would be ``S.1111.111`` or above); a value that
  rounds to 448 (in RNE: below 464, and 464 itself, a tie to the even 448)
  is not an overflow.
- Underflow: the tininess and UF rules are those of every conversion
  (tininess after rounding, with the FP8 format's emin, -6 for E4M3, -14 for
  E5M2); SAT does not change them.
- F8CVT with both type fields zero (FP8 on both sides) is illegal (the other
  side would be FP64).

Expected values: the reference model decodes FP8 and converts in round to
nearest with ml-dtypes (``float8_e4m3fn``, ``float8_e5m2``) and forms the
other modes and the saturation from its exact arithmetic, rounded once.

FP8 datapath
~~~~~~~~~~~~

FP8 conversions run in the converter core of every lane with the same
stages and latency as every other conversion (``CVT_LAT = 3``, Latency):

- Widening (FP8 source): stage 1 unpacks the FP8 byte with
  ``ogv_misc_fp8_unpack`` beside ``ogv_fp_unpack`` (normalized significand
  with a leading-zero count of at most three fraction bits, unbiased
  exponent, class: E4M3 ``S.1111.111`` quiet NaN and no infinity, E5M2 IEEE
  754); the stage-1 registers take the FP8 unpacker's outputs. Stage 3
  rounds to FP32, FP16 or BF16 with ``ogv_fp_round``, which is exact here
  (no flag); zeros, infinities and NaNs use its ``spec_i`` override (NV for
  an E5M2 signaling NaN). An E5M2 subnormal converted to FP16 is an FP16
  subnormal, denormalized by the rounder.
- Narrowing (FP8 destination): stage 1 unpacks the FP32, FP16 or BF16
  source with ``ogv_fp_unpack``; stage 3 rounds once with ``ogv_fp_round``
  built with ``FP8 = 1`` and its ``f8_i`` set (rounder chapter, FP8
  results): E4M3 or E5M2 precision (4 or 3 bits), bias, emin and emax, so
  that the rounder denormalizes below the FP8 emin before its one rounding;
  packing, overflow (E4M3: the ``S.1111.111`` code is an overflow), the
  E4M3 NaN and the saturation are the rounder's. NV for a source infinity
  to E4M3 without SAT comes from the slot's special-case decode with the
  ``spec_i`` override.

Both slots of a lane carry FP8 conversions (slot 0 with its PREC 53
rounder, slot 1 with its PREC 24 rounder; both handle the FP8 formats).

Passes and element positions (sequencer and spread and gather network,
below): every FP8 conversion converts two elements per lane per cycle.

========================= ============ ========================================
conversion                passes       converter slots of lane l
========================= ============ ========================================
FP8 to FP32 (r = 4)       1 per        bytes 2 c, 2 c + 1 of source beat
                          destination  ``j / 4`` (``c = (j mod 4) x NLANES +
                          beat         l``); results are the lane word
FP8 to FP16, BF16 (r = 2) 2 per        pass k: bytes ``4 c + 2 k``, ``4 c + 2
                          destination  k + 1`` of source beat ``j / 2`` (``c =
                          beat         (j mod 2) x NLANES + l``); results are
                                       bits ``[32 k +: 32]`` of the lane word
FP32 to FP8 (r = 4)       1 per source pass k: the lane word of source beat
                          beat, up to  ``4 j + k``; its two bytes go to
                          4 per        destination bits ``[k x BEAT / 4 + 16
                          destination  l +: 16]``
                          beat
FP16, BF16 to FP8 (r = 2) 2 per source pass k: elements ``2 (k mod 2)``, ``2 (k
                          beat, up to  mod 2) + 1`` of the lane word of source
                          4 per        beat ``2 j + k / 2``; their two bytes
                          destination  go to destination bits ``[(k / 2) x
                          beat         BEAT / 2 + 32 l + 16 (k mod 2) +: 16]``
========================= ============ ========================================

A 16-bit source beat of a narrowing conversion is read twice (its read
event with the second read), as for FP16 to FP16; a widening source beat
is read by every pass that uses it, its event with the last. The tail merge
works at byte granularity (``keep``: one bit per byte of the beat), so a
partial last beat of FP8 elements keeps every byte at or above ``VL``.

Residue checks: the rounder checker (k = 0, block 7) checks every active
FP8 conversion of its slot, widening and narrowing (an FP or FP8
destination), with the identity and the injection of every other rounding
(Residue checking); its position and mask are the FP8 format's. The FP8
unpacker, like ``ogv_fp_unpack``, has no residue check, and the FP8
packing, overflow, NaN and saturation multiplexers are not covered (as the
rounder's packing for every format).


Converter core ``ogv_misc_cvt``
-------------------------------

One instance per lane. Ports (fixed):

================ ===== ========================================================
port             dir   meaning
================ ===== ========================================================
clk, rst_ni      in    clock, synchronous active-low reset
in_valid_i       in    one conversion (pair) per cycle, fully pipelined
stype_i          in    ``ogv_pkg::elem_type_e``: source type
dtype_i          in    ``ogv_pkg::elem_type_e``: destination type
rm_i             in    ``ogv_pkg::rm_e``: resolved mode (never RM_DYN)
f8_i             in    ``ogv_misc_pkg::cvt_f8_t`` {en, fmt, sat}: with ``en``
                       the type field that is ``TYP_FP64`` names an FP8 side of
                       format ``fmt`` (``ogv_pkg::fp8_fmt_e``); ``sat``: a
                       conversion to FP8 saturates (programming model, FP8
                       conversions)
act_i            in    [2] active slots
src_i            in    [64] source slots
out_valid_o      out   ``in_valid_i`` delayed by ``ogv_misc_pkg::CVT_LAT``
                       cycles
res_o            out   [64] result slots
flags_o          out   ``ogv_pkg::flags_t [1:0]``: flags per slot
inj_i            in    ``ogv_pkg::res_inj_t``: residue injection request of this
                       lane (valid one cycle; block BLK_CVT, BLK_CVT_NORM or
                       BLK_CVT_INT, sub = slot; see Residue checking)
res_err_o        out   [2] per slot: a residue check of the conversion on
                       ``res_o`` mismatched (only with ``out_valid_o``)
chk_err_o        out   [6] registered error of checker k of slot s at index
                       3 s + k, the cycle after ``out_valid_o`` (the report)
================ ===== ========================================================

``CVT_LAT = 3``: the inputs of cycle t give ``out_valid_o``, ``res_o`` and
``flags_o`` in cycle t + 3 (stage 1: unpack or integer magnitude; stage 2:
normalization shift of an integer source, or the integer alignment shift of
an FP-to-integer conversion; stage 3: ``ogv_fp_round`` or the integer
increment and saturation; every stage ends in a register). The stage
registers are datapath registers with enables and no reset; only the valid
bits, the armed residue injection and the checkers' error registers are
reset. ``stype_i``, ``dtype_i``, ``rm_i`` and ``act_i`` travel with
their conversion, so consecutive cycles may carry different types.

Packing: slot 0 holds a 64-bit type (FP64, int64, uint64) in the whole word,
a 32-bit type (FP32, int32, uint32) in bits [31:0], a 16-bit type (FP16,
BF16) in bits [15:0], an FP8 element in bits [7:0]. Slot 1 is used only
when neither side is a 64-bit type (an FP8 side is 8 bits): it is bits
[63:32] with the same packing inside ([47:32] for 16-bit types, [39:32]
for FP8). With ``f8_i.en`` the pairs are FP8 to FP32, FP16 or BF16
(``stype_i = TYP_FP64``) and FP32, FP16 or BF16 to FP8 (``dtype_i =
TYP_FP64``); other pairs with ``f8_i.en`` are illegal commands that never
reach the core (their result is not specified). With ``f8_i.en`` clear,
``f8_i.fmt`` and ``f8_i.sat`` are ignored. Bits of a slot above its element are ignored on input and
zero on output. An inactive slot gives zero result and flags. Result: the
conversion rounded once with rm_i (FP to FP, integer to FP), FP to integer
rounded with rm_i and saturated per the programming model (NaN and positive
overflow give the largest value of the type, negative overflow the smallest,
0 for unsigned, with NV; an inexact in-range result raises NX; this is
SoftFloat's RISC-V behaviour), NaN results the canonical quiet NaN,
tininess after rounding, every rounded result through the shared rounder
ogv_fp_round (rtl/fpu_common: denormalize before rounding, one rounding).
When slot 1 is not used (a 64-bit type on either side) its result and flags
are zero whatever ``act_i[1]`` is.

Datapaths: slot 0 has a PREC 53 unpacker and rounder and a 64-bit integer
path; slot 1 a PREC 24 unpacker and rounder and a 32-bit integer path. Each
slot also has an FP8 unpacker, and its rounder is built with the FP8 results
(FP8 conversions, FP8 datapath).

- FP to FP: ``ogv_fp_unpack`` gives the normalized significand and the
  unbiased exponent; the rounder takes ``{significand, 2'b00}`` with the
  source exponent and the destination format. Zero, infinity and NaN sources
  use the rounder's ``spec_i`` override (NaN: canonical NaN, NV for a
  signaling NaN).
- Integer to FP: the magnitude (two's complement negation of a negative
  signed source) is normalized with ``ogv_lzc`` and a left shift; its top
  ``SW`` bits go to the rounder, the rest ORs into ``sticky_i``; the exponent
  is the integer width - 1 - the leading-zero count.
- FP to integer: the significand is placed at the top of an integer-width
  field and shifted right by ``width - 1 - exponent`` (limited so that
  every bit lands below the binary point); the shifted-out bits give the
  guard bit and the sticky bit; the increment uses the rounder's rounding
  decision rule (RNE guard & (sticky | lsb), RMM guard, RUP and RDN guard |
  sticky toward their infinity, RTZ never); the rounded magnitude is compared
  with the type's range, and the result is the negated magnitude for a
  negative source, or the saturation value with NV.

Unit ``ogv_misc``
-----------------

Interfaces:

============ ============================ ========================================
port         type                         use
============ ============================ ========================================
uop_i        ``ogv_uop_if.dst``           MISC uops from issue (its own queue of
                                          ``uq_depth`` entries; ready = not full)
sb           ``ogv_sb_if.client``         written, rd_idle, wr_ok; read events
rd           ``ogv_vrf_rd_if.client``     shared read port client ``SH_MISC``
wr           ``ogv_vrf_wr_if.client``     writer ``WR_MISC`` of the writeback
                                          network (variable latency)
fwd_pend_o   out (+ ``fwd_pend_slot_o``,  result beat pending in the write
             ``fwd_pend_par_o``)          register (to the FMA sequencers)
fwd          ``ogv_fwd_if.src``           that beat one cycle later (to the
                                          FMA operand stages and the LSU's
                                          store-data reader)
cpl          ``ogv_cpl_if.unit``          completion report
ctl          ``ogv_ctl_if.unit``          flush
res_fault    ``ogv_fault_if.src``         residue reports, NLANES x 6 ports
             ``[NLANES * 6]``             (port ``l x 6 + 3 s + k``: lane l,
                                          slot s, checker k; Residue checking)
inject_i     ``inject_t`` (in)            error injection from the register block
============ ============================ ========================================

Read sequencer
~~~~~~~~~~~~~~

The head instruction of the queue is executed destination beat by
destination beat, ``j = 0 .. dst_beats - 1`` (MVFS and an instruction with
no destination beat: one step without a write). Each destination beat is a
list of steps; a step is one shared-port read, or no read (MVVF). The steps
of a beat, in order:

1. Old destination (tail merge): when the beat is the last one and
   ``VL x dw`` is not a multiple of the beat width, beat j of VD, generation
   ``par_vd[j]``. This read is not counted (the scoreboard has no reader for
   it); it waits until that generation is written. The generation cannot be
   reused before the pipe's own write of ``par_vd[j] + 1``: the scoreboard
   keeps this writer pending until its write (issue chapter, Updates), and
   the reuse of ``par_vd[j]`` waits for it. One merge value is held
   at a time: the read waits while the merge value of an earlier beat has
   not left the gather stage.
2. Short operations: ``a`` = beat j of VS1 (when VS1 is read), then ``b`` =
   beat j of VS2 (when VS2 is read). The last read of the beat launches its
   pass; MVVF launches its pass with a step that reads nothing.
3. Converts, one step per pass, each reading one beat of VS2:

   ========================== ========= =======================================
   widths                     passes    source beat of pass k
   ========================== ========= =======================================
   ``dw = sw``, not 16-bit    1         j
   ``dw = sw = 16``           2         j (read twice, elements 2k, 2k + 1 of
                                        every lane word)
   widening ``dw = r x sw``   1         ``j / r`` (r = 2 or 4)
   FP8 to 16 bits (r = 2)     2         ``j / 2`` (elements 2k, 2k + 1 of
                                        every lane word of the destination)
   narrowing ``sw = r x dw``  up to r   ``r x j + k``, for ``r x j + k <
                                        src_beats``
   16 bits to FP8 (r = 2)     up to 4   ``2 j + k / 2``, for ``2 j + k / 2 <
                                        src_beats`` (read twice, elements
                                        ``2 (k mod 2)``, ``2 (k mod 2) + 1``)
   ========================== ========= =======================================

   With F8CVT the FP8 side is 8 bits wide (``sw`` or ``dw`` = 8).

Generations are two bits wide (four per register beat, issue chapter,
Scoreboard state): ``par_vs1``, ``par_vs2`` and ``par_vd`` give two bits per
beat, and read events carry two-bit generations. A read of ``(slot, par)``
is requested only when ``written[slot][par]`` holds (RAW through the VRF
written flags; the generation cannot be reused while the read is pending,
since a counted read keeps its reader count and the tail merge read is
covered as above), and is held until ``gnt``; the
shared port grants a held request within ``SH_WAIT_BOUND = 5`` cycles
(VRF chapter: the round robin's ``NSH = 4`` and one cycle a forced scrub
read may take), so the wait of a read whose beat is written is bounded. A
counted read (VS1, VS2) reports one read event ``(slot, par)`` in the cycle
after its grant (below); a source beat read more than once (widening,
``dw = sw = 16``) reports its event on its last read only, so that its
reader count holds until then. One step is taken per cycle at most.

A step that launches a pass is taken only when the result queue has room
for the beat it completes (a count of queue entries plus beats in flight),
and a short-operation pass only when no convert pass is in flight, so that
results leave the pipe in order.

Registered request
~~~~~~~~~~~~~~~~~~

The shared port's ``req`` and ``slot`` come from a register of the pipe
(architecture chapter, Timing between units), the step register of
``ogv_misc_seq``. Each step goes through two cycles:

1. Decision (cycle D): the sequencer checks the step's conditions above
   (RAW on ``written``, result-queue room, an idle converter, a free merge
   register) on the state of cycle D and, when they hold and the step
   register is empty or empties in D, loads the step (kind, slot,
   generation, pass record) into the step register and advances to the next
   step. The step reserves its result-queue credit, its converter
   occupancy and the merge register at its decision, so that the step
   decided in D + 1 sees the reservation. The last step of an instruction
   pops it from the instruction queue at its decision.
2. Request (cycle D + 1 and later): a read step presents ``req``,
   ``slot`` and ``tag`` (the completion-queue tag of the step's
   instruction, from its pass record) from the step register and holds
   them until ``gnt``; the grant cycle is the take (``fire``): the step
   enters the operand stage (stage 1 registers the read data in the next
   cycle, as before) and the step register empties, so the next step may be
   decided in that same cycle and requested in the next. A step without a read (MVVF, a step of an
   instruction with no destination beat and no read) is taken in D + 1.

The grant feeds only the pipe's own registers: the step register, the
sequencer state, the instruction queue's read pointer, the stage-1 valid bit
and the read-event register. A stream of reads whose beats are written is
therefore requested and granted every cycle while the port is free, as
before: the decision of step n + 1 is made in the grant cycle of step n.
The decision itself uses only the pipe's registers and the scoreboard view
(``written``); the port sees ``req`` from a flop.

Read event: the take of a counted read in cycle T loads a register, which
drives ``sb.evt_valid``, ``evt_slot`` and ``evt_par`` in T + 1. The
scoreboard counts it at the end of T + 1, so the reader count of the read
generation drops, and ``rd_idle`` rises, one cycle later than with an event
in the grant cycle: a younger writer of that beat waiting for it (WAR: an
FMA step writing it, the load path, the divide unit, this pipe's own write
of an in-place instruction) and the generation's reuse at issue are
released one cycle later. The pipe's own in-place write is not delayed by
it (its write check is made in the gather cycle, 2 cycles after the take at
the earliest, and ``rd_idle`` is visible from T + 2). An event presented in a flush cycle
belongs to a take of the cycle before; the scoreboard's flush reset takes
precedence, as for every count. No read event follows a flush cycle (a grant
in a flush cycle takes nothing).

Flush: the flush clears the step register, except a read request presented
and not granted in the flush cycle: the port's hold rule (register file
chapter, Checker) keeps it presented, with its slot, until the VRF grants
it. Such a request is orphaned: its grant takes no data, reports no read
event and advances no state, and the next step is decided no earlier than
that grant (so it is requested in the cycle after it). The port's
``orphan`` is the sequencer's orphan flop (``orphan_q``): 1 from the cycle
after the flush until that grant, 0 otherwise (a request granted in the
flush cycle is not orphaned), so the register file reports no error of an
orphaned read; errors of the other reads it reports once per tag.

The decision cycle is the cost of the cut: a step is granted one cycle after
the cycle in which it could first have been requested. A dependent
instruction's first read is decided in the first cycle its source beat is
written and granted in the next (Latency); a stream of steps loses nothing,
as above.

Spread and gather network
~~~~~~~~~~~~~~~~~~~~~~~~~

There is no crossbar; every lane sees fixed positions of the source beat
and writes fixed positions of the destination beat (BEAT = 64 x NLANES):

- Widening (``dw = r x sw``): source beat ``j / r`` feeds destination beats
  ``r x (j / r) .. r x (j / r) + r - 1``: destination beat j, lane l takes
  source bits ``[(c x 64 / r) +: 64 / r]`` with ``c = (j mod r) x NLANES +
  l``; for 16-bit sources the two elements go to converter slots 0 and 1.
  With r = 2 this is: source beat j feeds destination beats 2j and 2j + 1.
- Narrowing (``sw = r x dw``): source beats ``r x j .. r x j + r - 1`` feed
  destination beat j: pass k converts source beat ``r x j + k`` in every
  lane (each lane its own word) and its lane-l result of ``64 / r`` bits
  goes to destination bits ``[k x BEAT / r + l x 64 / r +: 64 / r]``. With
  r = 2 this is: source beats 2j and 2j + 1 feed destination beat j.
- Equal widths: lane l of the source beat feeds lane l of the destination
  beat (16-bit: pass k handles bits ``[32k +: 32]`` of every lane word).

The gather stage collects the passes of a beat; the last pass completes it.
Elements at or past VL of a partial last beat take the old destination value
(byte granularity: a byte at group bit ``p`` is new when ``p < VL x dw``),
so a write carries whole lane words with all lane enables set. The FP8
conversions' positions are in FP8 conversions (FP8 datapath).

Element index and flags
~~~~~~~~~~~~~~~~~~~~~~~

The element of lane l, element (or slot) e of a pass has index ``base + l x
stride + e``: short operations ``base = j x BEAT / sw``, ``stride = 64 /
sw``; converts with equal widths (not 16-bit) and narrowing ``base = s x
BEAT / sw``, ``stride = 64 / sw`` (s the source beat of the pass); 16-bit
equal widths and FP8 to 16 bits ``base = j x BEAT / 16 + 2k``, ``stride =
4``; 16 bits to FP8 ``base = s x BEAT / 16 + 2 (k mod 2)``, ``stride = 4``;
widening ``base = j x BEAT / dw``, ``stride = 64 / dw``. An element is
active when its index is below VL; inactive elements give no flags. The
instruction's flags are the OR of its active elements' flags. When an active
element raises a flag whose trap is enabled, the completion reports a trap
with cause FP and the lowest such element index. An uncorrectable VRF error
on a counted source read, or on the tail merge read in a lane word that
keeps old bytes (a lane word wholly at or above VL, or partly active), makes
the completion a machine check with cause ECC_UE (it takes precedence over
an FP trap): the merge would otherwise write the damaged bytes under new
check bits. The error bit of the merge read is kept with the merge value and
joins every pass of its beat. A lane word that the beat writes whole keeps
nothing of the old value: an error there makes no machine check (the
register file reports it to the safety manager, as on every read). A residue
mismatch of a convert pass makes it a machine check with cause RESIDUE
(Residue checking). A machine-check completion (either cause) carries zero
flags and element 0, like the FMA pipes' and the divide unit's: the
computation is not trusted.

Result queue, write and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Completed beats enter the result queue (``RQ_DEPTH = 5`` entries, in
order). A beat holds its credit from the decision of its pass-launching step
to the cycle it leaves the queue: four cycles for a short operation whose
write check passes in its gather cycle (decision, grant, stage 1, gather; it
leaves the queue in the next cycle), so five entries let a stream of
single-read beats (MVVV) decide a step every cycle; with four the stream
would stall one cycle in five. With ``p = par_vd[j]``, beat j of VD writes
generation ``p + 1`` (modulo 4; the VRF write port and the write event carry
its parity).

Write register. The write request and its payload (``wr.req``, ``slot``,
``par``, ``tag``, ``wdata``; ``lane_we`` is constant) leave a register of
the pipe, so that the writeback network's same-cycle grant (writeback
chapter, Timing) is the only feed-through on a path through it (architecture
chapter, Timing between units). A beat enters the register when it passes
its WAW/WAR check in that cycle: generation ``p`` is written and has no
pending reader (``written[slot][p] && rd_idle[slot][p]``), or the scoreboard
reports that this writer has passed those checks (``wr_ok[slot][p + 1]``),
like the load path and the divide unit. The check is made on the beat that
enters:

- the head of the result queue, or
- when the queue holds nothing older (empty, or only the beat that entered
  the register in the cycle before), the beat of the gather stage, so that
  a beat whose check passes in its gather cycle requests in the next cycle,
  the cycle in which it used to request from the head of the queue. The
  beat is pushed into the queue as always (so that the queue's write
  enables depend neither on the check nor on the grant) and dropped from
  it in the next cycle.

The register holds ``req`` and the payload until ``gnt``. The grant frees
it, and in the same cycle the next checked beat may enter, so the pipe
writes one beat per cycle while the bank is free. The grant goes into the
pipe's own flops only (the register's valid bit and enables, the queue's
pointers, the completion register): a path from the scoreboard's flops
through the check ends in the write register, and the only path through the
writeback network is grant to register enable.

A check passed in cycle ``E`` still holds at the write in ``E + 1`` or
later, for as long as the beat waits in the register (issue chapter,
Scoreboard state and Hazard rules; the bound checker asserts it in every
request cycle):

- ``written[slot][p]`` stays set: the scoreboard keeps this writer pending
  (``wpend[slot][p + 1]``) until its write, since the pipe is not a
  write-time writer of ``iss_ld_i``, and issue does not reuse generation
  ``p`` while the writer of ``p + 1`` is pending (the reuse stall on
  ``wpend[s][n + 1]``).
- ``rd_idle[slot][p]`` stays set: readers of ``p`` are issued only while
  ``p`` is the slot's current generation, that is before this writer
  issued, and ``p`` is not reused; its reader count only drains.
- ``wr_ok`` stays set once set; a flush clears the register together with
  the scoreboard.

A beat whose check does not pass waits at the head of the queue and enters
the register in the cycle its check passes; it requests one cycle later
than it did when the request was combinational at the head.

The writer is one of the writeback network's arbitrated writers
(``WR_MISC``, after the load path and the divide unit): granted in a cycle
without an FMA write on its bank when the round robin among the arbitrated
writers reaches it. Its wait is bounded by the network's bank hold
(writeback chapter, Bounded wait): after ``WB_WAIT_LIMIT`` (4) refused
cycles the network raises ``wr_evt[bank].hold`` for the bank, the FMA
sequencers launch no writing step into that bank (a due later pass of a
16-bit or diagnosed beat still runs), and the write is granted after at
most ``ogv_pkg::WB_WAIT_BOUND`` (20) refused cycles; the bound checker
asserts it. The hold costs nothing when the pipe's writes are granted in
time, and FMA beats into the other bank keep launching.

An entry that completes the instruction reports in the cycle after the
grant of its write; an entry without a write (MVFS, no destination beat)
leaves the head of the queue when the write register is empty, and reports
in the next cycle: tag, flags, trap or machine check, cause, lowest element
index, and for MVFS the result. Completions thus stay in order, one per
cycle.

A flush (``ctl.flush``) empties the instruction queue, the sequencer, the
pipe, the result queue and the write register at the end of the cycle it
is seen. A write request in the write register stays up in the flush cycle
(the writeback network grants nothing in a flush cycle) and is gone in the
next one; no write and no completion follow the flush for any instruction
accepted before it.

Latency
-------

Fixed per operation class, counted from the grant of the last read of a
pass (or the cycle a step that reads nothing is taken) as cycle 0, with an
empty result queue and an immediate write grant:

============================= ====== ==========================================
class                         write  stages
============================= ====== ==========================================
short operations (MIN, MAX,   3      1 read data, 2 operand registers into the
SGNJ*, FEQ, FLT, FLE, CLASS,         lane and the gather stage (result queue
MVVF, MVVV, MVFS)                    push), 3 write request and grant
CVT (FP8 included)            6      1 read data, 2 converter input, 3 .. 5
                                     converter stages (``CVT_LAT`` = 3), 5
                                     gather, 6 write request and grant
============================= ====== ==========================================

The write figures hold when the beat's write check passes in its gather
cycle (write register, above: the beat enters the register from the gather
stage); a beat whose check passes later writes in the cycle after its
check. The write is visible to reads from the cycle after the grant (the
written flag, scoreboard chapter), so a dependent instruction's read of a
short-operation result beat is decided 4 cycles after the grant of the last
read of its producer's beat and granted 5 cycles after, and of a convert
result decided 7 and granted 8 cycles after (the registered request, Read
sequencer: one cycle more than a request in the decision cycle).

As seen from issue and from dependents, with the decision cycle charged:

============================= ===================== ==========================
from                          to                    cycles
============================= ===================== ==========================
uop pushed into an empty      grant of its first    2 (1 before the
queue of an idle pipe         read                  registered request)
(cycle 0)
grant of a short operation's  grant of a dependent  5 (4 before)
last read of a beat           misc read of the beat
grant of a convert's last     grant of a dependent  8 (7 before)
read of a beat                misc read of the beat
grant of the last read        write request (and    3 short, 6 convert
                              grant, if immediate)  (unchanged)
grant of the last read        FMA step launch on    3 short, 6 convert
                              the forwarded beat    (unchanged)
read grant of a counted read  read event at the     1 (0 before): the reader
                              scoreboard            count and ``rd_idle``
                                                    follow one cycle later
============================= ===================== ==========================

A dependent divide instruction reads the result through the VRF with its
own registered request (divide chapter, Sequencing). The FMA pipes and the
LSU's store-data reader are unaffected: they take the beat from the
forwarding bus, and an FMA read of it through the VRF uses an FMA port.
Results
are also forwarded to FMA dependents from the cycle they are in the write
register (see Forwarding): an FMA step can launch in the cycle the beat is
there (cycle 3 of a short operation, 6 of a convert, the write request
cycle) and take it in its operand cycle, one cycle earlier than through the
VRF, and without waiting for the write when the write is held back by the
arbitration. A beat held back by its WAW and WAR checks is forwarded from the
cycle after its check passes (before the write register, it was shown at the
head of the result queue while it waited). The completion report follows the last
write one cycle later. The figures are ``SHORT_LAT`` and ``CVT_WR_LAT`` in
``ogv_misc_pkg``.

Forwarding
----------

The beat in the write register is the final value of its destination
generation (whole lane words, tail merged), whether or not it has been
granted. In every cycle ``L`` the unit shows it as pending (``fwd_pend_o``
with its slot and two-bit generation ``fwd_pend_par_o``: the write
register's valid bit, slot and generation flops, with no flush gate) and,
in ``L + 1``, a copy of it is on ``fwd`` (valid, slot, two-bit generation,
data; the interface's ``PAR_W`` is ``GEN_W``). A flush clears the bus
copy's valid bit; the pending outputs of a flush cycle show the register,
and the FMA sequencers launch nothing in a flush cycle (issue chapter, FMA
sequencer), so no reader takes them. The bus copy is loaded in the cycle
after the write register was loaded (the register holds its beat
otherwise), so that its enable is not the request flop, which leaves the
unit for the writeback network.

- FMA sequencers (issue chapter, RAW): a read of ``(slot, p)`` is present
  also when the misc pipe shows that beat pending in the launch cycle ``L``
  with generation ``p`` (all two bits) and every generation older than ``p``
  is written (``prev_wr``, so no FMA bus carries an older beat of the same
  parity in the operand cycle).
- FMA operand stage (C1, cycle ``L + 1``): ``fwd`` is one more whole-beat
  bus; a match of slot and two-bit generation takes its data (no ECC
  status). The two-bit compare is needed because the pipe's check of
  ``p + 2`` needs ``p + 1`` written and idle, not the readers of ``p``
  done: with four generations per beat it may show generation ``p + 2`` of
  a slot while a reader of ``p`` (same parity) is still waiting, and that
  reader may launch from the VRF or an FMA bus in that cycle. Every match of the whole generation carries the same value: a
  generation is written once, and the generation reuse rule of issue keeps
  a reader of a reused number from launching before the old beat's bus copy
  has gone (its writer issues no earlier than the old beat's write, its
  readers launch two cycles later at the earliest).
- LSU store-data reader (load-store unit chapter, Store-data
  forwarding): a store waiting for the beat takes it from ``fwd`` in any
  cycle it is there and not yet written (from ``L + 1``), and reports the
  read on ``sb_st`` in that cycle; the beat is in the store buffer one cycle
  later, whether or not the write has been granted. From the cycle after
  the write's grant the beat is written, and the store reads it from the
  VRF.
- Only the write register is shown: a beat in the queue waits for the
  entries before it to be written, and is shown once it has entered the
  register.

Residue checking
----------------

Every conversion slot has three mod-15 residue checkers (common cell
``ogv_residue15``; a shift by k multiplies a residue by 2^(k mod 4), a left
rotation of its four bits, since 2^4 = 1 mod 15; FMA lane chapter, Residue
checking). Each is gated by the slot's active bit and its stage's valid bit,
compares a residue predicted from the block's inputs with one generated from
its outputs, and registers its mismatch:

= ================ ======== ====================================================
k checker          block    checks
= ================ ======== ====================================================
0 rounder          7        the slot's ``ogv_fp_round`` with the registered
                            check (``REG_CHK = 1``, rounder chapter): FP to FP
                            and integer to FP (an FP destination)
1 normalizer       10       the integer-to-FP normalization shift (an integer
                            source)
2 FP to integer    11       the alignment shift, the increment and the sign of
                            an FP-to-integer conversion (an integer destination)
= ================ ======== ====================================================

Block codes are ``ogv_pkg::res_block_e`` (``BLK_CVT``, ``BLK_CVT_NORM``,
``BLK_CVT_INT``); the registers chapter lists them for SAF_FIRST.BLOCK,
SAF_INJECT.BLOCK and SAF_RCNT. A checker checks every active conversion of
its kind (slot 1: only the pairs of 16- and 32-bit types that use it),
including those with a NaN, infinite or zero source.

Identities, with res(x) the residue of x read as an unsigned integer, IW the
slot's integer width (64 or 32), SW = PREC + 2 the rounder's significand
width (55 or 26) and PREC the slot's precision (53 or 24):

- Rounder (k = 0): the rounder chapter's identity (the denormalizing shift
  and the rounding, with every dropped bit and the increment). Its check
  operands are registered with the stage-3 result (``chk_en_i`` = stage 3
  valid, slot active, FP destination) and compared in the next cycle, the
  cycle of ``out_valid_o``. It does not cover the rounder's exponent,
  overflow, packing and special-result multiplexers.
- Normalizer (k = 1): stage 2 shifts the integer magnitude ``mag`` left by the
  leading-zero count ``lz`` inside IW bits: ``norm = mag << lz``, whose top SW
  bits are the rounder's significand and whose ``IW - SW`` low bits (9 or 6)
  form its sticky bit. No bit of a correct shift leaves the top, so
  ``res(norm) = res(mag) * 2^(lz mod 4)``. res(mag) (formed in stage 2 from
  the stage-1 register, beside the leading-zero counter), ``lz mod 4`` and
  the low bits are registered at the end of stage 2; stage 3 forms
  res({significand, low bits}) and compares. A count too large shifts a one
  out of the top and is detected unless the lost bits are a multiple of 15;
  a count too small (the leading one below the top), the exponent
  ``IW - 1 - lz``, the sticky OR and the two's complement negation of a
  negative source (stage 1) are not covered.
- FP to integer (k = 2), two identities reported as one checker:

  a. Alignment shift (stage 2, compared in stage 3): the significand ``sig``
     is placed at the top of ``fx = {sig, 0}`` (IW bits, the low ``IW - PREC``
     bits zero) and ``{fx, 0} >> sh`` (2 IW bits) gives the integer part
     ``int`` and the IW bits ``low`` below the binary point (guard: the top
     bit of ``low``; sticky: the OR of the rest). ``sh`` is limited to
     IW + 1 and at least 8 low bits of ``fx`` are zero, so no one bit leaves
     the field and ``res(int) + res(low) = res(sig) * 2^((-PREC - sh) mod 4)``
     (2^IW = 1 mod 15). res(sig) (formed in stage 2 beside the shifter),
     ``sh mod 4`` and ``low`` are registered at the end of stage 2; stage 3
     forms res(int) and res(low) and compares.
  b. Increment and sign (stage 3, compared in the cycle of ``out_valid_o``):
     with ``m = int + inc``, a result that does not saturate is ``m`` or
     ``-m`` modulo 2^W (W = 32 or 64 the destination width, zeros above it),
     so ``res(res_o) = res(int) + inc`` for a positive source, and for a
     negative source ``1 - (res(int) + inc)`` when ``m != 0`` (``2^W - m``,
     2^W = 1 mod 15) and 0 when ``m = 0``. The prediction and a flag "not
     saturated" are registered with the stage-3 result; the next cycle forms
     res(res_o) from the result register and compares.

  Saturation excludes: a result replaced by the type's limit (NaN source,
  infinity, positive or negative overflow; NV) has no residue relation with
  the source, so (b) is off for it; (a) still checks its shift. Not covered:
  the guard and sticky OR trees and the rounding decision ``inc``, the range
  comparison (its own magnitude adder) and the saturation multiplexer.

Cycles, for a conversion presented to the core in cycle t (``in_valid_i``):
the normalizer and the alignment-shift comparisons are made in stage 3
(cycle t + 2) and registered; the rounder's and the increment's comparisons
are made in cycle t + 3 from registers loaded at the end of t + 2. Every
error bit of the conversion is therefore known in cycle t + 3, the cycle of
its ``out_valid_o``, ``res_o`` and ``flags_o``:

- ``res_err_o[s]`` (core output) is high in cycle t + 3, with
  ``out_valid_o``, when any check of slot s mismatched on that conversion
  (combinational from the check registers).
- ``chk_err_o[3 s + k]`` (core output) is the registered error of checker k
  of slot s: high in cycle t + 4, the cycle after ``out_valid_o``, for one
  cycle per mismatching conversion.

The unit takes ``res_err_o`` in the gather stage, which is the cycle of
``out_valid_o`` (the convert pass's gather cycle): the pass's beat enters the
result queue with the residue bit already in the instruction's
accumulation, so the completion of that instruction is a machine check with
cause RESIDUE (an uncorrectable VRF error, cause ECC_UE, takes precedence).
The machine check is precise: it is the instruction of the mismatching pass,
and no completion needs to wait. ``chk_err_o`` goes to the safety manager
unchanged (it is the checker's report register): port ``l x 6 + 3 s + k`` of
the unit's ``res_fault`` array, source RESIDUE, PIPE 3, LANE l, BLOCK of
checker k, SUB s; the safety manager sees the report in cycle t + 4, sets
``fault_level_o`` in t + 5 and ``irq_fault_o`` in t + 7 (safety manager
chapter, Latency): within 8 cycles of every comparison.

Exactly once: the core's stage valid bits are not flushed (a conversion the
core accepted always reaches its checks), so every conversion the core takes
is checked once and each mismatching checker reports once, whatever a flush
does to the instruction. An instruction flushed before its completion reports
FLUSHED; its mismatch is still reported to the safety manager. Two lanes or
slots mismatching in one cycle report on their own ports (the safety manager
counts the cycle once, per block code once).

Injection
~~~~~~~~~

``inject_i`` (``ogv_safety_pkg::inject_t``): a request with TARGET 0
(residue), PIPE 3, LANE l below NLANES and BLOCK 7, 10 or 11 arms the
converter core of lane l (``inj_i``, ``ogv_pkg::res_inj_t``) with that block
and SUB (the slot). The core holds one armed flip; a new arming request for
that lane replaces one not yet applied (requests for other lanes, other
pipes or other blocks leave it). The armed checker applies it once, at the
next conversion it checks (rounder: the next active FP destination in that
slot; normalizer: the next active integer source; FP to integer: the next
active integer destination), by flipping bit 0 of its observed residue in
its comparison (the FP-to-integer checker: in the alignment-shift
comparison), which always makes it mismatch: one ``res_err_o`` pulse of that
slot with that conversion's ``out_valid_o``, one ``chk_err_o`` pulse of that
checker one cycle later, and no other. Hence SAF_SYND bit 0, SAF_FIRST with
PIPE 3, LANE, BLOCK and SUB as written, SAF_CNT(0) and SAF_RCNT(BLOCK) + 1,
and the instruction of that pass completes MCHECK with cause RESIDUE (unless
it is flushed first, or has an uncorrectable VRF error). The armed state is
control state (reset); it stays armed across instructions and flushes until
it is applied. SUB 1 with a 64-bit type never applies (slot 1 is unused for
those pairs) and stays armed until a 16- or 32-bit conversion in slot 1.

Timing: no residue tree follows the rounder or the integer adder in stage 3.
Stage 2 gains the residue trees of ``mag`` and ``sig`` beside the
leading-zero counter and the alignment shifter (both read stage-1
registers); stage 3 gains residue trees of stage-2 registers beside the
rounder; the cycle of ``out_valid_o`` gains the rounder's and the
increment's residue trees and comparisons (from registers) before the
gather stage's machine-check bit.

Bound checker
-------------

``ogv_misc_chk`` (bound to every ``ogv_misc``): the write request holds its
slot, generation and data until granted, also in a flush cycle, and is gone
in the cycle after a flush; in every cycle it is up, its WAW/WAR check
(``written`` and ``rd_idle`` of ``p``, or ``wr_ok`` of ``p + 1``) holds on the
scoreboard view; no write grant and no completion in a flush cycle (a
request may be up then); the pending beat is the write register's, and in
the next cycle (unless it is a flush cycle) it is on ``fwd`` with its slot,
two-bit generation and the data written; a beat taken into the write
register from the gather stage is the only entry of the result queue in the
next cycle; the read request holds its slot until granted, also across a
flush; a read event only in the cycle after a grant that was not in a flush
cycle (hence none in the cycle after a flush); at most one completion per
instruction; the result queue is never pushed while full; a write is
granted after at most ``ogv_pkg::WB_WAIT_BOUND`` refused cycles.

Limitations
-----------

- Forwarding reaches the FMA pipes and the store data path only: this
  pipe's own reads of a result, and the divide unit's, take it from the
  VRF, from the cycle after its write.
- Residue checks of the converters: the gaps of each identity are listed in
  Residue checking (normalizer: a leading-zero count too small, the exponent
  and the negation; FP to integer: the rounding decision, the range
  comparison and the saturation multiplexer; rounder: exponent and packing).
- FP8 conversions convert two elements per lane per cycle, as the other
  32- and 16-bit conversions: FP8 to 16 bits takes two passes per
  destination beat and 16 bits to FP8 two per source beat (the converter has
  two slots per lane, and an FP8 beat holds eight elements per lane word).
  Their residue coverage is the rounder's (FP8 datapath): the FP8 unpacker,
  the FP8 packing, overflow, NaN and saturation selects are not covered.
- History buffer: the pipe's writes are saved like every writer's (the
  writeback network looks up the save bit of the write's tag); this unit
  has no part of its own in the trap sequence beyond dropping its work at
  ``ctl.flush``.

What was run
------------

On the RTL of commit 7df37dd (write register, requests without the flush
gate), with Verilator 5.052 and assertions on (the bound checkers above):
``python dv/tests/top/run.py --config 0|1 --tests ...`` (seeds 11 and 12)
ran ``test_misc_ops``, ``test_misc_cvt_fp``, ``test_misc_cvt_int``,
``test_misc_cvt_lmul``, ``test_misc_cvt_residue``, ``test_misc_rollback``,
``test_misc_trap``, ``test_perf_misc_latency``, ``test_random_mix_div_misc``,
``test_store_fwd``, ``test_perf_chain`` and ``test_wb_wait_div_misc``, and
every one of them passed in both configurations. ``test_perf_misc_latency``
(main configuration) measured 5 cycles per link for MVVV and SGNJX and 8 for
CVT FP32 to FP32 and to and from int32, in place also 5, 5 and 8: the
figures of the latency table, unchanged by the write register (a beat whose
check passes in its gather cycle enters it from the gather stage); single
instructions, command beat to response, 12 (MVVV), 13 (SGNJX) and 15 (CVT)
cycles, one more than the figures below of commit 9f341db, which predate the
issue unit's push register; the cycle is not attributed by a run of the
RTL before this change (not run). ``test_perf_chain``: a dependent FMA step
launched 4 cycles after the producer's last take (MVVV; its write granted
in cycle 3) and 6 (CVT), within the bounds of that test. The converter-core
bench (``python dv/tests/misc_cvt/run.py``, CI mode) passed on this RTL
(``ogv_misc_cvt`` and its slots did not change).

The unit-level bench of the converter core (``dv/tests/misc_cvt``) and the
top-level MISC tests (``test_misc_*``, ``test_perf_misc_latency``,
``test_misc_rollback``, ``test_random_mix_div_misc``) are written separately
from this chapter and from the RTL; they run in ``make test`` (suites
misc_cvt and top). They were run with the residue checks in (both
configurations for the top-level tests) and pass; none of them reads the
converter's ``res_err_o`` or ``chk_err_o`` or injects into a convert block:
a residue error of a correct conversion would show at the top level as an
unexpected MCHECK response. The suite has no test of the convert checks or
their injection yet (README known issues). ``top::TestPerfMiscLatency`` (main configuration)
measures dependent chains alternating two registers, on the RTL of commit
9f341db (registered request): 5 cycles per link for MVVV and SGNJX and 8 for
CVT FP32 to FP32 and to an integer, the figures above (before the
registered request: 4 and 7); in place (destination = source) also 5, 5 and
8; single instructions, command beat to response: MVVV 11, SGNJX 12, CVT 14
cycles (``python dv/tests/top/run.py --config 0 --tests
test_perf_misc_latency``; the safety-monitor configuration prints the same
link figures). On that RTL the top-level tests whose names mention div,
misc, cvt or mcheck (24, with ``test_perf_div_latency``,
``test_random_mix_div_misc`` and ``test_wb_wait_div_misc``) passed in both
configurations (seeds 11 and 12, ``python dv/tests/top/run.py --config 0|1
--tests ...``), and so did the divide lane bench, the converter-core bench
(``dv/tests/misc_cvt``) and the register file bench in the main
configuration (``python dv/tests/vrf/run.py 0``; the safety-monitor
configuration of that bench was not run).

FP8 conversions, on the RTL of commit 8fe991d (later commits of this work
change documents and tests only), with Verilator 5.052 and assertions on:
the converter bench (``python dv/tests/misc_cvt/run.py``, CI mode, with its
FP8 test ``cvt_fp8``) passed: 66 conversion pairs (18 of them FP8 pairs,
SAT counted apart), 470,663 conversions, 0 mismatches, no protocol or
residue error without an injection. The front-end bench (``python
dv/tests/cmd/run.py``) passed in both configurations. In the main
configuration (``python dv/tests/top/run.py --config 0 --tests ...``, seed
11) ``test_misc_cvt_fp``, ``test_misc_cvt_int``, ``test_perf_misc_latency``
(CVT chain 8 cycles per link, single CVT 15 cycles, as before),
``test_illegal``, ``test_residue_fault``, ``test_cvt_fp8_chain``,
``test_cvt_fp8_flush``, ``test_cvt_fp8_illegal``,
``test_cvt_fp8_residue``, ``test_cvt_fp8_rollback`` and
``test_cvt_fp8_trap`` passed; ``test_cvt_fp8``, ``test_cvt_fp8_vl_lmul``
and ``test_cvt_fp8_tail`` failed, every mismatch in the last store before
one of the test's memory comparisons between groups (every response
matched). A store's OK response is sent at its commit, before its W beats
and B response, and the comparison waits for the responses only. With a
FENCE appended before each of those comparisons (an experiment on an
uncommitted copy of the sweep, not the committed tests) the three tests
passed in both configurations, so the failures are of the comparison's
timing, not of the conversions; the committed tests still fail (known
issue). In the safety-monitor configuration (``--config 1``, seed 12) the
same tests except ``test_perf_misc_latency`` (main configuration only)
gave the same verdicts.

The unit's synthesis figures are in Timing.

Timing
------

The unit is synthesized alone with the main configuration's parameters (4
lanes), through the flat-port wrapper ``syn/wrap/ogv_misc_syn.sv``, at the
slow corner, post-synthesis (no placement or wires), at 400 MHz with the
project's SDC (20% of the period of I/O delay on every port).

- FP8 conversions, RTL of commit 8fe991d: ``TMPDIR=/tmp NUM_CORES=1 nice
  -n 10 bash syn/run_synth.sh edge ogv_misc_syn``: 116,103 cells,
  14,052.2 um2, setup WS +528.8 ps, TNS 0, hold WS +47.3 ps. The same
  command on the RTL before them (commit 1ff9df1): 112,124 cells,
  13,585.5 um2, setup WS +444.6 ps, hold WS +46.9 ps; the FP8 datapath adds
  3,979 cells (3.5%). In both runs the worst path is the same: a converter
  slot's registered rounder check operands (``cmp_dropped``) through the
  residue trees and comparison into the gather stage's machine-check bit
  and a result-queue entry (1,962.7 ps arrival after, 2,036.4 ps before);
  the FP8 unpacker in stage 1 and the FP8 packing in stage 3 are not among
  the worst paths. The unit keeps the 250 ps margin.
- RTL of commit 7df37dd (the write register, requests and the pending
  beat without the flush gate): ``TMPDIR=/tmp nice -n 10 env NUM_CORES=2
  bash syn/run_synth.sh edge ogv_misc_syn``: 112,359 cells, 13,687.0 um2,
  setup WS +579.1 ps, hold WS +46.9 ps (the flow's post-synthesis report,
  about 90 minutes wall on the loaded machine; the script's own OpenSTA
  step had not finished when this was written). Worst path: inside a
  converter slot, the stage-2 exponent register ``exp2_q`` to the stage-3
  result register (1,910.8 ps arrival); the write register's paths (the
  write check from the scoreboard view into its valid bit, the grant into
  its enables) are not among the worst. The unit keeps the 250 ps margin.
- RTL of commit 9f341db (registered shared-port request and read event,
  five result-queue entries): ``TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash
  syn/run_synth.sh edge ogv_misc_syn``: the run was started on this RTL
  and stopped unfinished after 75 minutes, still in ABC's technology
  mapping on the loaded machine, when this change was handed over: no
  figure on this RTL, so the 250 ps margin of the architecture chapter is
  not shown met for it.
- RTL of commit 8c37353 (the four-generation scoreboard, the converters'
  residue checks, the request combinational from the step decode): 109,077
  cells, 13,150.0 um2, setup WS +339.6 ps, TNS 0, hold WS +46.8 ps. Worst
  path: to the shared-port read request ``rd_req_o`` (1,660.4 ps arrival
  against 2,000.0 ps required), through the head instruction's step decode
  (slot and generation of the step, the written-flag select of the RAW
  check, the launch conditions); from the read grant ``rd_gnt_i`` 325.5 ps
  to the instruction queue's count and 63.6 ps to the read event
  ``sb_evt_valid_o``, which the scoreboard counted in that cycle. That
  request, the register file's arbitration and the grant's use formed one
  path across three units in one cycle; the registered request removes it.
- RTL of commit 7d6d804 (before the four-generation scoreboard):
  ``nice -n 10 env NUM_CORES=2 bash syn/run_synth.sh edge ogv_misc_syn``:
  104,700 cells, setup WS +380.0 ps, TNS 0, hold WS +46.9 ps. Without the
  converters' checks (the revision before them) the unit had 69,135 cells
  and +490.9 ps.

Paths left: not known on this RTL (above). By the RTL, the read request no
longer depends on the step decode in its own cycle (it leaves the step
register), and the decode, the RAW check and the launch conditions now end
in the step register and the sequencer state, whose paths start at the
same registers as the old request path and have the cycle to themselves
(no output delay); the grant's use is the enable of those registers.

Timing budget
~~~~~~~~~~~~~

Outputs of ``ogv_misc`` (ports as named at the unit's flat-port netlist
boundary) by the RTL; their latest arrivals on this RTL are not measured
(``syn/feedthrough.sh`` was not run on it):

=============================== =============================================
output                          timing
=============================== =============================================
``uop_i.ready``                 the instruction queue's count (a flop)
                                compared with its depth
``rd.req``                      the step register's valid and read bits (two
                                flops, one gate)
``rd.slot``                     driven from a flop (the step register)
``sb.evt_valid``,               driven from a flop (the read-event register,
``sb.evt_slot``,                loaded the cycle before)
``sb.evt_par``
``wr.req``                      driven from a flop (the write register's
                                valid bit)
``wr.slot``, ``wr.par``,        driven from a flop (the write register)
``wr.tag``, ``wr.wdata``
``wr.lane_we``                  constant (all lanes)
``fwd_pend_o``                  driven from a flop (the write register's
                                valid bit; no flush gate)
``fwd_pend_slot_o``,            driven from a flop (the write register)
``fwd_pend_par_o``
``fwd.valid``                   feed-through of ``ctl.flush`` (below); else a
                                flop
``fwd.slot``, ``fwd.par``,      driven from a flop (``fwd.lane_we``: constant)
``fwd.data``, ``fwd.lane_we``
``cpl.valid``                   feed-through of ``ctl.flush`` (below); else a
                                flop
``cpl.cpl``                     driven from a flop
``res_fault[*].valid``          driven from a flop (the converter checkers'
                                report registers)
``res_fault[*].info``           constants per port
=============================== =============================================

Feed-throughs, by the RTL (every combinational path from an input port to
an output port; not yet measured on a netlist of this RTL):

.. feed-throughs: ogv_misc

============ =============== ====== =========================================
input        output          budget reason
============ =============== ====== =========================================
ctl.flush    fwd.valid       200    no forwarded beat in a flush cycle (one
                                    gate behind the input)
ctl.flush    cpl.valid       200    no completion report in a flush cycle
                                    (one gate behind the input)
============ =============== ====== =========================================

The shared read port has no feed-through in this unit: ``rd.req``,
``rd.slot``, ``rd.tag`` and ``rd.orphan`` leave from the step register,
``rd.gnt`` and the scoreboard view go into registers only, and
``sb.evt_*`` leave from the read-event register.

The write request is cut (Result queue, write and completion): the
WAW/WAR check on the scoreboard view (``sb.written``,
``sb.rd_idle``, ``sb.wr_ok``, flops of the issue unit) ends in the write
register, and ``wr.req`` and its payload leave that register with no flush
gate. The writeback network's grant, combinational from the request in its
cycle (its listed feed-through), comes back into this unit's flops only (the
write register's valid bit and enables, the result queue's pointers, the
completion register). A path from the issue unit's scoreboard, or from the
commit unit's flush, therefore passes no feed-through of this unit before
the writeback network, and a path through the network's grant ends in this
unit's flops: one feed-through per path. ``fwd_pend_o`` and its slot and
generation, which go into the FMA sequencers' launch, also leave the write
register without the flush gate (the sequencers block launches in a flush
cycle themselves), so ``ctl.flush`` no longer reaches that launch through
this unit.

Clock gating
------------

The misc and convert pipe is one gated region (clock gating chapter): the
whole ``ogv_misc`` instance, its unit queue included, runs on the region's
gated clock. ``idle_o`` (registered, on the gated clock) is high when the
unit queue, the sequencer, the converters and the result queue are empty
and no read request, read event, write request, forwarding pend,
completion or residue report is pending; the region's busy term is its
inverse. Wake: the issue register holds a MISC uop or the unit push
register offers one, or the safety manager raises an injection request.
