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
      // residue checks of the recurrence and the rounder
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
                     bit, ``ogv_fp_round`` (``REG_CHK = 1``; PREC 53 for
                     FP64 and half 0, PREC 24 for half 1); result registered,
                     the rounders' check operands registered
N+4         check    ``out_valid_o`` high (result presented); residue checks
                     of the recurrence and of both rounders on held
                     registers, error bits registered (``res_err_o`` in
                     cycle N+5)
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

After each iterated element the check cycle (the cycle after the round
stage, the first cycle of ``out_valid_o``) checks, modulo 15 (common cell
``ogv_residue15``), the relation the recurrence maintains between the
registers: ``x = Q d + r`` for division and ``x = S S + r`` for the square
root, with ``x`` the unpacked significand of the dividend or radicand,
``d`` the divisor, ``Q`` / ``S`` the uncorrected quotient or root register and
``r`` the final residual (the powers of two that scale each term are
rotations of the 4-bit residue, since ``16 = 1 mod 15``). The check is split
over the round stage and the check cycle (``ogv_div_res_chk``): in the
round stage the recurrence registers hold their final values (``rem_q`` is
loaded at the end of the remain stage, ``Q``, ``Q - ulp``, ``d`` and the
operand residues earlier), and the residue trees of ``Q``, ``d`` and ``r``
(30-bit halves), the element residues (FP64: the two halves combined), the
scaled residue of ``x``, the product ``Q d`` (or ``S S``) with its scale and
the residual's residue with its scale are formed from them and registered at
the end of the round stage (datapath registers, loaded in the round stage);
the check cycle forms the right-hand side from those registers (the
injection flip, one rotation, one mod-15 addition) and compares. The
check's result is therefore in the same cycle as with the whole check in
the check cycle, and a new operation (loading the recurrence registers from
the cycle after its accept) cannot disturb it. In the same
cycle each element's rounder is checked: ``ogv_fp_round`` (``REG_CHK = 1``)
registered its check's operands at the end of the round stage (rounder chapter, Registered
check) and compares them in the check cycle. A mismatch of either check sets
``res_err_o[h]`` of the element's half (FP64: bit 0) for one cycle, the cycle
after ``out_valid_o`` rises (registered; one pulse when both checks of a half
mismatch). A pulse on ``res_inj_i[h]`` arms an injection that flips bit 0 of
the residual's residue and bit 0 of that half's rounder residue in the next
check of that half, once (one pulse); it stays armed across operations and
flushes until a check of that half consumes it. The checks of an operation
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
in parallel the on-the-fly conversion multiplexers. The unpack stage holds
the unpacker (leading-zero count and shift) and the start-table lookup; the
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
the unit ``ogv_divsqrt`` (it needs the interfaces of ``rtl/pkg`` and the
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

Sequencing
~~~~~~~~~~

``ogv_divsqrt #(CFG)`` executes the DIV instructions of its unit queue
(``ogv_fifo``, ``CFG.uq_depth`` entries, pushed by issue like the load and
store queues) one at a time in order, destination beat by destination beat,
with one pass (FP64, FP32) or two passes (FP16, BF16: the low, then the high
16-bit element of every 32-bit half) per beat. The elements of one pass run
in parallel in the ``NLANES`` lane cores. Per beat ``j`` the sequencer
(``seq_state_e``) goes through:

=========== ==================================================================
state       work
=========== ==================================================================
S_IDLE      the head instruction starts; when it reads ``a``, the read of
            source ``a`` of beat 0 is decided here once
            ``written[slot][par_vs1[0]]`` (RAW), and the unit goes to S_RDB;
            otherwise to S_RDA
S_RDA       decide the read of source ``a`` (``VS1``) of beat ``j`` once
            ``written[slot][par_vs1[j]]`` (RAW), then S_RDB; for ``VSCALAR``
            and SQRT (no ``a``) decide the read of source ``b`` here, then
            S_RDW
S_RDB       decide the read of source ``b`` (``VS2``) of beat ``j`` once
            ``written[slot][par_vs2[j]]`` and the request register is free
            (empty, or its request of ``a`` granted in this cycle)
S_RDW       the read of ``b`` is presented until granted
S_RDD       the last source word arrives (read data one cycle after the grant)
S_LAUNCH    every lane accepts the pass (all lanes are idle here)
S_WAIT      collect the lanes' results (each lane's ``out_valid_o``; the
            lanes' latencies differ when some elements exit early)
S_SUM       accumulate the pass's flags and the lowest trapping element; a
            second 16-bit pass returns to S_LAUNCH
S_WCHK      WAW/WAR check of destination beat ``j`` at write time, as the load
            path: ``written[slot][p] && rd_idle[slot][p]`` with
            ``p = par_vd[j]`` (the two-bit generation before this
            instruction), or ``wr_ok[slot][p + 1]`` (this writer of
            generation ``p + 1`` has passed them already; generation ``p``
            may have been reused by a younger writer since); a partial beat
            (a lane word holding elements at and past ``VL``) decides the
            read of the old destination word with the passed check
S_RDO       the read of the old destination word is presented until granted
S_ROW       the old word arrives
S_WR        request the writeback network with the parity of generation
            ``p + 1`` (its low bit: the write completes the slot's oldest
            unwritten generation, scoreboard and issue chapter),
            request and payload held until ``gnt``; the last beat goes to
            S_CPL, the others to beat ``j + 1``: when it reads ``a``, the
            read of ``a`` of beat ``j + 1`` is decided in the grant cycle
            (RAW as in S_RDA) and the unit goes to S_RDB, otherwise to S_RDA
S_CPL       completion report; the queue entry is popped
=========== ==================================================================

Shared read port (registered request): ``rd.req`` and ``rd.slot`` come from
the unit's request register (architecture chapter, Timing between units). A
read is decided one cycle before it is presented: in the states above the
sequencer checks the read's condition on the state of that cycle and, when
the request register is empty or its request is granted in that cycle,
loads the target (``a``, ``b`` or the old word), slot and generation into
it; the request is presented from the next cycle and held until ``gnt``.
The grant (the take) feeds only the unit's registers: the request register,
the sequencer state, the data-arrival target and the read-event register.
The decisions sit one state earlier than the requests of the sequence
without the register (the start of an instruction, a write grant, the read
of ``a``, the passed write check), so every grant comes in the cycle the
unregistered sequence had its request in, and a beat takes as many cycles
as before (Latency): source ``b`` is requested in the cycle after the grant
of ``a`` when the port is free.

Read event: the take of a counted read (``a``, ``b``) in cycle T loads a
register that drives ``sb.evt_valid``, ``evt_slot`` and ``evt_par`` in
T + 1, with the two-bit generation it read. The reader count of that
generation drops, and ``rd_idle`` rises, one cycle later than with an event
in the grant cycle: a younger writer waiting for this read (WAR) and the
generation's reuse at issue are released one cycle later. The unit's own
write of an in-place instruction is not delayed by it (the write check comes
after the lane latency). An event presented in a flush cycle belongs to a
take of the cycle before; the scoreboard's flush reset takes precedence over
it. A grant in a flush cycle takes nothing, so no event follows a flush
cycle.

Operands: DIV takes ``x = b, y = a``, RDIV ``x = a, y = b``, SQRT ``x = b``.
The scalar of a ``VSCALAR`` command replaces ``a`` in every element
(replicated per element width). Source reads are counted reads (issue adds
them to the reader counts; the unit reports a read event ``sb.evt_*`` in the
cycle after the grant of each, from a register, with the two-bit generation
``par_vs1[j]`` or ``par_vs2[j]`` it read); the old-value read of a partial beat is not counted
(the S_WCHK checks come first, and a younger writer of the slot waits for
this unit's write). Lane words wholly at or past ``VL`` are not written
(``lane_we`` low); elements at or past ``VL`` in a written lane word keep
their old value. ``VL = 0`` (no destination beat) goes straight to S_CPL.

Latency
~~~~~~~

With every check passing at once, immediate grants and ``L`` the lane
latency of the table above (per format, operation and early exit), a beat
takes ``L + 7`` cycles with one pass and ``2 L + 9`` with two passes (plus 2
for the old-value read of a partial beat); an instruction of ``n`` beats
takes ``1 + n (L + 7) + 1`` cycles from the cycle its uop is at the head of
an idle unit to its completion report (one pass). For example an FP32
division of one full beat: 1 + 25 + 1 = 27 cycles; FP64 division of 16
beats (LMUL 8): 1 + 16 x 39 + 1 = 626 cycles. These figures follow from the
state sequence above; the lane latencies ``L`` are measured by the lane bench
(``dv/tests/divsqrt``, test ``test_div_latency``); the unit's sequence has no
measurement at the top level yet (see the README's known-issues list).

The registered read request (Sequencing) leaves these figures as they were:
every read is decided where the sequence without the register presented
it, one state earlier, so its grant comes in the same cycle. It costs a
cycle where a read waits for its RAW condition (``written`` of a source
generation, for example a source still being computed by another unit):
the read is decided in the first cycle the condition holds and granted in
the next, one cycle later than a request in that cycle. The read events
come one cycle after their grants (Sequencing), so a younger writer that
waits for this unit's source read (WAR) starts one cycle later. In a
dependent chain of DIV instructions the source is written before the next
instruction starts (the write precedes the completion report), so a link
keeps its length: ``top::TestPerfDivLatency`` checks it against
``L + 10`` (one pass) and ``2 L + 12`` (two passes). Measured on the RTL of
commit 9f341db (``python dv/tests/top/run.py --config 0 --tests
test_perf_div_latency``): cycles per link FP64 41 / 38, FP32 27 / 23, FP16
33 / 27, BF16 31 / 23 (division / square root; ``L + 9`` and
``2 L + 11``, as before the registered request; the same links in the
safety-monitor configuration); a single instruction, from
its command beat to its response, FP64 46 / 43, FP32 32 / 28, FP16 38 / 32,
BF16 36 / 28 cycles (one cycle more than the figures recorded before this
change; the cause of that cycle was not traced, and the specification gives
no figure for it).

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

In a cycle with ``ctl.flush`` the unit empties its queue, returns to
S_IDLE at the end of the cycle, drops its completion report (gated by the
flush in that cycle) and the lanes abort (``flush_i``). Its write request
is the state register's decode with no flush gate: a request up in the
flush cycle stays up in that cycle, the writeback network grants nothing in
a flush cycle (writeback chapter), and the request is gone in the next
cycle with the state. No write and no completion follow for any
instruction issued before the flush. A shared-port
read request that is waiting (presented and not granted) is not withdrawn:
the register file's port rule (register file chapter, Checker) holds it, with
its slot, until the VRF grants it. Such a request is orphaned by the flush:
its grant, in the flush cycle or later, takes no data, reports no read event
and advances no state, and the unit decides no new read before that grant
(so the next request is presented in the cycle after it). No read is decided
in a flush cycle, and a request register that holds no waiting request is
cleared by the flush.

Faults and injection
~~~~~~~~~~~~~~~~~~~~

Every residue mismatch of a lane check (``res_err_o``, one pulse per
mismatching element) is reported to the safety manager on ``res_fault`` one
cycle later (registered): source FSRC_RESIDUE, pipe 3, block BLK_DIV, the
lowest lane and half that mismatched in that cycle. The report is made also
when a flush arrives in the cycle of the check (the lane reports the checks
of its check cycle regardless of the flush), so it is made exactly once.
The lane's error pulse comes one cycle after its ``out_valid_o`` rises; the
unit is then in S_SUM at the earliest and completes (S_CPL) no earlier than
three cycles later (S_WCHK, S_WR), and ``res_mc_q`` is cleared only when the
next instruction starts, so the machine check is that instruction's. A
second pass of a two-pass beat launches after S_SUM, so its pulse also
arrives before the completion. An
injection from the register block (``inj_i``: target INJ_RESIDUE, pipe 3,
block BLK_DIV, lane, sub-datapath) arms the chosen lane and half
(``res_inj_i``); the next check there mismatches.

Checker
~~~~~~~

``ogv_divsqrt_chk`` (bound into every ``ogv_divsqrt``): a refused read
request is held with its slot until granted, also across a flush; a refused
write request is held with its payload, also in a flush cycle; no write
grant in a flush cycle, and no write request in the cycle after one; the
read and write waits stay within their bounds; a read event only in the
cycle after a grant that was not in a flush cycle; a lane starts only when ready; no two completion
reports in consecutive cycles; a lane presents a result only while the unit
waits for one.

Front end
~~~~~~~~~

DIV, RDIV and SQRT are legal with FMT matching SEW and aligned register
groups (VD, VS2, and VS1 where read); VSCALAR is legal for DIV and RDIV and
illegal for SQRT; WIDEN is illegal. The decoder sends them to ``UNIT_DIV``
with ``rd_vs1`` for DIV and RDIV without VSCALAR, ``rd_vs2`` and ``wr_vd``.
Both configurations contain the unit.

Timing
~~~~~~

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
``wr.req``                      the sequencer state register (a flop
                                decoded, no flush gate)
``wr.slot``, ``wr.par``,        the head instruction (the unit queue's
``wr.tag``                      entry behind its read pointer) and the beat
                                counter
``wr.wdata``, ``wr.lane_we``    the result and old-value registers merged
                                per element below VL
``cpl.valid``                   feed-through of ``ctl.flush`` (below); else
                                the sequencer state
``cpl.cpl``                     the head instruction's tag and the
                                accumulation registers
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

The shared read port has no feed-through in this unit: ``rd.req`` and
``rd.slot`` leave from the request register, ``rd.gnt`` and the scoreboard
view go into registers only, and ``sb.evt_*`` leave from the read-event
register. The write request leaves the state register with no flush gate
(the writeback network withholds every grant in a flush cycle itself, and
the flush clears the state, so the request drops in the next cycle); the
network's grant comes back into this unit's flops only (the state, the beat
counter, the request register's decision for the next beat's source a): a
path through the network passes its feed-through alone. ``cpl.valid`` ends
in the commit unit's completion queue.

Clock gating
------------

The divide unit is one gated region (clock gating chapter): the whole
``ogv_divsqrt`` instance, its unit queue included, runs on the region's
gated clock. ``idle_o`` (registered, on the gated clock) is high when the
unit queue is empty, the state is idle, and no read request, read event,
write request, completion report or residue report is pending; the
region's busy term is its inverse. Wake: the issue register holds a DIV uop
or the unit push register offers one, or the safety manager raises an
injection request. While gated, ``uop_i.ready`` holds the value of an empty
queue; the push arrives only with the region's clock running.
