FMA pipe shell
==============

``ogv_fma_pipe #(CFG, PIPE)`` (``rtl/fma/ogv_fma_pipe.sv``) is one FMA
pipe: the operand stage, ``CFG.nlanes`` lane datapaths (``ogv_fma_lane``,
see the FMA lane chapter) and the writeback stage. It never stalls; its
sequencer (``ogv_fma_seq`` in ``ogv_issue``) starts a step only when the
step's operands will be present and its write is allowed. Its launch
interface is ``ogv_fma_beat_if`` (``rtl/fma/ogv_fma_beat_if.sv``, modports
``seq`` and ``pipe``). The VRF reads of a step are requested by the issue
unit in the launch cycle, on the request side (modport ``client_req``) of
the pipe's three ``ogv_vrf_rd_if`` ports; the pipe holds the data side
(modport ``client_data``: read data, ``ce``, ``ue``) of the same ports. File list: ``rtl/fma/pipe.f``, after
``rtl/issue/issue.f`` and with ``rtl/fma/lane.f``.

The pipe is split by function into submodules, each in its own file under
``rtl/fma/`` (flat ports, connected by name); the split adds no register
and no stage:

- ``ogv_fma_pipe``: C0 step record and C1 view register, C1 operand collection
  (forwarding, pass and widening holds), the C2-C8 step records, the
  C2-C8 view shift register beside them, the lanes, the C7/C8 16-bit and tail merge, buses and
  write, residue reports and injection routing;
- ``ogv_fma_opnd``: C1 function mapping, widening spread and addend
  conversion (``ogv_fma_widen_cvt``), lane-compare swizzle and the lane
  input register at the end of C1; FDOT4 (function 16) takes the operands
  of a multiply-accumulate (a = VS1 or the scalar's low 32 bits broadcast to
  every 32-bit word, b = VS2, addend = old VD) and sets the lane's
  ``dot_i`` (``fma_dot_t``: FDOT4 and the FP8 formats ``f8a``, ``f8b`` that
  the sequencer carries in the beat), registered with ``op_i``; an FDOT4 beat
  is an FP32 beat for everything else in the pipe (one pass, early result,
  lane compare, flags per 32-bit element);
- ``ogv_fma_lcmp``: C8 lane-data injection, compare of the pair copies,
  the mismatch hold over the passes of a beat, the registered mismatch
  report and the result summary of a diagnosed instruction;
- ``ogv_fma_cpl``: C8 flag and residue holds over the passes of a beat,
  beat flags and
  lowest trapping element, accumulation over the beats of an instruction
  and the completion register.

Stage map
---------

===== ======================================================================
Stage Work
===== ======================================================================
C0    The sequencer starts a step; the issue unit drives its three VRF
      reads (``rd[0]`` vs1, ``rd[1]`` vs2, ``rd[2]`` old vd; FMA ports,
      always granted) from the launch. The pipe registers the step record
      and the C1 in-flight view (a later pass: from the pass hold).
C1    Operand stage: corrected VRF data arrive; forwarding mux (early,
      final and delayed final buses of every pipe; for a 16-bit first pass
      also this pipe's half buses); the pass hold and the widening source
      hold; scalar broadcast; 16-bit pass selection; widening spread;
      function mapping; the lane inputs (operation and three 64-bit words
      per lane) are registered at the end of C1.
C2-C7 The lane's six stages (lane input register at the start of C2, lane
      result register at the end of C7). In C7 the lane's early result
      (FP32, FP16, BF16, widening) is merged with the old destination and
      driven on ``fwd_early``; a 16-bit first pass drives its half result
      on this pipe's half bus instead.
C8    Writeback: the lane result, merged with the old destination, on
      ``wr`` (always granted: the bank phase reserved the slot at launch)
      and on ``fwd_final``; a 16-bit first pass drives its half result on
      the second half bus and into the result hold. Flags are collected.
C9    The instruction's completion on ``cpl`` after its last beat.
===== ======================================================================

A 16-bit beat has its first pass in C1..C8 of step ``t`` and its second
pass in C1..C8 of step ``t + 2``; its write, early bus and completion are
those of the second pass (10 cycles after the first pass's launch). A beat
of a lane-compare diagnosed instruction runs two or four passes the same
way, two cycles apart (see Lane-compare diagnostic); its write, early bus
and completion are those of its last pass.

Every step record travels with the lane (C2..C8, with the old destination
beat for the tail merge) and is shown to every sequencer through
``ogv_fma_beat_if.flt_*``, the in-flight view: stage ``c`` (C1..C8) writes slot
``flt_slot``, generation ``flt_par``, in ``flt_dist = 8 + 2 r - c``
cycles, ``r`` being the passes of its beat still to start after it (0 for a
single pass and a last pass; 1 for a 16-bit first pass: ``10 - c``; up to 3
for the first pass of a diagnosed FP16/BF16 beat: ``14 - c``), and appears
on the early bus one cycle before when ``flt_early``.

The view of C1 comes from a register of its own, loaded at C0 from the
step being launched (``view_*_q`` in ``ogv_fma_pipe``), not from the C1
record: the sequencers' launch checks start from it and it drives no
datapath logic. A single or first pass takes its fields from ``beat``. A
later pass takes them from the pass hold of its hold index (the bank phase
of the launch cycle): its beat's previous pass started ``PASS_GAP = 2``
cycles earlier in the same phase, and that pass's C1 cycle, the cycle
before this launch, wrote the hold record (a first pass) and the last pass
number (every pass) at that index. The C1 step of the launch cycle has the
other phase, so neither hold of that index changes at the end of the
launch cycle, and the later pass's C1 record reads the same values. The
view's valid is two flops (a single or first pass, a later pass), so that
synthesis does not merge it with the C1 valid, which drives the enables of
the whole C1 datapath. ``ogv_fma_pipe_chk`` asserts in every cycle that
the view equals the fields of the C1 record.

The view of C2..C8 is a shift register of its own beside the stage
records (``vw_*_q`` in ``ogv_fma_pipe``): one flop per stage and field
(valid, write, slot, generation, distance, early bus, half result),
loaded at the end of C1 from the C1 view register and moved with the
stages; the distance counts down by one per stage, so every field of
every stage leaves from a flop. The flush clears its valid and write bits
in the cycle it clears the stage valid bits. It is never decoded from the
stage records (``st_q``), whose valid bits and fields drive the enables and
multiplexers of the whole datapath: the view's flops have the sequencers'
comparators as their only loads. ``ogv_fma_pipe_chk`` asserts in every
cycle that each stage of the view has the valid and write bits of its
stage record and, when the stage holds a step, its slot, generation,
distance, early-bus and half-result fields.

Forwarding
----------

A dependent step launched in cycle ``L`` takes its operand in its operand
cycle ``L + 1`` from:

============================ ========= ===================================
producer state at ``L``      distance  source in ``L + 1``
============================ ========= ===================================
two cycles before its write  6         ``fwd_early`` of the producing pipe
(32/16-bit formats)
one cycle before its write   7         ``fwd_final``
writing in ``L``             8         the operand stage's one-cycle copy
                                       of ``fwd_final`` (a read in the write
                                       cycle does not see the write)
written before ``L``         > 8       the VRF (once ``written`` shows it)
============================ ========= ===================================

For a 16-bit beat (first pass launched in ``P``, second pass in ``P + 2``,
write in ``P + 10``) a dependent 16-bit beat whose first pass launches in
``Q`` takes elements 0 and 1 in ``Q + 1`` and elements 2 and 3 in ``Q + 3``:

===================== ======== ===================== =====================
launch ``Q``          distance first pass operand     second pass operand
===================== ======== ===================== =====================
``P + 6``             6        half bus C7 (this     ``fwd_early`` of the
                               pipe only)            producer's second pass
``P + 7``             7        half bus C8 (this     ``fwd_final``
                               pipe only)
``P + 8``             8        ``fwd_early``         delayed ``fwd_final``
                               (second pass)
``P + 9``, ``P + 10`` 9, 10    ``fwd_final``,        the hold (whole beat)
                               delayed copy
later                 > 10     the VRF               the hold
===================== ======== ===================== =====================

A half bus carries the tail-merged elements 0 and 1 of every lane word of a
16-bit first pass (the upper half of each word is the old value); only a
16-bit first pass of the same pipe takes it, as the other elements are not
there. Its second pass then compares its held read slots with the whole-beat
buses again: the producer's second pass runs exactly two cycles behind its
first, so the whole beat is on ``fwd_early`` or ``fwd_final`` in that cycle;
with no match the pass takes the held operands. With two pipes the bank
phase keeps a dependent step of the same bank at an even distance in the
same pipe, so the C8 half bus is used only with one pipe.

Every pipe watches the early and final buses of every pipe and keeps the
delayed copy of each final bus (the LSU's store-data reader watches the
same buses, without a delayed copy: load-store unit chapter, Store-data
forwarding). It also watches the misc and convert pipe's
bus (``fwd_in_misc``): a step launched in ``L`` while that pipe showed the
beat pending takes it from the bus in ``L + 1`` (misc and convert pipe
chapter, Forwarding). The operand stage compares slot and generation parity
on the FMA buses and slot and the whole two-bit generation on the misc
pipe's bus (the step record carries two-bit generations): the sequencer
launches a step on a bus operand only when every generation older than the
one it reads is written (the scoreboard's ``prev_wr``), so no older writer
of the same parity is in flight, and the pending read keeps every younger
FMA writer of that parity from launching before the read; the misc pipe may
show a younger beat of the same parity (it computes a beat before its write
checks), which the two-bit compare tells apart. Any match therefore carries
the right value. Bus data are whole merged beats (lanes wholly past VL carry the old
value), so a consumer never needs ``lane_we``. A forwarded operand carries
no ECC status; a VRF operand does.

Operand mapping
---------------

``a`` = vs1 element or the scalar broadcast to every element of the source
width, ``b`` = vs2 element, ``d`` = old vd element, ``1.0`` the constant of
the format. The lane computes ``(neg_prod ? -1 : 1) x A x B + (neg_add ?
-1 : 1) x C``, or the rounded product with ``no_add``.

======= ======== ======= ======= ======== ======= =========================
funct   A        B       C       neg_prod neg_add result
======= ======== ======= ======= ======== ======= =========================
ADD     b        1.0     a       0        0       b + a
SUB     b        1.0     a       0        1       b - a
RSUB    b        1.0     a       1        0       a - b
MUL     a        b       --      0        0       a x b (``no_add``)
MACC    a        b       d       0        0       +(a x b) + d
NMACC   a        b       d       1        1       -(a x b) - d
MSAC    a        b       d       0        1       +(a x b) - d
NMSAC   a        b       d       1        0       -(a x b) + d
MADD    a        d       b       0        0       +(a x d) + b
NMADD   a        d       b       1        1       -(a x d) - b
MSUB    a        d       b       0        1       +(a x d) - b
NMSUB   a        d       b       1        0       -(a x d) + b
======= ======== ======= ======= ======== ======= =========================

The product ``b x 1.0`` is exact, so the add forms round once and keep the
IEEE 754 signs of zero sums and the invalid cases. The rounding mode is
``uop.rm`` (resolved by the front end).

16-bit layout
-------------

A lane word holds four 16-bit elements ``e0..e3`` (``e0`` in bits 15:0).
The lane takes one 16-bit element per 32-bit half, in bits [15:0] and
[47:32]. Pass 0 feeds ``e0`` and ``e1``, pass 1 ``e2`` and ``e3``, for
every operand (and the scalar, broadcast to all four). The first pass's
result units and flags are held per hold index (the launch phase, so two
beats can interleave; the merge hold of the Lane-compare diagnostic
section); the written word is ``{p1[47:32], p1[15:0], p0[47:32],
p0[15:0]}``.

Widening spread
---------------

Destination beat ``j`` (FP32 elements) takes source half ``j % 2`` of source
beat ``j / 2``: destination lane ``l``, half ``h`` receives source element
``(j % 2) x 2 x NLANES + 2l + h`` in bits [15:0] of that half, for ``a`` and
``b``. The lane takes a widening addend ``c`` as an FP32 value in the
positions of the FP32 result ([31:0] and [63:32] of the lane word). The
accumulate forms (MACC, NMACC, MSAC, NMSAC) pass the old FP32 destination
word as ``c``. For the add forms (ADD, SUB, RSUB) the addend is the 16-bit
``a`` element of the same destination element (or the scalar), converted
exactly to FP32 in the operand stage by ``ogv_fma_widen_cvt``, one per lane
half, beside the function mapping: FP16 is rebiased, a subnormal is
normalized with the common leading-zero counter, and infinity and NaN keep
their fraction bits in the top of the FP32 fraction, so a signaling NaN stays
signaling (quiet bit clear, payload non-zero) and the lane raises NV; BF16
is the upper half of the FP32 word. The converted value is exact, so the
result is still rounded once.

Tail merge
----------

The sequencer computes the active 16-bit units of each destination beat
(element ``e`` of the beat is active when ``elem_base + e < VL``). A partial
beat always reads the old destination (uncounted read: the writer itself
needs that generation written for WAW anyway). At C7 and C8 the result is
merged per 16-bit unit with the old value; ``lane_we`` is set for every lane
word with an active unit, so the written words are always whole.

Completion
----------

Per instruction, over the steps that close a beat, in launch order:

- ``flags`` = OR of the flags of the active elements;
- ``trap`` when an active element raised a flag enabled in
  ``uop.trap_en``; ``elem`` = the lowest such index (the minimum over beats,
  as widening beats are not in element order); cause ``CAUSE_FP``;
- ``mcheck`` when a VRF operand read from the VRF had an uncorrectable error
  (``rd[k].ue``) in a lane word of a beat with an active element (widening:
  any lane of such a beat); cause ``CAUSE_ECC_UE``, ``trap`` cleared, element
  not known (0);
- ``mcheck`` with cause ``CAUSE_LANE_CMP`` when a diagnosed instruction's
  pair copies differed on a pass (see Lane-compare diagnostic below);
- ``mcheck`` when a residue checker of any lane mismatched on a beat of the
  instruction (the lane's ``res_err_o`` with the beat's result; for a beat of
  several passes, any pass), whatever its elements' activity; cause
  ``CAUSE_RESIDUE`` (``CAUSE_ECC_UE`` when both), ``trap`` cleared, element 0.
  Every checker's error of a beat, the normalizer's and the rounders'
  (compared in C7) included, is on the lane's ``res_err_o`` in C8 with the
  beat's result, so the completion takes it with the beat at C8 and does not
  wait a cycle.
  Commit completes the instruction MCHECK (its own destination unspecified),
  restores the younger writers' destinations and flushes the younger work
  (commit chapter, Machine checks). A machine-check completion (either cause)
  carries zero flags and element 0: the computation is not trusted.

Residue reports: each residue checker of each lane reports on its own
``res_fault`` port (``ogv_fault_if``, index ``lane * FMA_NCHK_LANE + sub *
FMA_NCHK_SUB + checker``; info: source RESIDUE, this pipe, the lane, the
block code of ``ogv_pkg::fma_chk_block`` and the sub-datapath), one cycle
after the stage in which it compares (FMA lane chapter, Residue checking:
the normalizer and the rounders compare in lane S6, pipe cycle C7, on the
S5 operands registered at the end of S5, and report in C8), one pulse per
mismatch. The report does not depend on what
happens to the beat in the pipe: a beat flushed in the cycle of its check,
or before, is still reported, exactly once, while its completion is dropped
with the flush (the response is the one commit gives a flushed instruction).
``inject_i`` (the safety manager's one-shot request) with TARGET residue,
this pipe and lane L arms the flip in lane L for the block and sub-datapath
it names; the lane applies it once, at the next valid beat that block
checks.

``cpl`` is valid the cycle after the last beat is written. ``ctl.flush``
clears every stage valid bit, the holds' users and the completion state: no
write, no early or final bus and no completion after it, and none in the
flush cycle itself.

Lane-compare diagnostic
-----------------------

Issue marks the FMA instruction it pushes into a pipe queue while the safety
manager is armed (``fma_uop_t.lc``, ``ogv_fma_beat_if.lc``) when it is
diagnosable: FP32, widening FP16/BF16 to FP32, FP16 and BF16 in every
configuration, FP64 with at least two lanes. The only FMA instruction taken
while armed that is not diagnosable is FP64 with one lane: it runs as usual
and the status reports NOT_DIAG. A widening instruction's steps
(source-reading and held-source steps) each run two passes; a later pass
takes its operands from the hold, never from the widening source hold.

Scheme: the sequencer runs every step of a diagnosed instruction as several
passes with the 16-bit multi-pass mechanism: the first pass reads the
operands (the scoreboard sees one launch with its counted reads) and keeps
record and operands in the hold of its hold index; every later pass starts
exactly two cycles after the one before, takes record and operands from
that hold, and the last pass writes the beat once. Passes per beat
(``ogv_issue_pkg::npass``):

================================ ====== ===================================
instruction                      passes write after the first pass
================================ ====== ===================================
not diagnosed, FP64 and FP32     1      8 cycles (``FMA_WLAT``)
not diagnosed, FP16 and BF16     2      10 cycles (``FMA_WLAT16``)
diagnosed FP64, FP32, widening   2      10 cycles
diagnosed FP16 and BF16          4      14 cycles (``FMA_WLAT_LC16``)
================================ ====== ===================================

A pass ``n`` of a beat starts ``2n`` cycles after its first pass, so two
beats interleave (first passes in ``t`` and ``t + 1``) and the lane is busy
every cycle: a diagnosed FP16/BF16 instruction takes four lane cycles per
destination beat, a diagnosed 32- or 64-bit instruction two. The write slot
is reserved as for a 16-bit beat (the same bank phase: the distances are
even). The operand stage swizzles the lane inputs after the function mapping
(pass ``n``: bit 0 the copy, bit 1 the 16-bit half):

============= ================================ ==============================
lanes         pass 0, 1 (FP32, widening,       FP16, BF16: pass n = 0..3
              FP64: the two passes)
============= ================================ ==============================
pair 2k, 2k+1 pass 0: both lanes take lane     both lanes take lane
              2k's inputs; pass 1: lane        ``2k + n[0]``'s inputs of the
              2k+1's                           16-bit half ``n[1]`` (elements
                                               ``2 n[1]`` and ``2 n[1] + 1``
                                               of the lane word, in bits
                                               [15:0] and [47:32])
one lane      pass 0: both 32-bit halves take  both halves take element ``n``
              the low half's inputs (element   of the lane word (the half
              0); pass 1: the high half's      ``n[0]``'s input of the 16-bit
              (element 1)                      half ``n[1]``)
============= ================================ ==============================

So with two or more lanes the four passes of an FP16/BF16 beat compute, in
both lanes of each pair: elements 0 and 1 of lane 2k's word, elements 0 and
1 of lane 2k+1's word, elements 2 and 3 of lane 2k's word, elements 2 and 3
of lane 2k+1's word; with one lane the two sub-datapaths compute elements 0,
1, 2 and 3 of the word in turn.

At the writeback stage (C8) of each pass the pair's two 64-bit results and
both flag sets are compared (one lane: the two 32-bit halves for FP32 and
widening, the two 16-bit results in bits [15:0] and [47:32] for FP16 and
BF16, and the flags of the two sub-datapaths), whatever the elements'
activity (both copies have the same inputs). Every 16-bit unit of the
written beat comes from the copy of its own lane (one lane: its own
sub-datapath) in the pass that computed it:

============================ =============================================
instruction                  unit ``e`` (0..3) of lane ``l``'s word from
============================ =============================================
FP16/BF16, not diagnosed     pass ``e[1]`` (lane ``l``, bits
                             ``[32 e[0] +: 16]``)
FP32, widening, FP64         pass ``l[0]`` (lane ``l``, the unit's own
diagnosed, two or more lanes bits)
FP32, widening diagnosed,    pass ``e[1]`` (the unit's own bits: the low
one lane                     half from the wide path, the high half from
                             the narrow path)
FP16/BF16 diagnosed, two or  pass ``{e[1], l[0]}`` (lane ``l``, bits
more lanes                   ``[32 e[0] +: 16]``)
FP16/BF16 diagnosed, one     pass ``e`` (bits ``[32 e[0] +: 16]``: the
lane                         sub-datapath ``e[0]``)
============================ =============================================

The pipe keeps per hold index the merged units and their flags: every pass
but the last stores at C8 the units it computed; the last pass takes its own
units live and the others from that hold (C8 write and final bus; the C7
early bus of the last pass takes the same merge, the pass before having
stored its units at C8 one cycle earlier). The flags and the lowest
trapping element come from the same copies. A diagnosed instruction is not
on the half buses, and its first pass never takes a half result.

A mismatch in a pass gives one registered report on ``lc_fault``
(``ogv_fault_if``, source LANE_CMP; pipe, LANE the even lane of the lowest
mismatching pair (0 with one lane), BLOCK the destination beat index mod 16,
SUB bit 0 of the pass: 0 for the passes that compute lane 2k's (one lane:
the low half's or the even element's) elements, 1 for lane 2k+1's) one
cycle after C8, also for a beat flushed in that cycle, and the instruction
completes MCHECK with cause ``CAUSE_LANE_CMP`` (after ``CAUSE_ECC_UE`` and
``CAUSE_RESIDUE``), zero flags and element 0. The completion of a diagnosed
instruction pulses ``lc_end_o`` with ``cpl`` (also in a flush cycle, when
``cpl`` itself is withdrawn).

Result summary: ``ogv_fma_lcmp`` counts the passes of the diagnosed
instruction compared at C8 and keeps the first mismatching pass (the first
in time; in it the lowest mismatching pair): its destination beat (mod 16),
pair (even lane), pass number within the beat (0 to 3), whether the results
differed and whether the flags differed. It drives them on ``lc_res_o``
(``ogv_safety_pkg::lc_res_t``, with the passes per beat, 2 or 4), valid with
``lc_end_o``, and clears them after ``lc_end_o`` and on ``ctl.flush``
(the passes at C8 in the flush cycle are compared and reported, and the
summary is dropped: a flushed diagnostic has no result). The safety manager
takes it into LC_RESULT (registers chapter).

Data injection: ``inject_i`` with TARGET 3 (lane data), this pipe, lane L
and SUB arms a flip of bit ``32 x SUB`` of lane L's result at C8; it is
applied once, at the next pass of a diagnosed instruction reaching C8 (it
changes the compared and the written value; the residue checkers, inside
the lane, do not see it). Bits 0 and 32 are in the compared fields of every
format (FP16 and BF16: the two 16-bit results). Any later injection request
to this pipe replaces an armed flip.

Cost: a diagnosed instruction takes two lane cycles per beat (FP16/BF16:
four) and its dependent distances follow from the pass timing (derived, not
measured): 8 for FP32 from the early bus of the last pass, 9 for FP64 from
its final bus, 12 for FP16/BF16 from the early bus of the fourth pass.
Unarmed instructions keep the figures below (``test_perf_fma_latency`` and
``test_perf_fma_kernel`` run unarmed). A diagnosed FP16/BF16 beat writes 14
cycles after its first pass: the writeback network's drain bound counts it
(writeback chapter, Bounded wait). The lane-input swizzle adds a 2:1
multiplexer at the end of C1 and the merge a 2:1 multiplexer per 16-bit unit
at C7 and C8 (timed with the whole pipe: see Timing).

Reductions
----------

The four reductions of the programming model (REDUSUM, REDOSUM, REDMAX,
REDMIN; chapter Programming model, Reductions) run in an FMA pipe, all four:
the sums through the lane's adder and rounder, the maximum and minimum
through a compare-select in the operand stage whose result passes the lane
unchanged. The misc and convert pipe runs none of them; REDMAX and REDMIN
follow its maximumNumber and minimumNumber rules (misc and convert pipe
chapter, MIN and MAX). A reduction occupies its pipe's sequencer from its
first step to its last; the other pipe keeps executing other work.

Blocks:

- ``ogv_fma_red_seq`` (``rtl/issue/``, in each ``ogv_fma_seq``): the
  reduction sequencer. For a reduction at the head of the pipe's queue with
  VL > 0 it offers one step at a time in program order; the step's fields
  (reads, slots, generations, write, passes, format, function, activity,
  operand sources) are loaded into registers when the step before it
  launches, so the sequencer's launch checks see flops, as for any step.
  ``ogv_fma_seq`` passes the offered step through its own launch checks
  (read after write on every read, write after write and write after read
  on the write, bank phase of the reads and the write, write order, the
  writeback hold) and adds one term, the presence of the step's partial
  operands. A reduction with VL = 0 is the usual step without reads or
  write.
- ``ogv_fma_red`` (``rtl/fma/``, in C1 of ``ogv_fma_pipe``): the reduction
  operand stage. It holds the source hold (two entries, each an ``x`` and a
  ``y`` beat with their uncorrectable-error bits, written at the end of C1
  of a read step from the corrected or forwarded read data of ports vs1 and
  vs2) and the partial-result hold (``LMUL_max x beats per register / 2`` =
  8 beats in both shipped configurations, written at the end of C8 of the
  last pass of a step that keeps its result). For a reduction step it
  selects ``x`` (port vs1: the VRF seed, a source-hold beat, this pipe's C7
  result, its C8 result, or a partial-hold entry) and ``y`` (port vs2: the
  same sources but the VRF), passes ``y`` through the swap network, replaces
  the inactive elements of ``y`` by the additive identity, and for REDMAX
  and REDMIN combines ``x`` and ``y`` by the compare-select. Its outputs
  replace the two source operands in front of the function mapping
  (``ogv_fma_opnd``); every other step's operands pass unchanged. Every
  operand word of a reduction step is defined: a read step, which names
  the partial hold but takes no partial (the sequencer does not wait for
  the entry), takes zero for ``x`` and ``y``; port vd is zero for every
  step that does not accumulate (a later ``mac`` pass takes the
  accumulator hold); and a step that does not read vd merges zero, not the
  unread port's data, into its result's inactive elements, which later
  steps take as operands. No result changes; the gate-level test, started
  from X, shows that no unwritten register reaches a valid lane beat.

Swap network. Lane ``l`` of ``y`` takes the word of lane ``l xor dl``
(``log2(NLANES)`` levels of 2:1 multiplexers), then 16-bit unit ``u`` of
each word takes unit ``u xor um`` (two levels: the quarters, then the
halves of the lane word). The sequencer sets ``dl`` and ``um`` per step:
stage B distance ``d`` is ``dl = d``, stage C distance ``d`` is ``um = d``
in elements (``um = 2`` for FP32 ``d = 1``; ``um = 2`` then ``1`` for 16-bit
``d = 2, 1``), the ordered sum's element ``q`` of a beat is ``dl = q div
P``, ``um`` = the element's unit offset in its word (it moves the element to
position 0), and the widening level-1 add of two halves of one source beat
moves the upper half down (``dl = NLANES / 2``; one lane: ``um = 2``). The
swap's inputs are the holds and this pipe's C7 and C8 results, never the
VRF read data, so the VRF-to-lane-input path gains only the final
selection multiplexer.

Combine with an inactive element. The tree's ``combine(x, y)`` returns the
active operand unchanged when only one is active. Since ``x`` is always the
lower-numbered element, ``y`` active implies ``x`` active; an inactive
``y`` element is replaced by the identity of the format (-0, whose top
16-bit unit is ``0x8000``; +0 in RDN), so that the add ``x + identity``
returns ``x`` exactly with no flag (the sum of two zeros of opposite signs
is +0 except in RDN, hence the two identities). For a signaling NaN ``x``
the add raises NV and returns the canonical NaN where the tree order passes
``x`` on unchanged; every element is added again later (stage D adds the
seed to the total), where the tree order raises the same NV and gives the
canonical NaN, so the result and the OR of the flags are the same bit for
bit. An element inactive in ``x`` (and so in ``y``) is computed from
whatever the lane holds and not counted (its units are inactive in the
step's ``act16``: no flags, not the result). REDMAX and REDMIN keep ``x``
where ``y`` is inactive in the compare-select itself; their lane add of
the identity returns the compare result exactly.

Step program of the tree order (``nb`` beats touched in the add layout,
``n`` the power of two at least ``nb``, ``h1 = n / 2``; widening: beats of
the widened FP32 group, source beat ``w div 2`` half ``w mod 2``):

======================= =========================================================
level 1, ``n`` = 1      one read of beat 0 into the source hold, no add (widening:
                        one widening add of the beat's lower half and the
                        identity)
level 1, ``n`` = 2      beat 0 read on port vs1, beat 1 on port vs2 (two banks:
                        two read steps), one add into partial 0 (widening: one
                        read, one add of the two halves with the upper half moved
                        down by the swap)
level 1, ``n`` >= 4     in groups: read steps of the pairs (``b``, ``b + h1``),
                        both ports in one step (the same bank), into the two
                        source-hold entries, then the adds of the entries into
                        partials ``b`` (widening ``n`` >= 8: each source pair gives
                        the adds of both halves; ``n`` = 4: the two source beats
                        read in two steps, two adds)
levels ``h = h1/2..1``  add of partials ``b`` and ``b + h`` into partial ``b``
stage B ``d``           add of partial 0 and partial 0 swapped by ``dl = d``
                        (flags of lanes ``l < d`` only)
stage C ``d``           add of partial 0 and partial 0 swapped by ``um``
                        (flags of positions ``p < d`` of lane 0 only)
stage D                 add of the seed (vs1 beat 0, read on port vs1) and
                        partial 0; reads the old vd beat 0 and writes vd beat 0
                        (only the units of element 0 active)
======================= =========================================================

A read step is a single pass with no active unit and no write: its lane
pass computes nothing that is used (no flags, no result), and its read data
are in the source hold at the end of its C1 cycle. A level-1 add after
its reads takes the hold the next cycle. Each beat of the source group is
read exactly once (the scoreboard's counted read of that beat), the seed
once, the old vd beat 0 once (uncounted, for the tail merge).

Ordered sum: a read step of source beat 0, the add of the seed (port vs1)
and element 0, then the adds of elements 1 .. VL-1 in order, each taking
the sum so far and element ``i`` of the source hold entry ``(i div E) mod
2`` moved to position 0 by the swap; the read of beat ``b + 1`` follows the
add of the first element of beat ``b`` (the entry it overwrites held beat
``b - 1``, whose last element was added before). The last add reads the old
vd beat 0 and writes vd beat 0. A widening ordered sum adds with the
widening multiply-add ``1.0 x element + sum`` (the lane's accumulate form
with the FP32 sum as its addend), which rounds once like the add.

Partial operands. Each partial-hold entry has a counter of the cycles until
its producing step's last pass has written the hold (set to
``step_wlat(np) - 1`` when the producer launches). A step launched with the
counter at 2 takes the partial from this pipe's C7 result in its operand
cycle (not FP64), at 1 from the C8 result, at 0 from the hold. The
dependent-add distance of a reduction is therefore that of the FMA
pipe's dependent FMA: 6 cycles for FP32 and widening (7 for FP64, 8 from the
first pass for FP16/BF16, whose beats run two passes). The step's source
codes are fixed at its launch from the counters. Partials are not written
to the VRF and are not on the forwarding buses of other pipes.

Passes, residue, lane compare. Every add runs the lane's adder, normalizer
and single rounder in the instruction's rounding mode, once per element, so
every residue checker checks every pass. A lane-compare diagnosed reduction
runs every add step (the last included) as two passes (four for FP16/BF16),
as any diagnosed instruction, compared at C8; read steps run one pass and
are not compared (they produce nothing that is used).

Completion. The flags of every add that the tree order performs and the
compare's NV (REDMAX, REDMIN; carried in the step record to C8) are OR-ed
over the steps; a reduction traps when the OR has an enabled flag, and
reports element 0. A step's flags come from the units active in its
``act16`` that are also its flag units (``ogv_fma_red_pkg::flag_units`` of
the step fields ``flim`` and ``flog``): every unit, except in stages B and C
(``flim`` set), where only the units below ``2^flog`` count, the units of
the combines the order performs: at stage B distance ``d`` the lanes ``l <
d`` (``flog = log2(d) + 2``, four units a lane), at stage C distance ``d``
the positions ``p < d`` of lane 0 (``flog = log2(d) + log2(W / 16)``). The
other lanes and positions compute sums or compares of values the order
throws away (a lane ``l >= d`` adds the word of lane ``l xor d``); they
raise no flag and take no trap. ``act16`` of a stage B or C step keeps every
unit of an element below VL: it selects the step's results into the partial
hold, whose units outside the flag units no later step reads. The flag units
are a decode of the step record's flops, beside the unit flags at C8 and
beside the compare's NV at C1. An uncorrectable error in a source beat read
into the source hold is carried with the entry to the add that uses it
(machine check ECC_UE), as is one on the seed or the old vd beat. The
completion is after the last step, as for any instruction.

Issue and scoreboard: the issue chapter, Reductions. A flush clears the
sequencer's program and the stage valids; the holds need no clearing (a
reduction writes every entry before it reads it).

Timing. The new C1 logic sits between the forwarding multiplexer and the
function mapping: on the VRF and bus path of ports vs1 and vs2 it adds one
2:1 multiplexer (the reduction's selection); the swap network, the
identity and the compare-select start from the holds' registers and from
this pipe's C7/C8 merged results. The step fields arrive with the launch
(``ogv_fma_beat_if.red``) and end in the C0 step record, like the other
fields; the pipe has no new output. In the issue unit the reduction step's
reads, slots and generations are registers of ``ogv_fma_red_seq``, ahead of
the one 2:1 multiplexer that replaces the beat geometry, so the FMA launch
path (launch checks to ``fma_rd.req``) starts from flops as before; its
added terms are the presence of the partial operands (from the entry
counters, registers) and the reduction's wait at the head. The pipe's
synthesis with the reduction stage is in Timing below.

Latencies
---------

=============================== ===========================================
launch to write                 8 cycles (16-bit beats: 10 from the first pass;
                                diagnosed FP16/BF16 beats: 14)
launch to early bus             7 cycles (32-bit and 16-bit formats)
16-bit first pass to half buses 7 and 8 cycles (this pipe only)
dependent FMA distance          FP32/FP16/BF16 6, FP64 7
last step to completion         9 cycles
=============================== ===========================================

The dependent distances are the specification's targets (issue of a beat to
issue of the dependent beat; for a 16-bit beat, the launch of its first
pass). ``test_issue_latency`` measures them as launch-to-launch distances of
beat 0 of a chain of accumulations into one register.

``perf_beat_o`` pulses once per destination beat started, in the beat's
C1 cycle (a flop loaded at the launch: a writing single or first pass).
The sequencer launches nothing in a flush cycle, so every launch reaches
C1 and the count equals the launch count, one cycle later.

Checks
------

``ogv_fma_pipe_chk`` (bound by ``rtl/issue/ogv_issue_bind.sv``): the bank
phase rule on every VRF read and every reserved write, no launch in a flush
cycle, every later pass two cycles after a pass of its beat, a second pass
finding on a whole-beat bus every operand its first pass took from a half
bus (not in a flush cycle: the flush withdraws the buses and the beat is
cleared), the write granted, no write in a flush cycle, the C1 view
register equal to the C1 record's write, slot, generation, distance,
early-bus and half-result fields whenever C1 holds a step (and its valid
to the C1 valid in every cycle), the C2..C8 view shift register equal to
the stage records in the same way (``a_view_st_valid``, ``a_view_st_rec``), ``perf_beat_o`` high exactly when C1
holds a writing single or first pass, lane
valid outputs present for every C7/C8 record; a later lane-compare pass at
C8 two cycles after a lane-compare pass, a lane-compare beat written only
by its last pass, a lane-compare report only the cycle after a lane-compare
pass at C8. The FMA read ports' grants are checked where the requests are
driven, in ``ogv_issue_chk``. A fault planted in a copy of the repository
(the C1 view of a later pass taking the hold's last pass number without
adding one) fails ``a_view_rec`` in ``test_issue_fp16`` (CONFIG 1, ``python
dv/tests/issue/run.py 1 test_issue_fp16``, RTL of commit 0d93e5c). Its
checks, like those of
``ogv_issue_chk`` and
``ogv_issue_sb_chk``, start with the first reset: before it the stage
valid bits and the checker inputs hold random initial values in simulation.

Timing
------

With the reduction operand stage (``ogv_fma_red``) and the reduction fields
of the step record: ``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash
syn/run_synth.sh edge ogv_fma_pipe_syn`` on the RTL of commit 5d2c2b0 was
started and had not finished after two hours (Yosys past its resource
sharing, machine load 35 to 40); there is no figure for it yet, so the
250 ps margin of the pipe with the reductions is not shown. The figures
below are of the RTL before the reductions.

The pipe alone is synthesized and timed through the flat-port wrapper
``syn/wrap/ogv_fma_pipe_syn.sv`` (``bash syn/run_synth.sh edge
ogv_fma_pipe_syn``: the flow's synthesis and OpenSTA at the slow corner WC,
post-synthesis, no placement or wires, 2,500 ps clock, every port with the
constraints' I/O budget of 20% of the period). The wrapper instantiates
pipe 0 of the main configuration (``CFG_EDGE``: four lanes, two pipes) and
drives the pipe's own early and final buses back into its forwarding inputs,
as ``ogv_top`` does; the other pipe's buses, the misc pipe's bus, the VRF read
data and ``ctl.flush`` are input ports (arrival 500 ps), the VRF write
grant is tied high; the VRF read requests are not ports of the pipe (the
issue unit drives them). The wrapper is not in the design file list, so ``make lint`` only
format-checks it (as the other wrappers).

Changes for the margin (the architecture chapter's 250 ps, Timing between
units). On the RTL of commit 8c37353 the pipe had +8.9 ps (below). The
lanes' normalizer and 32-bit rounder residue checks now compare in lane S6
(pipe C7) on operands registered at the end of S5 (FMA lane chapter, Residue
checking); their errors still reach the lane's ``res_err_o`` in C8 with the
beat's result, so the completion takes them with the beat and does not
wait, the per-checker report on ``res_fault`` comes one cycle later (C8)
and its latency to the fault outputs, counted from the compare, is
unchanged. The completion's lowest trapping element is chosen by a balanced
tree among element indices and their order against the accumulated lowest
element, both formed beside the unit flags, so that no adder or comparator
follows the trap-enable match (the +242.3 ps path below). The lane's S1
exponent sums use carry-save and parallel-prefix adders (commit 9292a39).

Result on this RTL: not measured. The synthesis of the pipe on the RTL of
commit 7d3550e (``TMPDIR=/tmp nice -n 10 env NUM_CORES=2 bash
syn/run_synth.sh edge ogv_fma_pipe_syn``) was started but had not finished
when this was written (Yosys still in its generic optimization after more
than 1 h 30 min, on the shared machine at a load of 26 to 34), so the
250 ps margin of the pipe is not shown. What was measured: the lane alone
on the same RTL (FMA lane chapter, Timing) has every moved check at +713.8
ps or more, the FP64 rounder's check in S6 (unchanged) at +317.5 ps and its
worst path, +105.2 ps, on the S1 input path from ``op_i`` (500 ps input
delay; in the pipe that input is the operand stage's register). On the RTL
of commit 8c37353 the lane checker paths came out up to 160 ps slower in the
pipe than in the lane alone, so the FP64 rounder's check is the lane path
to watch in the pipe; if it falls below 250 ps, the next step is
``REG_CHK = 1`` for it too, with its error reaching the completion one cycle
after the beat's result.

``make synth`` on the RTL of commit bb73575 (the C1 view register and the
write request without the flush gate included), each pipe as elaborated in
``ogv_top`` and synthesized alone with the SDC's port budgets: pipe 0
295,161 cells, setup WS +272.1 ps; pipe 1 +244.4 ps, under the 250 ps
margin, on the FP64 rounder's residue check in S6 of lane 0 (``nexp_w_s6``
to ``rnd_w_err_q``), the path named above; hold WS +46.3 ps. In the whole
design (same run) the worst path, -430.1 ps, starts at a C2..C8 stage
record field of a pipe: the in-flight view of those stages is decoded from
the datapath's stage records, and ABC buffers the decoded net as a chain of
about 20 BUFx2 (1.29 ns) before the ``beat.flt_*`` port; the C1 view, from
its own register, leaves at 131 to 284 ps. The C2..C8 view is now a shift
register of its own beside the stage records (Stage map, above), so
every view output leaves from a flop whose only loads are the sequencers'
comparators; the whole design has not been synthesized on that RTL (see
the figures of the pipe alone below).

The RTL of commit 0d93e5c (the C1 view register, the VRF read requests
driven by the issue unit, ``perf_beat_o`` from a flop) was not measured
either: ``TMPDIR=/tmp NUM_CORES=2 nice -n 10 bash syn/run_synth.sh edge
ogv_fma_pipe_syn`` was started and stopped after 50 minutes, still in the
Yosys front end (slang elaboration, 6 minutes of CPU time at a load
average of 22 to 26 on the shared machine); it gave no figure. By the RTL,
the view's outputs leave from their own flops, whose only loads are the
output ports, and no output is behind the C1 hold select;
the 250 ps margin of the pipe stays to be shown by that run.

With the C2..C8 view shift register (RTL of commit 68458e9): ``TMPDIR=/tmp
NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge ogv_fma_pipe_syn`` was
started and stopped after 1 h 32 min, still in Yosys's resource sharing on
the loaded machine; it gave no figure, so the pipe's 250 ps margin on this
RTL is not shown. By the RTL, every ``beat.flt_*`` output now leaves from a
flop whose only load is the output.

Earlier result, on the RTL of commit 8c37353 (wrapper of commit dec4d09), run with
``NUM_CORES=1`` on the shared 8-core machine (the synthesis took about 1 h
30 min at a load average of 16 to 26): 289,442 cells, 34,061 square
micrometres; worst setup slack +8.9 ps, total negative slack 0, worst hold slack +46.5 ps.
No path fails. Worst setup slack per group of endpoints, from OpenSTA on the
same netlist and constraints (``report_checks`` to the named registers or
ports):

- lane registers (C2..C7), +8.9 ps: inside lane 2, the registered wide
  normalization shift (S5) through the normalizer, the PREC 24 rounder and
  its residue check into ``rnd_lo_err_q`` (FMA lane chapter, S5); lane 0
  +19.9 ps, lane 1 +27.8 ps, lane 3 +32.4 ps;
- completion register (``ogv_fma_cpl``), +242.3 ps: a step record register
  (``st_q``) through the unit flags, the trap-enable match over the 16 units,
  the element index add and the minimum compare into the element field;
- operand stage, lane input registers (``ogv_fma_opnd``), +426.3 ps:
  ``flush_i`` (input, 500 ps) through the valid of this pipe's own buses, the
  forwarding select chain, the widening spread and the addend converter
  (``ogv_fma_widen_cvt``: leading-zero count, shift) into the lane addend
  register ``lc_o``. The same endpoints from the VRF read data ports
  (``rd_rdata_i``, 500 ps): +645.3 ps; from the other pipe's bus ports:
  +645.2 ps; from the misc pipe's bus (two-bit generation compare): +512.3
  ps; from registers (a step record register, ``st_q``, through the
  forwarding select): +569.2 ps;
- outputs, +567.6 ps: ``flt_dist_o`` (the in-flight view of C1: hold record
  select, pass count);
- pipe registers (holds, step records), +751.6 ps: ``flush_i`` to the 16-bit
  pass hold ``hold_opnd_q``;
- lane compare (``ogv_fma_lcmp``), +1,141.3 ps: the C8 pair compare into the
  mismatch hold.

A one-lane exploration run (a local copy of the wrapper with one lane and
two pipes, not committed) gave 78,170 cells and +129.0 ps (the same lane
residue checks); its operand stage was at +360.5 ps. The lane alone gives
+169.2 ps at the wide normalizer's residue check (FMA lane chapter), the same
S5 logic: in the four-lane pipe's netlist these checker paths come out up to
160 ps slower (a different mapping of the same RTL; the cause was not
examined).

Timing budget
~~~~~~~~~~~~~

Outputs of ``ogv_fma_pipe`` (names of the unit's interface ports). The
in-flight view of C1 and ``perf_beat_o`` leave from flops of their own.
The other outputs that are not driven from a flop are bounded by the
worst output of the run on the RTL of commit 8c37353, whose logic in front
of them is the same: 1,432.4 ps (+567.6 ps against the 500 ps output
budget; on that RTL at ``beat.flt_dist`` of C1, an output that the view
register drives here); arrivals per output were not measured:

======================================== ============================================
output                                   driven from a flop, or latest arrival
======================================== ============================================
``beat.flt_valid``                       driven from a flop (C1: OR of the two view
                                         valid flops; C2..C8: the view shift
                                         register's valid flops)
``beat.flt_wr``, ``beat.flt_slot``,      driven from a flop: C1 the view register,
``beat.flt_par``, ``beat.flt_dist``,     loaded at C0; C2..C8 the view shift
``beat.flt_early``, ``beat.flt_half``    register (no other load than the output)
``wr.req``                               from the C8 record registers (no flush
                                         gate) <= 1,432.4 ps
``fwd_final.valid``                      feed-through from ``ctl.flush`` (table
                                         below); from the C8 record registers
                                         <= 1,432.4 ps
``wr.slot``, ``wr.par``, ``wr.tag``,     driven from a flop (C8 step record)
``fwd_final.slot``, ``fwd_final.par``
``wr.wdata``, ``fwd_final.data``         <= 1,432.4 ps (C8: lane-data injection,
                                         the merge of the passes, the tail merge)
``wr.lane_we``, ``fwd_final.lane_we``    <= 1,432.4 ps (OR of the C8 record's unit
                                         activity)
``fwd_early.valid``                      feed-through from ``ctl.flush``; from the
                                         C7 record registers <= 1,432.4 ps
``fwd_early.slot``, ``fwd_early.par``    driven from a flop (C7 step record)
``fwd_early.data``,                      <= 1,432.4 ps (C7: merge of the passes,
``fwd_early.lane_we``                    tail merge)
``cpl.valid``                            feed-through from ``ctl.flush``; from the
                                         completion register <= 1,432.4 ps
``cpl.cpl``                              driven from a flop (completion register)
``res_fault[*].valid``                   driven from a flop (checker error
                                         registers), except checker 7 of a lane's
                                         wide path: the OR of the 32-bit and the
                                         FP64 rounder's error registers,
                                         <= 1,432.4 ps
``res_fault[*].info``                    constant (source, pipe, lane, block, sub)
``lc_fault.valid``, ``lc_fault.info``    driven from a flop
``lc_end_o``                             <= 1,432.4 ps (AND of two
                                         completion-register flops)
``lc_res_o``                             driven from a flop
``perf_beat_o``                          driven from a flop (loaded at C0 from the
                                         launch: valid, not a later pass, writing)
======================================== ============================================

The pipe drives no VRF read request: ``rd[*].req`` and ``rd[*].slot`` are
driven by the issue unit (issue chapter, Timing budget), and the pipe's
modport of the read ports (``client_data``) has only the read data and
error bits. Every input ends in flops of the pipe, except ``ctl.flush``
(table below): the VRF read data and error bits, every forwarding bus
(also the pipe's own buses, looped back in ``ogv_top``), the misc pipe's
bus, ``inject_i`` (armed in registers) and the whole of ``beat`` (the step
record, the C1 view register and the beat-count flop at the end of C0).

.. feed-throughs: ogv_fma_pipe

============== ================= ====== =========================================
input          output            budget reason
============== ================= ====== =========================================
ctl.flush      fwd_final.valid   150    no final bus in the flush cycle
ctl.flush      fwd_early.valid   150    no early bus in the flush cycle
ctl.flush      cpl.valid         150    no completion in the flush cycle
============== ================= ====== =========================================

The budgets are design values (a gate behind the input, with the fanout
of ``ctl.flush``); the pipe synthesis that would measure these paths on
this RTL had not finished (above).

The rule of one feed-through per flop-to-flop path holds in the pipe when
``ctl.flush`` comes from the commit unit's flops (commit chapter):
``cpl.valid`` ends in the completion queue, ``fwd_early.valid`` and
``fwd_final.valid`` in the operand stages and the store-data reader;
``wr.req`` enters the writeback network, whose chapter lists whether it
passes it on to the bank write in the same cycle. The FMA read launch is a
path of one feed-through: the C1 view register (a flop of this pipe),
``beat.flt_*``, the sequencer's launch checks in the issue unit (its listed
feed-through to ``fma_rd[*].req``), the VRF's read register; the launch
also ends in this pipe's C0 flops (step record, view register, beat
count), through no further logic of the pipe. These chains are checked in
the whole design by ``syn/feedthrough.sh``, not here.

Paths left and assumptions (not measured here):

- No layout of the pipe was run; the margins above are after synthesis only.
- The VRF side of C1 (RAM read, SECDED decode in ``ogv_vrf_bank``, bank
  select) is outside the pipe: the wrapper gives it the 500 ps input budget,
  so the whole C1 meets only if that side arrives within the operand stage's
  slack from the VRF data plus 500 ps in the whole unit.
- ``ctl.flush`` (from commit) and the other pipe's buses arrive at 500 ps by
  the budget; in ``ogv_top`` their arrival depends on the commit unit and the
  other pipe.

Unit test results
-----------------

``python dv/tests/issue/run.py`` (Verilator 5.052, assertions on, random
initial state, seeds 20 to 28 in CONFIG 0 and 120 to 128 in CONFIG 1): all
nine tests of ``dv/tests/issue`` pass in both configurations (listed in the
issue chapter). Two runs on a shared 8-core machine took 334 s and 430 s,
most of it the two Verilator builds; the simulations took 88 to 97 s
(CONFIG 0) and 16 to 21 s (CONFIG 1). On the RTL of commit 0d93e5c (the
C1 view register, the reads requested by the issue unit, ``perf_beat_o``
from a flop; the bench counts launches from ``perf_beat_o`` with the
launch's slot registered beside it) ``python dv/tests/issue/run.py --jobs
2`` passed all nine tests in both configurations with the figures of the
table below (1,762 s on the loaded machine, load average about 25).

====================== ============================== =========================
test                   CONFIG 0                       CONFIG 1
====================== ============================== =========================
``test_issue_latency`` distances FP32 6, FP64 7,      the same
                       FP16 6, BF16 6 (accumulation
                       and product chains)
``test_issue_kernel``  1,000 MACCs, 2,000 beats in    2,000 beats in 2,000
                       1,001 cycles: 15.98 FMAs per   cycles: 2.00 FMAs per
                       cycle                          cycle
``test_issue_random``  300 instructions, 683 beats    300 instructions, 686 beats
``test_issue_fp16``    240 instructions, 639 beats    240 instructions, 627 beats
``test_issue_mix``     300 instructions, 1,093 beats  300 instructions, 1,098 beats
``test_issue_fwd``     256 instructions, 384 beats    256 instructions, 384 beats
``test_issue_reset``   40 instructions after the      40 instructions, 105 beats
                       reset, 108 beats
====================== ============================== =========================

Top-level tests run after the residue checks moved to S6 (RTL of commit
7d3550e; ``python dv/tests/top/run.py --config 1 --config 0 --tests ...
--jobs 2``): in CONFIG 1 (seed 12) ``test_residue_fault`` (fault latency
+2 cycles to ``fault_level_o`` and +4 to ``irq_fault_o`` from the compare
stage for every block, the normalizer and the rounders counted from S6; the
flush sweep has one check in the flush cycle and one report in every case),
``test_lane_compare``, ``test_lane_compare_16``, ``test_random_mix_lcmp``,
``test_perf_fma_kernel``, ``test_perf_fma_latency``, ``test_trap_fp``,
``test_trap_chained_store``, ``test_trap_younger_write``,
``test_trap_back_to_back``, ``test_mcheck_ecc_operand`` and
``test_fma_widen`` pass. In CONFIG 0 (seed 11) the same tests pass
(``test_residue_fault``: 34 latency cases, every one +2 and +4 cycles, both
pipes reporting, the flush sweep with one check in the flush cycle;
``test_perf_fma_kernel`` 15.73 FMAs per cycle), ``test_fma_widen`` too. On the RTL
of commit 9292a39 (with the S1 exponent adders) CONFIG 1 ran
``test_residue_fault``, ``test_lane_compare``, ``test_random_mix_lcmp``,
``test_perf_fma_latency``, ``test_trap_fp`` and ``test_fma_widen``: all
pass; CONFIG 0 was not run on that RTL.

On the RTL of commit 0d93e5c (C1 view register, VRF read requests from
the issue unit, ``perf_beat_o`` from a flop; ``python dv/tests/top/run.py
--config 0 --tests ... --jobs 2``, then ``--config 1``, seeds 11 and 12):
in CONFIG 1 ``test_perf_fma_latency``, ``test_perf_fma_kernel``,
``test_perf_chain``, ``test_perf_axpy``, ``test_fma_fp32``,
``test_fma_fp64``, ``test_fma_fp16_bf16``, ``test_fma_widen``,
``test_lane_compare``, ``test_lane_compare_16``, ``test_ldst_fma_chain``,
``test_random_mix``, ``test_perf_stall``, ``test_ecc_fault`` and
``test_residue_fault`` pass; in CONFIG 0 the same fifteen tests pass. The
CONFIG 0 figures: dependent distances FP32, FP16 and BF16 6.00, FP64 7.00
cycles per link; the FP32 kernel 15.733 FMAs per cycle; the FP32 axpy
88.7% busy R beats (1,024 in 1,154 cycles); ``test_perf_chain``'s FMA
chains 6 (FP32) and 7 (FP64) cycles. No top-level test reads the FMA beat
counter (``PERF_FMA``); the issue bench counts its launches from
``perf_beat_o``.

Known limits: the widening streams of these tests use ADD, SUB, RSUB and MUL
only; the widening accumulate forms (FP32 addend from the old destination)
are run at the top level (``test_fma_widen``).

Clock gating
------------

Each FMA pipe is one gated region (clock gating chapter): the whole
``ogv_fma_pipe`` instance runs on its region's gated clock. Busy term: the
pipe's queue in the issue unit holds an instruction, or a stage holds a
step (``flt_valid``, from the stage flops). Wake: the issue register holds
an FMA uop, or the safety manager raises an injection request. Every
output of the pipe is a flop; with no step in any stage its write, forward,
completion, residue and lane-compare outputs are low, so the held outputs
of a gated pipe request nothing. The pipe's inputs other than the step
launch and the injection request (read data, forwarding buses, flush) are
used only with a step in flight.
