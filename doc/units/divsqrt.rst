Divide and square root unit
===========================

``ogv_divsqrt`` (``rtl/divsqrt/``) executes the DIV class of the programming
model (DIV ``d = b / a``, RDIV ``d = a / b``, SQRT ``d = sqrt(b)``) for all
four formats. It holds ``NLANES`` lane cores ``ogv_div_lane``, each a shared
iterative radix-4 digit-recurrence datapath for division and square root that
computes one FP64 element or two independent 32-bit-format elements at a
time. Special operands exit early without iterating, a flush aborts the
recurrence within one cycle, every result is rounded once by the shared
rounder (``ogv_fp_round`` with ``REG_CHK = 1``, rounder chapter), and every
iterated element is checked by mod-15 residue checks of the recurrence and of the rounder.

The unit overlaps its destination beats: while the recurrence of a lane
iterates on beat ``j``, the unit reads the operands of beat ``j + 1``
through the shared read port and the lane prepares them (unpack, special
cases, normalization, start values), and the result of beat ``j - 1`` is
written through the writeback network; each lane's recurrence starts a new
element in the cycle after it finishes one (Lane core, Pipeline; Divide
unit, Overlapped schedule). The recurrence itself, the special cases, the
rounding and the residue checks are those of the one-beat-at-a-time unit.

Lane core
---------

Ports
~~~~~

::

  module ogv_div_lane #(
      parameter int unsigned TAG_W = 1          // operation tag width (>= 1)
  ) (
      input  logic                  clk,
      input  logic                  rst_ni,
      input  logic                  flush_i,      // abort every operation in the lane
      // request
      input  logic                  in_valid_i,
      output logic                  in_ready_o,   // see Handshake, latency and abort
      input  ogv_pkg::fp_fmt_e      fmt_i,
      input  logic                  sqrt_i,       // 1: sqrt(x), y ignored
      input  ogv_pkg::rm_e          rm_i,         // resolved mode (never RM_DYN)
      input  logic            [1:0] act_i,        // active halves (FP64: bit 0 only)
      input  logic           [63:0] x_i,          // dividend or radicand
      input  logic           [63:0] y_i,          // divisor
      input  logic      [TAG_W-1:0] tag_i,        // carried with the operation, not decoded
      // result, held until accepted
      output logic                  out_valid_o,
      input  logic                  out_ready_i,
      output logic           [63:0] res_o,
      output ogv_pkg::flags_t [1:0] flags_o,      // per half (FP64: half 0)
      output logic      [TAG_W-1:0] tag_o,        // tag_i of the presented result
      // residue checks of the recurrence and the rounder
      output logic            [1:0] res_err_o,    // mismatch per half, registered pulse
      output logic      [TAG_W-1:0] res_err_tag_o,// tag_i of the checked operation
      input  logic            [1:0] res_inj_i,    // flip a residue bit of the half's next check
      output logic                  busy_o,       // an operation or a residue check pending
      // observable
      output logic                  iter_o        // the recurrence computes a digit this cycle
  );

``tag_i`` rides with the operation through every stage and comes back on
``tag_o`` with its result and on ``res_err_tag_o`` with its residue check
(valid in the cycle ``res_err_o`` is non-zero); the lane never decodes it.
The divide unit tags each operation with the parity of its instruction
(Divide unit, Instruction contexts). A bench may leave the tag ports open.

``busy_o`` is high while any stage holds an operation or a residue check
or its error pulse is pending (the unit's idle term for clock gating).

``iter_o`` is the lane's recurrence-busy observable: it is 1 in every cycle
in which the recurrence stage holds an operation and computes one of its
digits (``i_v_q && (cnt_q != 1 || t_free)``, Pipeline), including a cycle
with ``flush_i`` high, and 0 otherwise (empty, or holding its last digit
because the remain stage is full). Over one iterating operation with no
back-pressure it is high for exactly the operation's iteration count ``N``
(latency table) in consecutive cycles.

Function
~~~~~~~~

Packing: FP64 uses the whole word. A 32-bit-format operation (FP32, FP16,
BF16) carries two independent elements: half h in bits [32h+31:32h] for FP32,
in bits [32h+15:32h] for FP16/BF16 (upper 16 bits of each half ignored on
input, zero on output). An inactive half gives zero result and flags.
res = x / y or sqrt(x), rounded once in mode rm_i, with the programming
model's NaN policy (canonical quiet NaN), tininess after rounding, flags NV DZ
OF UF NX (SoftFloat's RISC-V behaviour).

In detail, per active element (``flags_o[h]`` bit positions are ``FLAG_*``
of ``ogv_pkg``; for FP64 ``act_i[1]`` is ignored and ``flags_o[1]`` is zero):

- The result is the exact quotient ``x / y`` or the exact square root
  ``sqrt(x)`` rounded once to the format in mode ``rm_i`` (RNE, RTZ, RDN,
  RUP, RMM), as IEEE 754-2019 division and squareRoot with Berkeley
  SoftFloat's RISC-V specialization (``f64_div``, ``f32_sqrt``, ... with
  ``softfloat_tininess_afterRounding``; BF16 follows the same rules with 8
  significand bits).
- Subnormal operands are exact inputs; subnormal results are produced
  exactly (no flush to zero). Tininess is detected after rounding; UF is
  raised when the result is tiny and inexact. Overflow gives infinity or the
  largest finite number per rounding mode with OF and NX.
- Every NaN result is the positive canonical quiet NaN of the format
  (FP64 ``0x7FF8000000000000``, FP32 ``0x7FC00000``, FP16 ``0x7E00``, BF16
  ``0x7FC0``).
- The sign of a quotient is the exclusive or of the operand signs, also for
  zero and infinite quotients.

Special cases (decided before the recurrence; these elements do not
iterate):

============================================ ================== ============
operands (division ``x / y``)                result             flags
============================================ ================== ============
``x`` or ``y`` NaN                           canonical qNaN     NV if either
                                                                is signaling
``inf / inf``                                canonical qNaN     NV
``0 / 0``                                    canonical qNaN     NV
``inf / y``, ``y`` finite                    signed infinity    none
``x / inf``, ``x`` finite                    signed zero        none
``x / 0``, ``x`` finite non-zero             signed infinity    DZ
``0 / y``, ``y`` finite non-zero             signed zero        none
============================================ ================== ============

============================================ ================== ============
operand (square root ``sqrt(x)``)            result             flags
============================================ ================== ============
NaN                                          canonical qNaN     NV if
                                                                signaling
``+0`` or ``-0``                             the same zero      none
``x < 0`` (non-zero, ``-inf`` included)      canonical qNaN     NV
``+inf``                                     ``+inf``           none
============================================ ================== ============

Handshake, latency and abort
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane is a pipeline of five stages (Pipeline below) that holds up to five
operations, at most one per stage, and returns results in the order it
accepted them.

- An operation is accepted in a cycle with ``in_valid_i`` and ``in_ready_o``
  high (cycle 0). ``in_ready_o`` is high when the accepted operation can
  take the next stage in cycle 1 with nothing older in its way, so that its
  latency is exactly ``L`` (table below) when ``out_ready_i`` stays high:

  - the prepare stage is free in cycle 1 (empty, or its operation leaves
    at the end of cycle 0), and
  - the recurrence stage holds nothing in cycle 1, or the operation
    presented on the inputs iterates (an active element with finite,
    non-zero operands; for the square root a positive one) and the
    operation in the recurrence stage has at most two digits left
    (``cnt_q`` 2, or 1 when held by a full remain stage), so it leaves at
    the end of cycle 1 when nothing downstream is held.

  ``in_ready_o`` therefore depends on ``fmt_i``, ``sqrt_i``, ``act_i``,
  ``x_i`` and ``y_i`` (a class decode of the operands: exponent all ones
  or zero, fraction zero, sign), never on ``in_valid_i``. A special
  operation waits until the recurrence stage is empty, so it never
  overtakes an iterating one.
- ``out_valid_o`` rises in cycle ``L`` when ``out_ready_i`` is high from
  cycle 0 on (otherwise later) and stays high with ``res_o``, ``flags_o``
  and ``tag_o`` stable until a cycle with ``out_ready_i`` high. ``L``
  depends only on the format, the operation and whether every active
  element exits early:

  ========== ============== ============== =================================
  format     division       square root    iterations (division / root)
  ========== ============== ============== =================================
  FP64       32             29             28 / 25
  FP32       18             14             14 / 10
  FP16       11             8              7 / 4
  BF16       10             6              6 / 2
  ========== ============== ============== =================================

  ``L`` = iterations + 4. When every active element is a special case (or no
  half is active) the recurrence is skipped and ``L`` = 4. In a 32-bit-format
  pair one half can be a special case while the other iterates; the pair
  then completes with the iterating half's latency.
- Throughput with ``out_ready_i`` high: iterating operations presented back
  to back are accepted in the cycle their predecessor has two digits left
  (``cnt_q`` = 2), and the recurrence starts the new one in the cycle after
  it computed its predecessor's last digit: ``iter_o`` stays high across
  the boundary. A special operation is accepted once the recurrence stage
  is empty in the next cycle; special operations back to back are accepted
  one per cycle. Results leave at most one per cycle, in acceptance order.
- Back-pressure (``out_ready_i`` low) holds the result stage; the round and
  remain stages fill behind it, the recurrence stage then holds its last
  digit (``iter_o`` low) and the prepare stage its operation, and
  ``in_ready_o`` drops. No operation is dropped or reordered; at most five
  are inside the lane.
- ``flush_i`` aborts: in a cycle with ``flush_i`` high the lane drops every
  operation in every stage, including one accepted in the same cycle and a
  result waiting at the output; ``out_valid_o`` is low in that cycle and is
  never raised for a dropped operation. The lane is empty (``in_ready_o``
  high) from the next cycle. The residue check of an operation in the round
  stage in the flush cycle, and of one in its check cycle, is still made
  and reported (Residue check).
- Control state (the stage valid bits, the iteration counter and the
  pending residue injections and check bits) is reset by ``rst_ni``; the
  datapath registers load with their stage and are not reset.

Pipeline
~~~~~~~~

=========== ========= ==========================================================
stage       valid     work
=========== ========= ==========================================================
A prepare   ``a_v_q`` accept registers (operands, format, mode, operation,
                      active halves, tag); per half ``ogv_div_prep``
                      (``ogv_fp_unpack``: leading-zero count and shift
                      normalize subnormals), special cases, result exponent,
                      start values of the residual, divisor and root, operand
                      residues. An iterating operation moves to I when I is
                      empty or leaves in this cycle; a special one moves
                      straight to T when I is empty and T is free. The move
                      is the old lane's preparation cycle (cycle 1).
I iterate   ``i_v_q`` recurrence registers (residual sum and carry, divisor,
                      ``Q``, ``Q - ulp``, digit position) and the operation
                      record; one radix-4 digit per cycle per element,
                      ``cnt_q`` digits left. With one digit left it computes
                      the last digit into T when T is free; otherwise it
                      holds. In the same cycle A may load the next
                      operation's start values into the recurrence registers.
T remain    ``t_v_q`` final residual sum and carry, ``Q``, ``Q - ulp``, ``d``
                      and the record; carry-propagate addition of the final
                      residual (per half), into R when R is free
R round     ``r_v_q`` residual, ``Q``, ``Q - ulp``, ``d`` and the record; sign
                      and zero test, quotient correction, sticky bit,
                      ``ogv_fp_round`` (``REG_CHK = 1``; PREC 53 for FP64 and
                      half 0, PREC 24 for half 1); the result moves to O when
                      O is free. The cycle the operation leaves R (or is in
                      R in a flush cycle) is its round cycle: the rounders'
                      and the recurrence check's operand registers load
                      then.
O output    ``o_v_q`` result, flags and tag presented on ``out_valid_o`` until
                      taken; the first cycle of an iterated operation in O
                      is its check cycle (both residue checks compare; error
                      bits registered, ``res_err_o`` in the next cycle)
=========== ========= ==========================================================

With no back-pressure an iterated operation accepted in cycle 0 is in A in
cycle 1, in I in cycles 2 to N + 1, in T in N + 2, in R in N + 3 and in O
from N + 4 (= ``L``): the stage timing of every single operation is the
same as in the one-operation-at-a-time lane, and so are the latency table,
the residue check's cycle and the flush rules for a single operation.

Which operation may be where: at most one per stage; in acceptance order
from O (oldest) back to A; an operation in A that does not iterate leaves
only when I is empty; the recurrence registers belong to the operation in
I, except in the cycle A loads its successor over the last digit's inputs
(the last digit is already on its way into T). Stage advance, from the
output back: ``o_free = !o_v_q || out_ready_i``, ``r_free = !r_v_q ||
o_free``, ``t_free = !t_v_q || r_free``; I leaves when ``cnt_q == 1`` and
``t_free``.


Recurrence
~~~~~~~~~~

The datapath follows the digit-recurrence construction of the textbook
literature on division and square root (radix 4, redundant digit set
``{-2, -1, 0, 1, 2}``, redundancy factor ``rho = 2/3``).

Operands are normalized to significands ``x, d`` in ``[1, 2)`` with
unbiased exponents ``ex, ey`` (subnormals through the unpacker's leading-zero
count and shift).

- Division: residual ``w[0] = x / 4``; per iteration
  ``w[j+1] = 4 w[j] - q[j+1] d`` with ``|w[j]| <= rho d``. The quotient
  ``Q = 4 sum q[j] 4^-j`` approximates ``x / d`` in ``(1/2, 2)``; the result
  exponent of its weight-1 bit is ``ex - ey``.
- Square root: the radicand is ``x`` (``ex`` even) or ``2x`` (``ex`` odd,
  exponent ``ex - 1``), in ``[1, 4)``; the root ``S`` is in ``[1, 2)`` with
  exponent ``floor(ex / 2)``. The first two digits come from a start table
  indexed by the radicand's top bits (``S[2]`` with 4 fraction bits,
  ``|sqrt(x) - S[2]| <= rho / 16``); with the scaled residual
  ``w[j] = 4^j (x - S[j]^2) / 2`` each iteration is
  ``w[j+1] = 4 w[j] - s[j+1] (S[j] + s[j+1] 4^-(j+1) / 2)``, so the root
  digit is selected from the same table as a quotient digit, with ``S[j]``
  in place of ``d``.
- Residual: carry-save (sum and carry vectors), 4 integer bits (sign
  included) and 56 fraction bits for FP64; for the 32-bit formats the word
  splits into two 30-bit halves of 4 integer and 26 fraction bits, one per
  element, with the carries, the two-place residual shift and the divisor
  multiple killed at the boundary (like the split-mode multiplier of the FMA
  lane). FP16 and BF16 elements sit at the top of their half.
- Digit selection: the estimate is the sum of the top 9 bits (4 integer,
  5 fraction) of the two residual vectors, compared with four thresholds
  ``m[-1], m[0], m[1], m[2]`` chosen by the divisor (or partial root)
  truncated to 3 fraction bits (``ogv_div_tab_pkg``, a constant table
  generated and proved by ``ogv_div_tab_gen.py`` for both operations).
  The divisor multiple ``-q d`` (division) or the root term (square root,
  formed from the root registers ``S`` and ``S - 4^-j`` with a one-hot digit
  position) is added with one row of 3:2 carry-save adders.
- On-the-fly conversion: two registers hold the quotient (root) ``Q`` and
  ``Q - ulp`` as digits arrive, so no carry-propagate addition is needed for
  the digits; the square root uses them for its root term.
- Final step: the residual sum is added (carry-propagate); a negative
  residual selects ``Q - ulp``; sticky = residual non-zero. The
  quotient with its weight-1 bit at the rounder's top significand bit (a
  quotient below 1 has its leading one one place lower, which the rounder's
  correction handles), the exponent and the sticky bit go to
  ``ogv_fp_round``, which denormalizes a tiny result before its single
  rounding. Special cases reach the rounder's ``spec_i`` override.

Residue check
~~~~~~~~~~~~~

After each iterated element the check cycle (the cycle after the round
stage, the first cycle of ``out_valid_o``) checks, modulo 15 (common cell
``ogv_residue15``), the relation the recurrence maintains between the
registers: ``x = Q d + r`` for division and ``x = S S + r`` for the square
root, with ``x`` the unpacked significand of the dividend or radicand,
``d`` the divisor, ``Q`` / ``S`` the uncorrected quotient or root register and
``r`` the final residual (the powers of two that scale each term are
rotations of the 4-bit residue, since ``16 = 1 mod 15``). The check is split
over the round stage and the check cycle (``ogv_div_res_chk``): in the
round cycle the round stage's registers hold the operation's final values
(the residual ``rem_r_q``, loaded from the remain stage's addition, and
``Q``, ``Q - ulp``, ``d`` and the operand residues, copied along from the
recurrence and the preparation), and the residue trees of ``Q``, ``d`` and ``r``
(30-bit halves), the element residues (FP64: the two halves combined), the
scaled residue of ``x``, the product ``Q d`` (or ``S S``) with its scale and
the residual's residue with its scale are formed from them and registered at
the end of the round stage (datapath registers, loaded in the round stage);
the check cycle forms the right-hand side from those registers (the
injection flip, one rotation, one mod-15 addition) and compares. The
check's result is therefore in the same cycle as with the whole check in
the check cycle, and the next operations (in the recurrence, remain and
round stages meanwhile) cannot disturb it. In the same
cycle each element's rounder is checked: ``ogv_fp_round`` (``REG_CHK = 1``)
registered its check's operands at the end of the round stage (rounder chapter, Registered
check) and compares them in the check cycle. A mismatch of either check sets
``res_err_o[h]`` of the element's half (FP64: bit 0) for one cycle, the cycle
after ``out_valid_o`` rises (registered; one pulse when both checks of a half
mismatch), with the operation's tag on ``res_err_tag_o``. The round cycle
is the cycle the operation leaves the round stage for the output stage,
or a flush cycle that finds it in the round stage; a round stage held by a
full output stage makes no check until then, so every iterated element is
checked exactly once. A pulse on ``res_inj_i[h]`` arms an injection that flips bit 0 of
the residual's residue and bit 0 of that half's rounder residue in the next
check of that half, once (one pulse); it stays armed across operations and
flushes until a check of that half consumes it. A pulse in a check cycle of
that half (the cycle after a round cycle, including the cycle after a flush
that found an iterated operation in the round stage) is consumed by that
check. The checks of an operation
whose round cycle has passed are reported even when ``flush_i`` is high in
the check cycle (or in the round cycle); an operation flushed earlier is not
checked.

The recurrence check covers the carry-save additions of the recurrence, the
divisor multiple and root-term formation, the on-the-fly conversion
registers and the final residual addition. It does not cover the digit
selection (a wrong digit keeps the relation; only a residual out of bounds
would show it). The rounder's check covers its denormalizing shift, the
dropped bits and the increment (rounder chapter, Residue check); neither
check covers the quotient correction multiplexer, the sticky bit and the
rounder's exponent, packing and special-result multiplexers. In the round
stage the rounder check made the stand-alone lane miss 400 MHz (setup WS
-291.2 ps at the slow corner, ``bash syn/run_synth.sh edge ogv_div_lane``),
hence the registered check: the round stage holds no rounder check logic
except the residue of the rounder's input significand and the operand
registers' load. The recurrence check's residue trees sit beside the
rounder in the round stage, on registers that the round stage does not
change, so they add no logic to the rounder's paths.
The result is presented in the check cycle and the error bit comes one cycle
later; the divide unit takes it before the instruction completes (Divide
unit, Faults and injection). The injection flips both checks of the half at
once, so an injection test shows that the half reports, not which of the
two checks did.

Timing
~~~~~~

One iteration: a 9-bit estimate addition, four 9-bit comparisons against the
table thresholds, the multiple selection (5:1) and one 3:2 carry-save row,
in parallel the on-the-fly conversion multiplexers, and the multiplexer that
loads the next operation's start values. The prepare stage holds the
unpacker (leading-zero count and shift) and the start-table lookup, and
beside them the class decode of the lane's inputs behind ``in_ready_o``
(exponent and fraction tests only, no shift); the
remain stage one 60-bit carry-propagate addition; the round stage the zero
test, the correction multiplexer and the rounder (with the load of the
rounder check's operand registers); the check cycle the residue trees and
comparisons of both checks.

Divide unit
-----------

Files: ``rtl/divsqrt/divsqrt.f`` lists the lane core (``ogv_div_tab_pkg``,
``ogv_div_pkg``, ``ogv_div_step``, ``ogv_div_prep``, ``ogv_div_res_chk``,
``ogv_div_lane``; it needs the packages, the common cells and the
floating-point helpers of ``rtl/fma/lane.f``); ``rtl/divsqrt/unit.f`` lists
the write buffer ``ogv_div_wbuf`` and the unit ``ogv_divsqrt`` (it needs the interfaces of ``rtl/pkg`` and the
safety manager's package); ``rtl/divsqrt/divsqrt_chk.f`` lists the bound
checker ``ogv_divsqrt_chk`` and its ``bind`` (simulation only).

Ports
~~~~~

============ ========================== ==========================================
port         type                       meaning
============ ========================== ==========================================
clk, rst_ni  in                         clock, synchronous active-low reset
uop_i        ``ogv_uop_if.dst``         DIV uops from issue (unit queue input)
sb           ``ogv_sb_if.client``       written, rd_idle, wr_ok; read events
rd           ``ogv_vrf_rd_if.client``   shared read-port client ``SH_DIV``
wr           ``ogv_vrf_wr_if.client``   writer ``WR_DIV`` of the writeback network
cpl          ``ogv_cpl_if.unit``        completion report (commit port
                                        ``nfma + 2``)
ctl          ``ogv_ctl_if.unit``        commit broadcast (``flush``)
res_fault    ``ogv_fault_if.src``       residue mismatches to the safety manager
inj_i        ``inject_t`` (in)          error injection from the register block
============ ========================== ==========================================


Observable of the recurrence: ``ln_iter`` of ``ogv_divsqrt`` (``NLANES``
bits, bit ``l`` is lane ``l``'s ``iter_o``; at the top level
``ogv_top.u_divsqrt.ln_iter``, also ``ogv_top.u_divsqrt.g_lane[l].u_lane.iter_o``)
is 1 in every cycle in which that lane's recurrence iterates (Lane core,
Ports). A lane's recurrence-busy fraction over a window is the number of
cycles with its bit high divided by the cycles from its first high cycle to
its last.

Overlapped schedule
~~~~~~~~~~~~~~~~~~~

``ogv_divsqrt #(CFG)`` executes the DIV instructions of its unit queue
(``ogv_fifo``, ``CFG.uq_depth`` entries, pushed by issue like the load and
store queues) in order, destination beat by destination beat, with one pass
(FP64, FP32) or two passes (FP16, BF16: the low, then the high 16-bit
element of every 32-bit half) per beat. A pass is one lane operation per
lane; the elements of one pass run in parallel in the ``NLANES`` lane
cores, and every lane receives every pass (a lane word wholly at or past
``VL`` runs with no active half and exits early). Three parts work at once,
each on its own beat:

============ ============================================================
part         work
============ ============================================================
front        the read sequencer: takes the next instruction from the unit
             queue, reads sources ``a`` and ``b`` of beat ``j`` through
             the shared read port (RAW per beat) into the operand buffer
lanes        each lane's pipeline (Lane core, Pipeline): prepare, iterate,
             remain, round, output
back         the write sequencer: collects the lanes' results of the
             oldest beat in the write buffer, checks WAW and WAR of the
             destination beat, reads the old destination word of a partial
             beat, writes through the writeback network, accumulates flags
             and trap element, reports completion
============ ============================================================

In the steady state of a long instruction, with ``N`` the pass's
iteration count: while the lanes iterate on beat ``j``, beat ``j + 1``
sits in the lanes' prepare stage (taken from the operand buffer in the
cycle beat ``j`` has two digits left), the front reads beat ``j + 2`` into
the operand buffer, and the back writes beat ``j - 1``.

Buffers (every one bounded; none is ever overwritten before it is
consumed):

================ ========= ====================================================
buffer           depth     holds
================ ========= ====================================================
unit queue       uq_depth  uops not yet started
front register   1         the uop the front reads for (``fr_q``); it also
                           drives the lanes' operation fields, so the front
                           takes the next uop only when the operand buffer is
                           empty
context FIFO     2         the back end's fields (tag, format, ``vd``,
                           ``VL``, destination beats, ``par_vd``, trap
                           enables) of every started, not yet completed
                           instruction (``ogv_fifo``): the one the back
                           writes and the one the front reads
operand buffer   1 beat    ``a`` and ``b`` of one beat (``opa_q``, ``opb_q``,
                           ``ob_v_q``), its beat and pass, and the lanes that
                           took the current pass (``ob_took_q``)
lane stages      5 passes  per lane: A, I, T, R, O (Lane core, Pipeline)
write buffer     1 beat    ``ogv_div_wbuf``: the lanes' results and flags of
                           one beat, both passes; beside it the lanes
                           collected of the current pass (``wb_got_q``) and
                           the old destination word (``old_q``)
================ ========= ====================================================

Instruction contexts: the front starts (allocates) an instruction when the
unit queue holds one, the front is idle, the operand buffer is empty and
the context FIFO has room; it pops the unit queue into ``fr_q`` and pushes
the back end's fields into the context FIFO. Each started instruction
carries a one-bit parity (``fr_par_q``, alternating per start; the back
end's head has ``bk_par_q``, alternating per completion): with at most two
instructions started and not completed, the parity names the instruction.
Every lane operation is tagged with it (``tag_i``), and the lanes return it
with every result and residue check. An instruction with no destination
beat (``VL = 0``) is started and completed without a read or a lane
operation.

Front (``fr_st_q``):

=========== ==================================================================
state       work
=========== ==================================================================
F_IDLE      start the next instruction (conditions above); with beats, go
            to F_RDA
F_RDA       when the operand buffer is empty: decide the read of source
            ``a`` (``VS1``) of beat ``j`` once ``written[slot][par_vs1[j]]``
            (RAW), then F_RDB; for ``VSCALAR`` and SQRT (no ``a``) decide the
            read of ``b`` here, then F_RDW
F_RDB       decide the read of ``b`` (``VS2``) of beat ``j`` once
            ``written[slot][par_vs2[j]]``, then F_RDW
F_RDW       wait for ``b``'s data; in its cycle the operand buffer becomes
            valid (beat ``j``, pass 0, no lane taken); then F_RDA for beat
            ``j + 1``, or F_IDLE after the last beat
=========== ==================================================================

Operand buffer to the lanes: lane ``l`` is presented the current pass
(``in_valid_i``) while the buffer is valid and the lane has not taken it;
each lane takes it when its own ``in_ready_o`` is high, so lanes may take a
pass in different cycles (a lane whose elements exit early waits for its
recurrence stage to empty). When every lane has taken pass 0 of a
two-pass beat the buffer presents pass 1; when every lane has taken the
last pass the buffer is empty from the next cycle. Operands as before:
DIV takes ``x = b, y = a``, RDIV ``x = a, y = b``, SQRT ``x = b``; the scalar
of a ``VSCALAR`` command replaces ``a`` (replicated per element width); an
element at or past ``VL`` is inactive.

Back (``bk_st_q``), on the instruction at the head of the context FIFO:

=========== ==================================================================
state       work
=========== ==================================================================
B_COL       collect: lane ``l``'s result of the current pass is taken
            (``out_ready_i``) when the lane presents it and has not delivered
            this pass yet; when every lane has delivered pass 0 of a
            two-pass beat, collect pass 1; when every lane has delivered the
            last pass, go to B_WCHK. A head with no beat goes to B_CPL.
B_WCHK      WAW/WAR check of destination beat ``j`` at write time, as the load
            path: ``written[slot][p] && rd_idle[slot][p]`` with
            ``p = par_vd[j]``, or ``wr_ok[slot][p + 1]``; a full beat goes to
            B_WR; a partial beat (a lane word holding elements at and past
            ``VL``) decides the read of the old destination word with the
            passed check (B_RDO)
B_RDO       the old-word read is presented until granted
B_ROW       the old word arrives (``old_q``)
B_WR        write request with the parity of generation ``p + 1``, request
            and payload held until ``gnt``; in the grant cycle the beat's
            flags are OR-ed into the instruction's and its lowest trapping
            element is taken; the last beat goes to B_CPL, the others to
            B_COL for beat ``j + 1``
B_CPL       completion report; the context FIFO is popped, ``bk_par_q``
            toggles, the accumulation registers clear; then B_COL
=========== ==================================================================

The back end waits for the front only through the lanes (it writes what
they return), and the front waits for the back only through the
scoreboard (a source that an older instruction of this unit writes, RAW),
the lanes' back-pressure and the context FIFO's two entries, so there is
no circular wait. Back-pressure of the writeback port holds B_WR; the write buffer
stays full, B_COL does not run, the lanes hold their results (Lane core,
Handshake: no loss and no reordering), the lanes' pipelines fill, the
operand buffer stays full and the front stops deciding reads. Every stall
ends with the write grant, which the writeback network bounds (Bounded
waits).

Shared read port (registered request): ``rd.req`` and ``rd.slot`` come from
the unit's request register (architecture chapter, Timing between units). A
read is decided one cycle before it is presented: in the states above the
sequencer checks the read's condition on the state of that cycle and, when
the request register is empty or its request is granted in that cycle,
loads the target (``a``, ``b`` or the old word), slot, generation and tag
into it; the request is presented from the next cycle and held until
``gnt``. ``rd.tag`` is the completion-queue tag of the reading instruction
(the front register's instruction for ``a`` and ``b``, the back's for the
old word), by which the register file reports an uncorrectable read once
per instruction.
The front and the back share the register: the back's old-word decision
has priority, and the front decides no read in a cycle the back decides
one. The grant (the take) feeds only the unit's registers: the request
register, the sequencer states, the data-arrival target and the read-event
register. Source ``b`` is requested in the cycle after the grant of ``a``
when the port is free.

Read event: the take of a counted read (``a``, ``b``) in cycle T loads a
register that drives ``sb.evt_valid``, ``evt_slot`` and ``evt_par`` in
T + 1, with the two-bit generation it read. The reader count of that
generation drops, and ``rd_idle`` rises, one cycle later than with an event
in the grant cycle: a younger writer waiting for this read (WAR) and the
generation's reuse at issue are released one cycle later. An event
presented in a flush cycle belongs to a take of the cycle before; the
scoreboard's flush reset takes precedence over it. A grant in a flush cycle
takes nothing, so no event follows a flush cycle. Source reads are counted
reads (issue adds them to the reader counts); the old-value read of a
partial beat is not counted (the B_WCHK checks come first, and a younger
writer of the slot waits for this unit's write). Lane words wholly at or
past ``VL`` are not written (``lane_we`` low); elements at or past ``VL``
in a written lane word keep their old value.

Hazards across the overlap: the front reads beat ``j + 1`` (or the next
instruction's beat 0) before beat ``j`` is written. A source that an older
instruction of this unit writes is a RAW on the scoreboard's ``written``
bit and waits for that write like any other producer's; the older
instruction's beats are all in the lanes by then (the front starts an
instruction only with the operand buffer empty), so its writes go ahead.
The back end writes in program and beat order, so WAW between this unit's
instructions holds by order and by the B_WCHK check; a write waits in
B_WCHK for every older read of its slot (WAR, ``rd_idle``), this unit's
own reads included, which the front has made (and reported) earlier.

Latency
~~~~~~~

With every check passing at once, immediate grants, no back-pressure and
``L`` the lane latency of the lane table (per format, operation and early
exit):

- Single-beat instruction, one pass, from its start (F_IDLE, cycle 0):
  read ``a`` decided in cycle 1 and granted in 2, ``b`` granted in 3, the
  operand buffer valid in 5, the lanes take the pass in 5, results in
  ``5 + L``, B_WCHK in ``6 + L``, B_WR and its grant in ``7 + L``, the
  completion report in ``8 + L`` (the unit before the overlap: ``1 + (L +
  7)``, the same cycle). Two passes: pass 1 is taken ``N`` cycles after
  pass 0 (with two digits of pass 0 left), so the report comes in ``8 + N
  + L`` (before the overlap ``2 L + 9``; ``N = L - 4``).
- Stream of beats (steady state): per lane, beat ``j + 1``'s pass is taken
  in the cycle beat ``j`` has two digits left, and the recurrence starts it
  in the cycle after beat ``j``'s last digit, provided the operand buffer
  is valid by then. After the buffer empties (end of cycle ``c``) the front
  decides ``a`` in ``c + 1`` and the buffer is valid again in ``c + 5``
  (``c + 4`` with one source), while the lanes need it in ``c + N``: the
  recurrence does not idle when ``N >= 5`` (one source: 4) and the two reads
  wait for the shared port no more than ``N - 5`` cycles in total. At an
  instruction boundary the front starts the next instruction in ``c + 1``
  (one cycle more: ``N >= 6``), provided it is in the unit queue and the
  context FIFO has room. FP64 (28 / 25) and FP32 (14 / 10) meet this;
  FP16 and BF16 square roots (4 and 2 digits a pass) and BF16 division (6)
  do not at every boundary: their recurrence idles while the next operands
  are read.
- Back end: a beat is written in three cycles after its last result
  (B_COL, B_WCHK, B_WR; five with an old-word read), so with ``N >= 3`` the
  write buffer is free before the next beat's results.
- Dependent chain of single-beat instructions (``top::TestPerfDivLatency``,
  checked against ``L + 10`` with one pass and ``2 L + 12`` with two): the
  next instruction starts once the operand buffer is empty (cycle 6 above)
  and decides its dependent read when the scoreboard shows the write
  (write grant in ``7 + L``, ``written`` two cycles later), so a link takes
  ``L + 8`` cycles with one pass (the same as before the overlap, or one
  cycle less) and ``L + N + 8`` with two; both stay within the figures.

Measured on the RTL of commit 48dfa4d (``python dv/tests/top/run.py
--config 0 --tests test_perf_div_latency,test_perf_div_stream``, seed 11;
the same figures with ``--config 1``): cycles per link FP64 38 / 35, FP32
24 / 20, FP16 24 / 18, BF16 22 / 14 (division / square root; within
``L + 10`` and ``2 L + 12``); a single instruction from its command beat to
its response FP64 47 / 43, FP32 33 / 28, FP16 33 / 26, BF16 31 / 22 (FP64
and FP32 divisions one cycle above the unit before the overlap, which
decided the read of source ``a`` in its start cycle, where F_IDLE only
starts the instruction; the square roots as before, the two-pass formats
faster; the specification gives no figure). ``top::TestPerfDivStream`` (LMUL-8 streams of
independent FP64, FP32 and mixed divisions and square roots): every
lane's recurrence busy in 100% of the cycles from its first to its last
iteration (``ln_iter``), both configurations; the specification's target
is 90% in the main configuration.

Bounded waits
~~~~~~~~~~~~~

- Shared read port: the VRF grants the clients of a bank round-robin
  (register file chapter): a held request is granted within
  ``SH_WAIT_BOUND`` (5) cycles (``NSH`` = 4 of the round robin, plus the one
  cycle a forced scrub read may take).
- Writeback: the unit is an arbitrated writer of the writeback network
  (round robin with the load data writer and the misc and convert pipe); its
  wait is bounded by the network's bank hold (writeback chapter, Bounded
  wait): at most ``ogv_pkg::WB_WAIT_BOUND`` (20) refused cycles in a row.
- The bound checker asserts both bounds at the top level.

Completion, traps and machine checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last beat is written the unit reports on its completion port:
flags = OR of every active element's flags; when an element's flags meet
``trap_en``, trap with cause FP and the lowest such element index. A residue
mismatch in any lane and half of the instruction makes the report a machine
check (``mcheck``, cause RESIDUE); an uncorrectable VRF error on a source
or old-value read makes it a machine check with cause ECC_UE (RESIDUE takes
precedence when both occur). A machine check carries no trap bit, zero
flags and element 0 (the programming model's MCHECK response; the
destination is unspecified). Commit
then handles the trap or machine check like any unit's (commit chapter):
the instruction's writes are history-buffer saves like any writer's (the
network looks the save bit up by the write's tag), and a trap or a machine
check of an older instruction restores them (commit chapter, Machine
checks).

Flush
~~~~~

In a cycle with ``ctl.flush`` the unit drops every instruction it holds,
whatever the phase of each beat, and is idle from the next cycle: the
unit queue, the front register and the context FIFO are emptied, the front
and back return to F_IDLE and B_COL, the operand buffer and the write
buffer are emptied, the lanes abort every operation in every stage
(``flush_i``, also one taken in the flush cycle), and the completion report
is gated by the flush in that cycle. Per phase:

- operand read (a read decided, presented or with its data arriving): the
  read register's rules below; data arriving in or after the flush cycle
  is not taken into the operand buffer;
- preparation and iteration (lane stages A and I), remain (T): dropped, no
  residue check;
- round (R) or check cycle (O, first cycle): dropped; the residue check of
  the element is still made and reported to the safety manager (Faults and
  injection), the machine-check bits of the instruction are cleared;
- collected, waiting for the write check, the old-word read or the grant
  (write buffer, B_WCHK to B_WR): dropped. The write request is the back
  state register's decode with no flush gate: a request up in the flush
  cycle stays up in that cycle, the writeback network grants nothing in a
  flush cycle (writeback chapter), and the request is gone in the next
  cycle with the state;
- completion (B_CPL): the report is gated in the flush cycle.

No write and no completion follow for any instruction issued before the
flush. A shared-port read request that is waiting (presented and not
granted) is not withdrawn: the register file's port rule (register file
chapter, Checker) holds it, with its slot, until the VRF grants it. Such a
request is orphaned by the flush: its grant, in the flush cycle or later,
takes no data, reports no read event and advances no state, and the unit
decides no new read before that grant (so the next request is presented in
the cycle after it). No read is decided in a flush cycle, and a request
register that holds no waiting request is cleared by the flush.
``rd.orphan`` is the unit's orphan flop: 1 from the cycle after the flush
until the grant of the waiting request, 0 otherwise; the register file
reports no error of an orphaned read. A request granted in the flush cycle
itself carries ``orphan = 0``: its instruction is flushed in that cycle and
its errors are reported.

Faults and injection
~~~~~~~~~~~~~~~~~~~~

Every residue mismatch of a lane check (``res_err_o``, one pulse per
mismatching element) is reported to the safety manager on ``res_fault`` one
cycle later (registered): source FSRC_RESIDUE, pipe 3, block BLK_DIV, the
lowest lane and half that mismatched in that cycle. The report is made also
when a flush arrives in the cycle of the check or of the round stage (the
lane reports those checks regardless of the flush), so it is made exactly
once, in whatever phase the other beats are.

Machine-check attribution: the mismatch also sets the machine-check bit
``res_mc_q[t]`` of the instruction whose parity ``t`` the lane returns on
``res_err_tag_o``, so that a mismatch of beat 0 of the next instruction,
already in a lane while the back end writes the last beat of the current
one, is that next instruction's. An uncorrectable VRF error on a source
read sets ``ue_q[t]`` of the front's instruction, on an old-word read of
the back's. Both bits of a parity are cleared when an instruction of that
parity starts. The lane's error pulse comes one cycle after its result is
first presented; the back end collects that result no earlier than that
cycle and completes the instruction no earlier than three cycles after it
(B_WCHK, B_WR, B_CPL), so every pulse of an instruction's elements reaches
its bit before its completion report. An injection from the register block
(``inj_i``: target INJ_RESIDUE, pipe 3, block BLK_DIV, lane, sub-datapath)
arms the chosen lane and half (``res_inj_i``); the next check there
mismatches, in whatever phase the unit is.

Checker
~~~~~~~

``ogv_divsqrt_chk`` (bound into every ``ogv_divsqrt``) asserts:

- shared port: a refused read request is held with its slot until granted,
  also across a flush; a read event only in the cycle after a grant that
  was not in a flush cycle; the read wait stays within its bound; read
  data is taken into the operand buffer only while it is empty, and into
  the old-word register only in B_ROW;
- writeback: a refused write request is held with its payload, also in a
  flush cycle; no write grant in a flush cycle, and no write request in the
  cycle after one; the write wait stays within its bound;
- unit queue and context FIFO: no push when full, no pop when empty; the
  front starts an instruction only with the operand buffer empty; the
  context FIFO holds at most two instructions and is never empty while the
  front reads or the back writes;
- operand buffer: a lane is presented a pass only while the buffer is
  valid and takes each pass once; a presented, untaken pass stays presented
  with the same operands until taken or flushed;
- lane handshakes: a lane result presented and not taken stays presented
  with the same result, flags and tag until taken or flushed; a result is
  taken only in B_COL, once per lane and pass, and its tag is the back
  head's parity; a residue error's tag is the parity of a started
  instruction;
- completion: no two reports in consecutive cycles, a report only with a
  non-empty context FIFO; no residue error of the reporting instruction
  (its parity) in its completion cycle.

Front end
~~~~~~~~~

DIV, RDIV and SQRT are legal with FMT matching SEW and aligned register
groups (VD, VS2, and VS1 where read); VSCALAR is legal for DIV and RDIV and
illegal for SQRT; WIDEN is illegal. The decoder sends them to ``UNIT_DIV``
with ``rd_vs1`` for DIV and RDIV without VSCALAR, ``rd_vs2`` and ``wr_vd``.
Both configurations contain the unit.

Timing
~~~~~~

- Tests of the overlapped unit, RTL of commit 48dfa4d with the overlap
  tests merged: ``python dv/tests/top/run.py --config 0|1 --tests ...
  --jobs 1`` (seeds 11 and 12) ran every ``test_div_*`` (the stream tests
  included), ``test_perf_div_stream``, ``test_perf_div_latency``,
  ``test_mcheck_restore_div``, ``test_flush_wr_div`` and
  ``test_random_mix_div_misc`` with the bound checkers on: all passed in
  both configurations (17 tests each); after a merge of further tests
  (RTL unchanged, the same builds), ``test_div_stream_wb`` (write-port
  back-pressure), ``test_cg_counts`` and ``test_wb_wait_div_misc`` passed
  in both configurations as well. ``python dv/tests/divsqrt/run.py`` on the
  same RTL: 13 of 13 lane tests passed, no mismatch (an earlier version of
  ``div_overlap_residue`` expected an injection in the check cycle after a
  flush to reach the next operation; the chapter now states that the
  check of that cycle consumes it, Residue check, and the test follows).
- Overlapped unit (this chapter's schedule), RTL of commit 48dfa4d:
  ``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge
  ogv_divsqrt_syn``: 96,139 cells, 12,103.8 um2, setup WS +529.2 ps, TNS 0,
  hold WS +47.6 ps, no unbounded crossing (the script's OpenSTA step; about
  60 minutes wall on the loaded machine). The same command on the unit
  before the overlap (RTL of commit 1ff9df1, run beside it): 85,801 cells,
  10,355.9 um2, setup WS +514.0 ps, TNS 0, hold WS +46.2 ps. The overlap
  adds 10,338 cells (12%) and 1,748 um2 (17%), mostly the remain and round
  stages' copies of the recurrence words and operation record in every
  lane. Worst endpoint: from a lane's round-stage record register
  (``r_rec_q``) through the rounder into a check operand register
  (1,960.7 ps arrival), then the recurrence registers' load of the next
  operation's start values (``i_rec_q``, +547.9 ps). The unit keeps the
  250 ps margin.

The figures below are of the unit before the overlap (one destination beat
at a time) and are kept as its record.

Both the lane core and the whole unit are synthesized alone at the slow
corner (post-synthesis, no placement or wires) in the main configuration,
at 400 MHz with the project's SDC (20% of the period of I/O delay on every
port).

- Tests on the RTL of commit 7df37dd: ``python dv/tests/top/run.py
  --config 0|1 --tests ...`` (seeds 11 and 12) ran every ``test_div_*``,
  ``test_perf_div_latency``, ``test_random_mix_div_misc``,
  ``test_random_mix``, ``test_fma_fp32``, ``test_mcheck_restore_div`` and
  ``test_wb_wait_div_misc``, with the bound checkers on: all passed in both
  configurations.
- Whole unit, RTL of commit 7df37dd (the write request without the flush
  gate): ``TMPDIR=/tmp nice -n 10 env NUM_CORES=2 bash syn/run_synth.sh
  edge ogv_divsqrt_syn``: 86,575 cells, 10,416.5 um2, setup WS +571.1 ps,
  TNS 0, hold WS +46.2 ps (the flow's post-synthesis report; about 80
  minutes wall on the loaded machine; the script's own OpenSTA step had not
  finished when this was written). Worst path: a lane's format register
  ``fmt_q`` to its operand residue register ``xres_q`` of the unpack stage
  (1,921.4 ps arrival). The unit keeps the 250 ps margin.
- Whole unit, RTL of commit 9f341db (the recurrence check's residue trees
  registered in the round stage, the registered shared-port request):
  ``TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash syn/run_synth.sh edge
  ogv_divsqrt_syn``: 86,035 cells, 10,361.1 um2, setup WS +538.8 ps, TNS 0,
  hold WS +47.4 ps (about 90 minutes wall on the loaded machine). Worst
  endpoints (OpenSTA on the same netlist): the recurrence check's
  registered product residue in the round stage (``u_res_chk.prod_q``,
  from the quotient register ``q_q`` through the residue trees and the
  mod-15 product, 1,952.7 ps arrival, +538.8 ps), then the operand residue
  registers ``xres_q`` of the unpack stage (+541.4 ps and up). The check
  cycle's error bit is no longer among the worst paths. The unit keeps the
  250 ps margin.
- Whole unit, RTL of commit 8c37353 (the whole recurrence check in the
  check cycle): 81,921 cells, 9,871.7 um2, setup WS +239.4 ps, TNS 0, hold
  WS +46.2 ps, below the 250 ps margin (architecture chapter, Timing
  between units). The four worst endpoints were the lanes' residue error
  bits of half 0 (+239.4 to +278.1 ps: from the quotient register ``q_q``
  through the residue trees, the product and the comparison of the check
  cycle, 2,251.5 ps arrival), then registers that the round stage loads
  from the exponent register ``exp_q`` and the lanes' result registers
  (+278.9 ps and up). The read request ``rd_req_o`` arrived at 998.9 ps at
  worst (from the ``sb_written_i`` input: combinational in the request
  cycle) and ``sb_evt_valid_o`` was in the grant's cycle.
- Lane core alone, RTL of commit 8c37353 (``TMPDIR=/tmp nice -n 10 env
  NUM_CORES=1 bash syn/run_synth.sh edge ogv_div_lane``): 16,645 cells,
  1,956.4 um2, setup WS +367.9 ps, TNS 0, hold WS +48.0 ps, worst path the
  same check cycle (2,122.0 ps arrival). Not run again on this RTL.

Paths left: none fails. The check cycle now holds
the injection flip, one rotation, one mod-15 addition and the comparison
behind registers (Residue check); the round stage gains the residue trees
beside the rounder, on registers that it does not change, and they are now
the unit's tightest paths.

Timing budget
^^^^^^^^^^^^^

Outputs of ``ogv_divsqrt`` (ports as named at the unit's flat-port netlist
boundary) by the RTL; their latest arrivals on this RTL are not measured (the
run did not finish):

=============================== =============================================
output                          timing
=============================== =============================================
``uop_i.ready``                 the unit queue's count (a flop) compared with
                                its depth
``rd.req``, ``rd.slot``         driven from a flop (the request register)
``sb.evt_valid``,               driven from a flop (the read-event register,
``sb.evt_slot``,                loaded the cycle before)
``sb.evt_par``
``wr.req``                      the back state register (a flop decoded,
                                no flush gate)
``wr.slot``, ``wr.par``,        the context FIFO's head (its entry behind the
``wr.tag``                      read pointer) and the back beat counter
``wr.wdata``, ``wr.lane_we``    the write buffer and old-word registers merged
                                per element below VL
``cpl.valid``                   feed-through of ``ctl.flush`` (below); else
                                the back state
``cpl.cpl``                     the context FIFO head's tag, the
                                accumulation registers and the machine-check
                                bits of its parity
``res_fault.valid``,            driven from a flop (the fault report
``res_fault.info``              register; constant fields)
=============================== =============================================

Feed-throughs, by the RTL (every combinational path from an input port to
an output port; not yet measured on a netlist of this RTL):

.. feed-throughs: ogv_divsqrt

============ =============== ====== =========================================
input        output          budget reason
============ =============== ====== =========================================
ctl.flush    cpl.valid       200    no completion report in a flush cycle
                                    (one gate behind the input)
============ =============== ====== =========================================

The shared read port has no feed-through in this unit: ``rd.req``,
``rd.slot``, ``rd.tag`` and ``rd.orphan`` leave from the request register,
``rd.gnt`` and the scoreboard view go into registers only, and ``sb.evt_*``
leave from the read-event register. The write request leaves the state
register with no flush gate (the writeback network withholds every grant in
a flush cycle itself, and the flush clears the state, so the request drops
in the next cycle); the network's grant comes back into this unit's flops
only (the back state, the beat counter, the write buffer's collect bits and
the accumulation registers): a path through the network passes its
feed-through alone. ``cpl.valid`` ends in the commit unit's completion
queue.

Clock gating
------------

The divide unit is one gated region (clock gating chapter): the whole
``ogv_divsqrt`` instance, its unit queue included, runs on the region's
gated clock. ``idle_o`` (registered, on the gated clock) is high when the
unit queue and the context FIFO are empty (so no operation is in a lane
and the operand and write buffers are empty), the front is idle, and no
read request, read data, read event or residue report is pending; the
region's busy term is its inverse. Wake: the issue register holds a DIV uop
or the unit push register offers one, or the safety manager raises an
injection request. While gated, ``uop_i.ready`` holds the value of an empty
queue; the push arrives only with the region's clock running.
