Programming model
=================

This chapter is the contract between software and the block, and between the
units of the block. The encodings are defined once, in ``rtl/pkg/ogv_pkg.sv``;
this chapter gives their meaning. The reference model (``dv/model``) is written
from this chapter.

Terms
-----

Lane
   A 64-bit slice of the datapath. The edge-inference configuration has four
   lanes, the safety-monitor configuration one.
Beat
   One VRF access of all lanes, ``64 x NLANES`` bits; also one AXI data beat.
Slot
   One beat of one architectural register: slot ``s = reg x BPR + beat``,
   where ``BPR = VLEN / (64 x NLANES)`` beats per register (2 in both shipped
   configurations).
Register group
   ``LMUL`` consecutive registers starting at a register number that is a
   multiple of ``LMUL``; an instruction operates on whole groups.
SEW, VL, VLMAX
   Selected element width (8, 16, 32 or 64 bits), vector length, and
   ``VLMAX = LMUL x VLEN / SEW``. SEW 8 is legal only for loads, stores
   and FP8 operations (see FP8 and the four-way dot product).

Architectural state
-------------------

- 32 vector registers of ``VLEN`` bits (512 or 128). After reset every
  register reads as all zeros: the writeback network clears the VRF (with
  valid check bits) before the first command issues.
- Vector configuration: ``VL`` (reset 0), ``SEW`` (reset 32), ``LMUL``
  (reset 1).
- Dynamic rounding mode (reset RNE) and trap enables (reset none).
- Accrued flags NV, DZ, OF, UF, NX (reset none).
- Trapped state (reset clear).

Element layout
--------------

Layout is sequential: byte ``i`` of a register group is byte ``i`` of a
unit-stride access of it, and lane ``l`` holds bytes ``[8l, 8l+8)`` of every
beat. Element ``i`` of width ``SEW`` occupies bytes ``[i x SEW/8,
(i+1) x SEW/8)`` of the group. A 64-bit lane word holds one FP64, two FP32 or
four FP16/BF16 elements, lowest element in the least significant bits.

An instruction touches beats ``0 .. ceil(VL x SEW / BEAT) - 1`` of each source
group (widening destinations: ``ceil(VL x 32 / BEAT)``). Beats past that are
not executed. Elements at index ``VL`` or above keep their old values
(tail-undisturbed); a partial beat is merged with the old destination word
before ECC encoding. There is no element masking in the first release.

Command stream
--------------

A command is a frame on the ``s_cmd`` AXI4-Stream: one 64-bit command word,
then 0 to 2 scalar beats, ``TLAST`` on the last beat. The number of scalar
beats is fixed by the command:

============================================== ===============================
Command                                        Scalar beats
============================================== ===============================
configuration                                  none
FMA, DIV (except SQRT), MISC MIN/MAX/SGNJ*/     one FP scalar when ``VSCALAR``
FEQ/FLT/FLE                                    is set, else none
MISC MVVF                                      one FP scalar (``VSCALAR``
                                               ignored)
other MISC, DIV SQRT                           none (``VSCALAR`` is illegal)
LOAD/STORE unit stride, indexed                one base address
LOAD/STORE strided                             base address, then byte stride
============================================== ===============================

An FP scalar is taken from the low ``SEW`` bits of its beat (16-bit scalars
for widening operations); the other bits are ignored. A base address must fit
in 32 bits (bits 63:32 zero). The stride is a signed 64-bit byte count.

A frame whose ``TLAST`` comes early or late is malformed: the front end
consumes beats up to and including ``TLAST`` and the command completes as an
illegal command. The stream never hangs on a malformed frame.

Command word
------------

Fields common to all classes:

========= ======= ============================================================
Bits      Field   Meaning
========= ======= ============================================================
3:0       CLASS   0 configuration, 1 FMA, 2 DIV, 3 MISC, 4 LOAD, 5 STORE
9:4       FUNCT   function within the class (tables below)
32        SUPP    suppress the OK response (never TRAP, MCHECK or FLUSHED)
33        IRQ     raise the completion interrupt when the command commits
43:40     --      reserved, must be zero, except the fields of a class
                  below (LOAD and STORE: NF, FOF)
44        F8A     FP8 format of ``a`` (FDOT4) or of the FP8 side (CVT with
                  F8CVT): 0 E4M3, 1 E5M2
45        F8B     FP8 format of ``b`` (FDOT4): 0 E4M3, 1 E5M2
46        F8CVT   MISC CVT: one side of the conversion is FP8
47        SAT     MISC CVT to FP8: overflow saturates
63:48     HTAG    host tag, echoed in the response
========= ======= ============================================================

Vector classes (FMA, DIV, MISC, LOAD, STORE):

========= ======= ============================================================
Bits      Field   Meaning
========= ======= ============================================================
14:10     VD      destination group (STORE: the data source group)
19:15     VS1     source ``a``
24:20     VS2     source ``b`` (indexed access: byte offsets)
27:25     RM      0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM, 7 dynamic; 5, 6 illegal
29:28     FMT     0 FP64, 1 FP32, 2 FP16, 3 BF16 (source format)
30        VSCAL   ``a`` is the FP scalar beat, broadcast to every element
31        WIDEN   widening: 16-bit sources, FP32 destination
36:34     DTYPE   MISC CVT destination type; ignored by every other command
39:37     STYPE   MISC CVT source type; ignored by every other command
========= ======= ============================================================

Element types for DTYPE/STYPE: 0 FP64, 1 FP32, 2 FP16, 3 BF16, 4 int32,
5 uint32, 6 int64, 7 uint64.

Configuration class:

.. list-table::
   :header-rows: 1
   :widths: 8 12 50 30

   * - FUNCT
     - Name
     - Effect
     - Fields
   * - 0
     - SETVL
     - ``SEW``, ``LMUL`` set; ``VL = min(AVL, VLMAX)``; the response result
       is the granted VL
     - SEW [11:10] (0 e8, 1 e16, 2 e32, 3 e64), LMUL [13:12]
       (0..3 = 1, 2, 4, 8), AVL [31:16]
   * - 1
     - SETRM
     - dynamic rounding mode
     - RM [12:10], 0..4
   * - 2
     - SETTRAP
     - trap enables (bit per flag)
     - [14:10] = {NV, DZ, OF, UF, NX}
   * - 3
     - CLRTRAP
     - leave the trapped state (no-op when not trapped)
     -
   * - 4
     - FENCE
     - completes when every older command has committed and every committed
       store has its write response
     -
   * - 5
     - GETFLAGS
     - the response result is the accrued flags of all older committed
       commands, ``{NV, DZ, OF, UF, NX}`` in bits 4:0
     -
   * - 6
     - CLRFLAGS
     - clear the accrued flags
     -

In the configuration class bits 47:34 and all bits not named above between 10
and 31 are reserved and must be zero.

FMA class (``a`` = VS1 element or the scalar, ``b`` = VS2 element, ``d`` = VD
element, one rounding per element):

====== ====== ===========================  ====== ====== ===========================
FUNCT  Name   Result                       FUNCT  Name   Result
====== ====== ===========================  ====== ====== ===========================
0      ADD    ``d = b + a``                6      MSAC   ``d = +(a x b) - d``
1      SUB    ``d = b - a``                7      NMSAC  ``d = -(a x b) + d``
2      RSUB   ``d = a - b``                8      MADD   ``d = +(a x d) + b``
3      MUL    ``d = b x a``                9      NMADD  ``d = -(a x d) - b``
4      MACC   ``d = +(a x b) + d``         10     MSUB   ``d = +(a x d) - b``
5      NMACC  ``d = -(a x b) - d``         11     NMSUB  ``d = -(a x d) + b``
16     FDOT4  ``d = d + dot4(a, b)``
====== ====== ===========================  ====== ====== ===========================

FMA functions 12 to 15 are the reductions (section Reductions below):
12 REDUSUM (unordered sum, the tree order), 13 REDOSUM (ordered sum),
14 REDMAX (maximumNumber), 15 REDMIN (minimumNumber).

Widening (WIDEN = 1) is legal for ADD, SUB, RSUB, MUL, MACC, NMACC, MSAC and
NMSAC, and for the sums REDUSUM and REDOSUM (section Reductions), with FMT
FP16 or BF16, ``SEW`` = 16 and ``LMUL`` at most 4. For the element-wise
functions: sources are
16-bit groups of ``LMUL`` registers, the destination is an FP32 group of
``2 x LMUL`` registers (VD aligned to ``2 x LMUL``) that must not overlap a
source group; the 16-bit operands are converted exactly and the result is
rounded once to FP32.

DIV class: 0 DIV ``d = b / a``, 1 RDIV ``d = a / b``, 2 SQRT ``d = sqrt(b)``.

MISC class: 0 MIN and 1 MAX (IEEE 754-2019 minimumNumber / maximumNumber:
a quiet NaN operand loses, -0 < +0; NV on a signaling NaN), 2 SGNJ, 3 SGNJN,
4 SGNJX (``b`` with the sign of ``a``, its inverse, or the exclusive or; no
flags, NaNs not canonicalized), 5 FEQ (quiet), 6 FLT and 7 FLE (signaling):
each element is all ones when ``b op a`` holds, else zero; 8 CLASS: a 10-bit
class mask of ``b`` (bit 0 -inf, 1 negative normal, 2 negative subnormal,
3 -0, 4 +0, 5 positive subnormal, 6 positive normal, 7 +inf, 8 signaling NaN,
9 quiet NaN) zero-extended to ``SEW``; 9 MVVF: ``d`` = the scalar in every
element; 10 MVVV: ``d = b``; 11 MVFS: the response result is element 0 of
``b`` zero-extended to 64 bits; 12 CVT: convert ``b`` from STYPE to DTYPE.
MVFS reads element 0 of ``b`` whatever VL is and writes no register. The
misc and convert pipe chapter gives the exact semantics, flags and latencies
of every MISC function.

A convert reads elements of the source width and writes elements of the
destination width; ``SEW`` is the source width and VL counts elements. The
destination group is ``LMUL x dst_width / SEW`` registers (at least one;
VD aligned to it). FP-to-FP conversions round once with the instruction's
rounding mode (FP64 to FP16 may land in the subnormal range). FP-to-integer
conversions round with the instruction's rounding mode and saturate: NaN and
positive overflow give the largest value of the type, negative overflow the
smallest (0 for unsigned), with NV; an inexact in-range result raises NX.

LOAD and STORE fields in bits 47:40 (the rest of that field stays
reserved):

========= ======= ============================================================
Bits      Field   Meaning
========= ======= ============================================================
42:40     NF      fields per segment minus one (0: not segmented); unit
                  stride and strided only (see Segmented accesses)
43        FOF     fault-only-first; LOAD with unit stride only (see
                  Fault-only-first loads)
47:44     --      reserved, must be zero
========= ======= ============================================================

At SEW 8 a LOAD or STORE takes its element width from SEW and its FMT field
is not checked (the other classes check FMT against SEW as below).

LOAD and STORE classes: 0 unit stride (element ``i`` at ``base + i x
SEW/8``, any byte-aligned base), 1 strided (``base + i x stride``), 2 indexed
(``base + VS2[i]``, VS2 elements unsigned of width ``SEW``). Strided and
indexed element addresses must be aligned to ``SEW/8`` bytes.

An indexed load (gather) issues one AXI read request per element
(``ARSIZE = log2(SEW/8)``, single beat): elements that fall into one bus
beat are not merged, and duplicate indexes are read once per element. Each
element's alignment and MPU permission are checked before its request is
issued, in element order, so no request of an element at or above a faulting
element is issued. Elements are requested back to back while read credits
are free; the sustained rate of a gather with random indexes is given in the
load-store unit chapter (Throughput). An indexed store (scatter) likewise
writes one single-beat request per element (``AWSIZE = log2(SEW/8)``,
``WSTRB`` the element's bytes), in element order, so of two elements with
the same address the higher-indexed one is the value left in memory.

FP8 and the four-way dot product
--------------------------------

FP8 formats (OCP 8-bit Floating Point Specification, OFP8):

====== ==== ======== ===================================== =================
Format bias fraction special values                        largest finite
====== ==== ======== ===================================== =================
E4M3   7    3 bits   no infinity; NaN only at S.1111.111   448 (S.1111.110)
                     (0x7F, 0xFF); all other codes finite,
                     subnormals 2^-9 .. 2^-6 x 0.875
E5M2   15   2 bits   IEEE 754: S.11111.00 infinity,        57,344
                     S.11111.01 signaling NaN,             (S.11110.11)
                     S.11111.1x quiet NaN; subnormals
====== ==== ======== ===================================== =================

An FP8 element is one byte; SEW 8 puts eight in a 64-bit lane word, lowest
element in the least significant byte, and ``VLMAX = LMUL x VLEN / 8``. At
SEW 8 only loads, stores (every kind) and FP8 conversions with an FP8
source are legal. The E4M3 NaN is quiet (no FP8 E4M3 code raises NV); an
E5M2 signaling NaN raises NV wherever a signaling NaN does. The canonical
FP8 NaN results are E4M3 ``0x7F`` and E5M2 ``0x7E``.

FDOT4 (FMA class, FUNCT 16). For every FP32 destination element ``i < VL``::

  d[i] = round( d[i] + a[4i] x b[4i] + a[4i+1] x b[4i+1]
                     + a[4i+2] x b[4i+2] + a[4i+3] x b[4i+3] )

with the four products and the sum exact and one rounding to FP32 in the
instruction's rounding mode (all five modes). ``a`` is VS1 (format F8A) or,
with VSCALAR, the four FP8 values in the low 32 bits of the scalar beat
(byte ``k`` is ``a[4i+k]`` for every ``i``; bits 63:32 are ignored); ``b``
is VS2 (format F8B); ``d`` is VD, FP32. Encoding: FMT = 1 (FP32), WIDEN = 0,
F8A and F8B select E4M3 (0) or E5M2 (1) per source, bits 47:46 zero. Legal
at ``SEW`` = 32 only.

What VL counts: VL (granted at SEW 32) counts FP32 destination elements,
that is dot products. Element ``i`` of FDOT4 reads the 32-bit word ``i`` of
the VS1 and VS2 groups, which holds the SEW-8 elements ``4i .. 4i+3`` (byte
``k`` of the word is element ``4i+k``), and element ``i`` of VD. So the
sources are SEW-8 groups read as ``4 x VL`` FP8 elements, the destination an
FP32 group of VL elements, and all three groups have LMUL registers and the
same element count in 32-bit words: beat ``j`` of each source feeds beat
``j`` of the destination, and an instruction touches beats ``0 ..
ceil(VL x 32 / BEAT) - 1`` of each group. VD, VS1 and VS2 are aligned to
LMUL and may overlap as for any FMA (an element reads its operands before
its result is written). Elements at or above VL keep their old values.
Software that loads FP8 data with SEW 8 sets SEW 32 (VL = the number of
dot products) before FDOT4; SETVL is executed in order by the front end and
does not drain the pipes.

Special cases of FDOT4 (terms: the four products ``p_k = a[4i+k] x
b[4i+k]`` and the addend ``c = d[i]``; products of finite operands are
exact):

======================================== ====================== ==========
operands                                 result                 flags
======================================== ====================== ==========
any NaN among the eight FP8 operands     canonical FP32 qNaN    NV if any
or c                                     ``0x7FC00000``         signaling
                                                                NaN (E5M2
                                                                or c), or
                                                                a row
                                                                below
inf x 0 in any product (E5M2 infinity    canonical qNaN         NV
and a zero), also with a NaN elsewhere
infinite terms (products of an E5M2      canonical qNaN         NV
infinity and a non-zero finite value,
and an infinite c; a product with a NaN
operand is a NaN, not an infinite term)
of both signs (inf - inf)
infinite terms, all of one sign, no NaN  infinity of that sign  none
all finite, exact sum T non-zero         round(T) to FP32       OF, NX per
                                                                IEEE 754
all finite, T = 0, every term a zero     that sign              none
(four zero products and c) and all five
zero terms of one sign
all finite, T = 0 otherwise (non-zero    +0, or -0 in RDN       none
terms that cancel, or zeros of mixed
sign)
======================================== ====================== ==========

A zero product ``0 x y`` (y finite) is a zero term with sign
``sign(a) xor sign(b)``. When the four products sum to exactly zero and c
is non-zero, the result is c exactly (no flags). Overflow gives infinity or
the largest finite FP32 number per rounding mode, with OF and NX, as for
FP32 FMA. Tininess is detected after rounding; since a non-zero sum of
products is at least 2^-34 in magnitude, a tiny FP32 result can only be an
exact c, so FDOT4 never raises UF. DZ is never raised. The E4M3 operands
have no infinity, so the infinity rows need an E5M2 source.

Flags and traps are those of FMA: per element the flags of the one fused
operation; an instruction traps when an active element raises an enabled
flag, reporting the lowest such destination element index ``i``; the
history buffer restores VD. FDOT4 takes the lane-compare diagnostic like an
FP32 FMA.

FP8 conversions (MISC class, FUNCT 12 CVT with F8CVT = 1; the misc and
convert pipe chapter gives the exact semantics):

- Widening, FP8 to FP32, FP16 or BF16: SEW = 8 (the FP8 source, format
  F8A), DTYPE 1, 2 or 3, STYPE = 0. Exact: every FP8 value is representable
  in the three destination formats; NaN gives the canonical NaN of DTYPE
  (NV for an E5M2 signaling NaN), infinity and zeros keep their sign.
- Narrowing, FP32, FP16 or BF16 to FP8: SEW = the source width, STYPE 1, 2
  or 3, DTYPE = 0, destination format F8A. Rounded once in the instruction's
  rounding mode (all five). With SAT = 0 overflow follows IEEE 754 per
  rounding mode toward an E5M2 infinity; for E4M3, which has no infinity,
  a result that would be infinite is the E4M3 NaN instead; with SAT = 1 a
  finite overflow gives the largest finite value of the sign (448 or
  57,344), as OFP8's saturation mode defines. OF and NX on overflow in both
  modes. An infinite source gives the E5M2 infinity, or the E4M3 NaN with
  NV, when SAT = 0, and the largest finite value of its sign without a flag
  when SAT = 1.
- F8CVT with FP64 or an integer type on the other side, with both STYPE and
  DTYPE non-zero, or SAT with a widening conversion is illegal. The
  destination group and overlap rules are those of CVT (source width SEW,
  destination width 8, 16 or 32).


Legality
--------

A command is illegal, and completes as TRAP with cause ILLEGAL, when: CLASS or
FUNCT is not listed; a reserved field is non-zero; RM is 5 or 6, or SETRM
names a mode above 4; FMT does not match ``SEW`` (FP64 needs 64, FP32 32,
FP16 and BF16 16; not checked for LOAD and STORE at SEW 8; FDOT4: FMT FP32
and ``SEW`` 32) or ``SEW`` is 8 for a command other than a load, a store or
an FP8 conversion (MISC CVT with F8CVT, FP8 source); F8A, F8B, F8CVT or SAT
is set where the FP8 section does not define it; a LOAD or STORE breaks a
rule of Segmented accesses or Fault-only-first loads; a register group (VD,
and VS1/VS2 where
read) is not aligned to its group size; VSCALAR is set where the table above
does not allow it; WIDEN is set outside the cases above; a MISC CVT names
two integer types, a STYPE whose width is not ``SEW``, a destination group of
more than 8 registers, or a destination group that overlaps the source group
when the source and destination widths differ (for CVT, FMT is not checked); a base address has
bits 63:32 set; the frame is malformed; or the command needs a unit this
build does not contain (see the known-issues list).

Reductions
----------

A reduction (FMA functions 12 to 15) combines the VL active elements of the
source group ``vs2`` (``LMUL`` registers, aligned to ``LMUL``) and a seed
into one result:

- the seed is element 0 of register ``vs1`` (the low ``SEW`` bits of
  ``vs1``; widening: the low 32 bits, an FP32 value);
- the result is element 0 of register ``vd`` (its low ``SEW`` bits;
  widening: the low 32 bits). Every other element of ``vd`` keeps its old
  value, whatever ``VL`` and ``LMUL`` are;
- ``vs1`` and ``vd`` name single registers and need no alignment; ``vd``
  may overlap ``vs1`` or the source group (the sources are read before the
  result is written);
- REDUSUM and REDOSUM round every add once in the instruction's rounding
  mode (``RM``, or the dynamic mode with ``RM`` = 7), with the NaN policy,
  tininess rule and zero signs of section Instruction semantics below;
  REDMAX and REDMIN combine with the maximumNumber and minimumNumber rules
  of MISC MAX and MIN (a NaN operand, quiet or signaling, loses to a
  number; two NaNs give the canonical quiet NaN of the format; -0 is below
  +0; NV when either operand is a signaling NaN; no other flag);
- widening (WIDEN = 1, REDUSUM and REDOSUM only): the sources are FP16 or
  BF16 (FMT), each element is first converted exactly to FP32 (a signaling
  NaN stays signaling), and every add is an FP32 add; the seed and the
  result are FP32. ``SEW`` is 16 and ``VL`` counts the 16-bit source
  elements.

Legality (in addition to the rules of section Legality): ``VSCALAR`` is
illegal; WIDEN is illegal with REDMAX and REDMIN; a widening reduction needs
FMT FP16 or BF16, ``SEW`` = 16 and ``LMUL`` at most 4; a non-widening one
needs FMT to match ``SEW``; ``vs2`` must be aligned to ``LMUL``.

VL = 0: ``vd`` is unchanged (the seed is not written), no flag is raised,
no trap is taken, and the command completes OK.

Flags and traps: the instruction's flags are the OR of the flags of every
add (REDMAX, REDMIN: of every compare) that the order below performs,
including the add of the seed. When a flag whose trap is enabled is among
them, the instruction traps with cause FP, element index 0 and the
instruction's flags (the whole OR), and ``vd`` is restored to its old value
as for any trap.

Ordered sum (REDOSUM): ``acc = seed``; for ``i = 0 .. VL - 1``: ``acc =
acc + element i`` (rounded); the result is ``acc``.

Tree order (REDUSUM, REDMAX, REDMIN). The elements are laid out as they sit
in the group (widening: as the widened FP32 group, element ``i`` in FP32
position ``i``). With ``E = BEAT / SEW`` elements per beat (``SEW`` of the
adds: 32 when widening), element ``i`` is in beat ``i div E`` at position
``i mod E`` of the beat; position ``q`` of a beat is in lane ``q div P``
at position ``q mod P`` of the lane word, ``P = 64 / SEW`` positions per
lane. An element is active when its index is below VL. ``combine(x, y)``
is the rounded ``x + y`` (REDMAX: maximumNumber, REDMIN: minimumNumber)
when both are active, the active one (unchanged, no flag) when only one is,
and inactive when neither is; the result of a combine of an active element
is active. ``combine`` takes the lower-numbered beat, lane or position as
its first operand. Then:

1. Stage A, beats. ``nb`` = the number of beats touched, ``ceil(VL / E)``;
   ``n`` = the smallest power of two at least ``nb``. While ``n > 1``:
   ``h = n / 2``; for every beat ``b < h`` and every position ``q``: beat
   ``b`` position ``q`` = combine(beat ``b`` position ``q``, beat ``b + h``
   position ``q``) (beats at or above ``nb`` hold only inactive elements);
   ``n = h``. Beat 0 is then the result of stage A.
2. Stage B, lanes (of beat 0). For ``d = NLANES / 2, NLANES / 4, .., 1``:
   for every lane ``l < d`` and every position ``p`` of the lane word: lane
   ``l`` position ``p`` = combine(lane ``l`` position ``p``, lane ``l + d``
   position ``p``).
3. Stage C, inside lane 0. For ``d = P / 2, P / 4, .., 1``: for every
   position ``p < d``: position ``p`` = combine(position ``p``, position
   ``p + d``). Position 0 of lane 0 of beat 0 is then the total (active:
   VL > 0).
4. Stage D: result = combine(seed, total).

Written out for the two shipped configurations (``BEAT`` 256 bits, four
lanes; ``BEAT`` 64 bits, one lane):

====================== ===== =========================== ================
configuration, format  E, P  stage B distances ``d``     stage C ``d``
====================== ===== =========================== ================
edge-inference, FP64   4, 1  2, 1                        none
edge-inference, FP32   8, 2  2, 1                        1
(and widening)
edge-inference, 16-bit 16, 4 2, 1                        2, 1
safety-monitor, FP64   1, 1  none                        none
safety-monitor, FP32   2, 2  none                        1
(and widening)
safety-monitor, 16-bit 4, 4  none                        2, 1
====================== ===== =========================== ================

Stage A has ``log2(n)`` levels, ``n`` at most 16 (``LMUL`` 8 of FP32 at
two beats per register; widening: at most 16 widened beats at ``LMUL`` 4).
Example (edge-inference, FP32, ``LMUL`` 1, VL = 16, elements ``e0 .. e15``,
beat 0 = ``e0 .. e7``, beat 1 = ``e8 .. e15``): stage A ``s_q = e_q + e_{q+8}``
for ``q = 0 .. 7``; stage B ``t_q = s_q + s_{q+4}`` (``d`` = 2, lanes 0, 1
take lanes 2, 3), then ``u_q = t_q + t_{q+2}`` for ``q`` = 0, 1 (``d`` = 1);
stage C ``total = u_0 + u_1``; stage D ``result = seed + total``.

The sum of ``x`` and ``y`` is the same value as ``y + x`` in IEEE 754
(with this unit's NaN policy), so only the grouping above, not the operand
order of an add, decides a result; a model reproduces every result bit for
bit by computing exactly these combines, each rounded once.

Instruction semantics, exceptions and traps
-------------------------------------------

Each element raises NV, DZ, OF, UF, NX per IEEE 754-2019 with these rules,
which are Berkeley SoftFloat's RISC-V specialization:

- NaN policy: every NaN result is the positive canonical quiet NaN of its
  format (FP64 ``0x7FF8000000000000``, FP32 ``0x7FC00000``, FP16 ``0x7E00``,
  BF16 ``0x7FC0``). NV is raised for any signaling NaN operand, for
  ``inf x 0`` (also when the addend is a quiet NaN), and for ``inf - inf``.
- Tininess is detected after rounding; UF is raised when the result is tiny
  and inexact.
- Subnormal operands and results are handled exactly; there is no flush to
  zero.
- An exact zero sum has the sign of IEEE 754: ``x + (-x)`` is +0, except in
  RDN where it is -0.
- Integer conversions saturate as described above.

The instruction's flags are the OR over its active elements (index below VL).
An instruction traps when an active element raises a flag whose trap is
enabled: it reports cause FP, the lowest such element index, and its flags.
Load and store faults (MPU permission, misaligned element, SLVERR or DECERR on
a read) are precise traps reporting the lowest faulting element index; when a
bus error and an MPU fault occur in one instruction the lower element index
wins. For a read error the element is the lowest-indexed element with a byte
in the failing AXI beat.

Traps are taken at commit, in order. The trapping instruction's destination
and the destinations of all younger instructions are restored to the values
they held before the trapping instruction (every register beat that any of
them wrote holds its old value, with its old check bits), younger work is
killed (stores not yet committed never reach AXI; reads already on AXI are
drained and discarded), the TRAP response is sent, and every younger command
completes FLUSHED. The TRAP response follows the restore: when the host reads
it, the registers already hold the restored values. The unit then stays
trapped: every command until the next CLRTRAP completes FLUSHED (CLRTRAP
itself completes OK). A CLRTRAP is not issued while an older command is
still uncommitted, so this holds whatever the timing of the host's commands: a
CLRTRAP sent behind a trapping command completes OK and the commands behind
it execute normally. Accrued flags collect the flags of committed OK commands
only.

If a restored word holds an uncorrectable error (it was damaged while it sat
in the history buffer or before it was overwritten), the trapping command
completes MCHECK with cause ECC_UE instead of TRAP (flags and element as for
the trap), and the destinations are unspecified. A restored word whose error
was already reported, because an instruction (the one that overwrote it
included) or the scrubber read it after it was last written, before or after
the save that the restore undoes, is not reported again. A restore that
finds a damaged word whose error was not reported reports it to the safety
manager, once per restore however many such words it writes back. A restore
puts each word back as it was, reported state included: a damaged word that
a read reported stays reported until it is next written, so no later restore
of it reports it again, while a damaged word that only a restore reported is
reported again by every later restore that writes it back (each is a machine
check of its own).

Machine checks (uncorrectable VRF error on an operand, on store data or on
the merge read of a destination's old bytes, residue mismatch, watchdog, AXI
read timeout, lane-compare mismatch) complete the affected instruction as
MCHECK with its cause; its destination is unspecified, the destinations of
younger instructions are restored (they complete FLUSHED and leave no
trace), younger work is flushed and the unit is trapped as above. Every
machine check is also reported to the safety manager, exactly once, also
when the instruction is flushed in the same cycle. For cause ECC_UE that is
one report per instruction whose register-file reads return an
uncorrectable lane word, in the cycle of its first such read, however many
reads, words, beats or ports it uses (its merge read and a second pass
included). A flushed instruction's reads granted up to and including its
flush cycle are reported; a read request of it still waiting after the flush
(held until its grant) reports nothing. Another instruction that reads the
same word makes a report of its own: a later command that machine-checks on
it (after CLRTRAP), or a younger reader that an older fault flushes. Reports
formed in one cycle are each counted: the first keeps the fault latency
(Interrupts and fault outputs), the others follow one per cycle (registers
chapter, Fault sources and levels). An uncorrectable error in
any lane word of a source beat that an instruction reads from the VRF makes
that instruction MCHECK with cause ECC_UE, whether or not the word holds an
active element (a lane past VL; the seed's and the kept destination words of
a reduction). On the merge read of a destination's old bytes, an error in a
lane word that keeps old bytes makes the instruction MCHECK, or the unit
leaves that word unwritten so that its next reader machine-checks; a damaged
word is never written back under new check bits (unit chapters).

- Watchdog: when the oldest command makes no progress for ``WDOG_LIMIT``
  cycles, the command it names completes MCHECK with cause WATCHDOG.
  Progress is a commit, or issue taking a uop while nothing is in flight. A
  legal command can run for a long time without one, so ``WDOG_LIMIT`` must
  exceed the longest run of one command plus the memory latency. The
  longest is an ordered FP16 or BF16 sum at VLMAX: 8 cycles per element
  (FMA pipe chapter, Reductions), about ``8 x VLMAX + 20`` cycles: about
  2,070 cycles in the main configuration (VLMAX 256) and 530 in the
  safety-monitor configuration (VLMAX 64); these figures are computed from
  the dependent-add distance, not measured. If that
  command has issued (it is in the completion queue), commit completes it
  MCHECK, whatever its unit reports later; if it has not issued, the front
  end completes it MCHECK without executing it. An operation still under
  way for it (for example a read burst on AXI) is drained and discarded.
- AXI timeout: a load whose read data is missing ``AXI_TIMEOUT`` cycles after
  its oldest outstanding burst was issued completes MCHECK with cause
  AXI_TIMEOUT. A store whose write response is missing is reported to the
  safety manager only (the store has already completed). The load slot or
  store entry of a missing response stays allocated until the response
  arrives; a late response is drained and discarded. Recovery: after an
  MCHECK or a report with cause AXI_TIMEOUT the host sends CLRTRAP and may go
  on if it knows the interconnect will still answer; otherwise (a response
  that may never come) it must reset the block (``rst_ni``, together with the
  interconnect port) before it sends further memory commands, since the held
  slots never return and a later load or store could wait for them forever.

Memory
------

The MPU checks every element before its burst is issued: when at least one
region is enabled, every byte of an element must lie in an enabled region
(``base <= address <= limit``) that grants the access; otherwise the access
faults (cause LOAD_PERM or STORE_PERM). With no region enabled every access is
permitted. Stores write only the bytes of active elements (exact WSTRB).
Stores reach AXI only after they commit; a write-response error then produces
an extra BUS_ERROR response (host tag and sequence number of the store, cause
STORE_SLVERR or STORE_DECERR), placed in the response stream after the
store's own response; the memory contents written by that store are then
unspecified. A load waits for every older store whose bytes overlap it and
that has not received its write response.

Segmented accesses
------------------

A LOAD or STORE with ``NF`` (bits 42:40) ``= n - 1 > 0`` is segmented with
``n`` fields. Field ``f`` (``0 <= f < n``) of segment ``i`` (``0 <= i < VL``)
is element ``i`` of the register group ``VD + f x LMUL``. Segment ``i``
starts at ``base + i x stride`` (unit stride: ``stride = n x SEW/8``, so the
segments are packed); field ``f`` is at byte ``f x SEW/8`` inside it. In
memory a unit-stride segmented access is the ``VL x n`` elements
``e = i x n + f`` at ``base + e x SEW/8``, any byte-aligned base; a strided
segmented access needs the address of every element aligned to ``SEW/8``
(a misaligned segment faults at its lowest field). Every element width is
legal, SEW 8 included.

Legality (otherwise ILLEGAL): the function is unit stride or strided (an
indexed access with ``NF > 0`` is illegal); ``n x LMUL <= 8``; ``VD`` is
aligned to ``LMUL``; ``VD + n x LMUL <= 32``.

Tail: in every field group the elements at index ``VL`` or above keep their
old values, as for any load. Faults: the MPU, alignment and read-error rules
of a load or store apply to each element; the reported element index
(ELEM) is the lowest faulting **segment** index, ``floor(e / n)`` of the
lowest faulting element ``e`` as the other loads define it (read error: the
lowest-indexed element with a byte in the failing bus beat). A trapping
segmented load restores every field group it wrote; a trapping segmented
store writes nothing. Memory ordering treats a segmented access as one
access of the bytes ``[base, base + VL x n x SEW/8)`` (unit stride) or of
all of memory (strided).

Fault-only-first loads
----------------------

A LOAD with FOF set (unit stride only, segmented or not; FOF on a STORE or on
a strided or indexed LOAD is illegal) reads like a unit-stride load, except
at a fault:

- The trimming faults are MPU permission, SLVERR and DECERR (a unit-stride
  load has no misaligned element). An AXI read timeout or an uncorrectable
  merge read stays a machine check.
- The fault position is the first bus beat (``64 x NLANES`` bits, aligned)
  of the access that faults: it holds a byte that the MPU does not permit,
  or its read returned SLVERR or DECERR. Let ``e`` be the lowest element
  with a byte in that bus beat and ``i = floor(e / n)`` its segment
  (``n = 1`` when not segmented). For a read error ``e`` is the element the
  other loads report; for an MPU fault ``e`` is at or below the lowest
  element with a byte that is not permitted (the load does not read a bus
  beat that holds such a byte, so elements that share it are trimmed too).
- ``i = 0``: the load traps as any load: cause LOAD_PERM, LOAD_SLVERR or
  LOAD_DECERR, and ELEM the segment index of the lowest element that faults
  as for any load (MPU: the lowest element with a byte that is not
  permitted), not that of ``e``.
- ``i > 0``: no trap. Segments ``0 .. i - 1`` are written in every field
  group; elements at index ``i`` or above are not written (they keep their
  old values); read beats past the fault are drained and discarded; ``VL``
  becomes ``i`` for every younger command, and the response (OK) carries
  ``i`` in RESULT.
- Without a fault the response (OK) carries the unchanged VL in RESULT.
  ``VL = 0``: the load completes OK with RESULT 0 and reads nothing.

The new VL is part of the configuration: SEW and LMUL keep their values, a
trap of an older command restores the configuration before the load, and
commands behind the load (in program order) are stamped with the new VL. The
front end holds the decode of every vector command and of SETVL behind a
fault-only-first load until the load has committed (or was flushed); the
other configuration commands pass (command front end chapter, Decode).

Responses
---------

Every command produces exactly one 128-bit response beat on ``m_rsp``, in
program order, except an OK response with SUPP set. ``TLAST`` is high on every
beat.

========= ======= ============================================================
Bits      Field   Meaning
========= ======= ============================================================
2:0       STATUS  0 OK, 1 TRAP, 2 MCHECK, 3 FLUSHED, 4 BUS_ERROR
7:3       FLAGS   the command's flags ``{NV, DZ, OF, UF, NX}``
11:8      CAUSE   0 none, 1 ILLEGAL, 2 FP, 3 LOAD_PERM, 4 STORE_PERM,
                  5 MISALIGNED, 6 LOAD_SLVERR, 7 LOAD_DECERR, 8 STORE_SLVERR,
                  9 STORE_DECERR, 10 ECC_UE, 11 RESIDUE, 12 WATCHDOG,
                  13 AXI_TIMEOUT, 14 LANE_CMP
15:12     --      zero
31:16     HTAG    host tag of the command
47:32     ELEM    lowest faulting element index (TRAP, MCHECK where known)
63:48     SEQ     command sequence number: 0 for the first command after
                  reset, incremented per command frame, modulo 2^16
127:64    RESULT  SETVL: granted VL; GETFLAGS: accrued flags; MISC MVFS:
                  element 0; fault-only-first LOAD: the VL after it;
                  otherwise zero
========= ======= ============================================================

FLUSHED responses carry zero flags, cause and element. ``FLAGS`` is zero on a
command with no FP operation.

Interrupts and fault outputs
----------------------------

``irq_done_o`` is the completion interrupt: set when a command with IRQ set
commits (any status), masked and cleared through the register block.
``irq_fault_o`` and ``fault_level_o`` come from the safety manager:
``fault_level_o`` is 0 (none), 1 (corrected: single-bit ECC), 2
(uncorrectable data fault: residue, double-bit ECC, lane compare) or 3 (loss
of function: watchdog, AXI timeout), the highest active source, held until
software clears it. A residue or ECC error reaches both outputs within 8
``clk`` cycles of the checker seeing it.
