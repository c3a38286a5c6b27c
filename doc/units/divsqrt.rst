Divide and square root unit
===========================

``ogv_divsqrt`` (``rtl/divsqrt/``) executes the DIV class of the programming
model (DIV ``d = b / a``, RDIV ``d = a / b``, SQRT ``d = sqrt(b)``) for all
four formats. It holds ``NLANES`` lane cores ``ogv_div_lane``, each a shared
iterative radix-4 digit-recurrence datapath for division and square root that
computes one FP64 element or two independent 32-bit-format elements at a
time. Special operands exit early without iterating, a flush aborts the
recurrence within one cycle, every result is rounded once by the shared
rounder ``ogv_fp_round``, and every iterated element is checked by a mod-15
residue check of the recurrence.

Lane core
---------

Ports
~~~~~

::

  module ogv_div_lane (
      input  logic                  clk,
      input  logic                  rst_ni,
      input  logic                  flush_i,      // abort: no out_valid_o for any operation accepted before
      // request
      input  logic                  in_valid_i,
      output logic                  in_ready_o,   // idle (one operation per lane at a time)
      input  ogv_pkg::fp_fmt_e      fmt_i,
      input  logic                  sqrt_i,       // 1: sqrt(x), y ignored
      input  ogv_pkg::rm_e          rm_i,         // resolved mode (never RM_DYN)
      input  logic            [1:0] act_i,        // active halves (FP64: bit 0 only)
      input  logic           [63:0] x_i,          // dividend or radicand
      input  logic           [63:0] y_i,          // divisor
      // result, held until accepted
      output logic                  out_valid_o,
      input  logic                  out_ready_i,
      output logic           [63:0] res_o,
      output ogv_pkg::flags_t [1:0] flags_o,      // per half (FP64: half 0)
      // residue check of the recurrence
      output logic            [1:0] res_err_o,    // mismatch per half, one-cycle pulse, registered
      input  logic            [1:0] res_inj_i     // flip one residue bit of the next check of that half
  );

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

- ``in_ready_o`` is high when the lane holds no operation (no operation in
  the recurrence and no result waiting): one operation per lane at a time.
  An operation is accepted in a cycle with ``in_valid_i`` and ``in_ready_o``
  high (cycle 0).
- ``out_valid_o`` rises in cycle ``L`` and stays high with ``res_o`` and
  ``flags_o`` stable until a cycle with ``out_ready_i`` high; ``in_ready_o``
  is high again from the next cycle. ``L`` depends only on the format, the
  operation and whether every active element exits early:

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
- ``flush_i`` aborts: in a cycle with ``flush_i`` high the lane drops its
  operation, including one accepted in the same cycle and a result waiting
  at the output; ``out_valid_o`` is low in that cycle and is never raised for
  a dropped operation. The lane is idle (``in_ready_o`` high) from the next
  cycle.
- Control state (the stage, the iteration counter, the valid bits and the
  pending residue injections) is reset by ``rst_ni``; the datapath registers
  load with their stage and are not reset.

Stages
~~~~~~

=========== ======== ==========================================================
cycle       stage    work
=========== ======== ==========================================================
0           accept   operands, format, mode, operation and active halves
                     registered
1           unpack   per half: ``ogv_fp_unpack`` (leading-zero count and
                     shift normalize subnormals), special cases, result
                     exponent, residual, divisor and root start values,
                     residues of the operands
2 .. N+1    iterate  one radix-4 digit per cycle per element
N+2         remain   carry-propagate addition of the final residual (per half)
N+3         round    residual sign and zero test, quotient correction, sticky
                     bit, ``ogv_fp_round`` (PREC 53 for FP64 and half 0,
                     PREC 24 for half 1), residue check; result registered
=========== ======== ==========================================================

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

After each iterated element the round stage checks, modulo 15 (common cell
``ogv_residue15``), the relation the recurrence maintains between the
registers: ``x = Q d + r`` for division and ``x = S S + r`` for the square
root, with ``x`` the unpacked significand of the dividend or radicand,
``d`` the divisor, ``Q`` / ``S`` the uncorrected quotient or root register and
``r`` the final residual (the powers of two that scale each term are
rotations of the 4-bit residue, since ``16 = 1 mod 15``). A mismatch sets
``res_err_o[h]`` of the element's half (FP64: bit 0) for one cycle, the cycle
``out_valid_o`` rises (registered). A pulse on ``res_inj_i[h]`` arms an
injection that flips bit 0 of the residual's residue in the next check of
that half, once; it stays armed across operations and flushes until a check
of that half consumes it. The check of an operation in its round cycle is
reported even when ``flush_i`` is high in that cycle; an operation flushed
earlier is not checked.

The check covers the carry-save additions of the recurrence, the divisor
multiple and root-term formation, the on-the-fly conversion registers and
the final residual addition. It does not cover the digit selection (a wrong
digit keeps the relation; only a residual out of bounds would show it), the
quotient correction and the rounder.

Timing
~~~~~~

One iteration: a 9-bit estimate addition, four 9-bit comparisons against the
table thresholds, the multiple selection (5:1) and one 3:2 carry-save row,
in parallel the on-the-fly conversion multiplexers. The unpack stage holds
the unpacker (leading-zero count and shift) and the start-table lookup; the
remain stage one 60-bit carry-propagate addition; the round stage the zero
test, the correction multiplexer and the rounder.

Divide unit
-----------

``ogv_divsqrt #(CFG)`` executes one DIV instruction at a time from its unit
queue (``ogv_uop_if``, fed by issue like the store and load queues), beat by
beat:

- Operands: through the VRF's shared read port (``ogv_vrf_rd_if`` client of
  the shared-port arbitration, next to store data and load merge): per beat
  the ``b`` source (``VS2``) and, unless ``VSCALAR``, the ``a`` source
  (``VS1``); DIV takes ``x = b, y = a``, RDIV ``x = a, y = b``, SQRT
  ``x = b``. The scalar of a ``VSCALAR`` command is broadcast to every
  element. Before each source beat read the unit waits for the scoreboard's
  RAW check ``written[slot][par]`` (``ogv_sb_if``) and reports a read event
  for each counted read.
- Tail: the last partial beat (elements at or past ``VL``) reads the old
  destination beat through the same port and keeps its tail elements.
- Execution: the elements of one beat run in parallel across the lanes; an
  FP64 or FP32 beat is one pass per lane, an FP16/BF16 beat two passes (the
  low then the high 16-bit element of every 32-bit half). Beats go through
  one at a time.
- Write: destination beat ``j`` waits for the scoreboard's WAW/WAR checks at
  write time (``written[slot][!par]`` and ``rd_idle[slot][!par]``, as the
  load path does), then requests the writeback network (``ogv_vrf_wr_if``,
  one writer in the arbitration, holding the request until granted) with
  generation ``!par_vd[j]``. Dependents chain on the written flags beat by
  beat; younger independent work keeps issuing meanwhile (the scoreboard
  treats the unit as a pipe of variable latency).
- Completion (``ogv_cpl_if``): after the last beat is written, flags = OR of
  the active elements' flags; an enabled flag traps with cause FP and the
  lowest element index whose enabled flag is set; a residue mismatch (or an
  uncorrectable VRF error on an operand) completes as a machine check with
  cause RESIDUE (ECC_UE).
- Flush (``ogv_ctl_if``): the instruction is dropped, the lanes abort, no
  further write and no completion.
- Faults: a residue mismatch of any lane and half is reported to the safety
  manager on the unit's ``ogv_fault_if`` port (source FSRC_RESIDUE, block
  BLK_DIV, pipe 3, lane and sub-datapath of the first mismatch).
- A bound checker (``ogv_divsqrt_chk``) carries the unit's handshake
  assertions.

Front end
~~~~~~~~~

DIV, RDIV and SQRT are legal with FMT matching SEW; VSCALAR is legal for DIV
and RDIV and illegal for SQRT; WIDEN is illegal.

Synthesis
~~~~~~~~~

The lane core is synthesized alone at the slow corner in the main
configuration with ``bash syn/run_synth.sh edge ogv_div_lane``; the figures
are in the README's measured results.
