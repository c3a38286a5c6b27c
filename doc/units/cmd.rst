Command front end
=================

``ogv_cmd`` (``rtl/cmd/``) takes command frames from the ``s_cmd``
AXI4-Stream, queues them, decodes them in order into micro-instructions
(``ogv_pkg::uop_t``) for issue, executes the configuration commands, keeps the
trapped state of the front end and runs the command watchdog.

Files: ``rtl/cmd/cmd.f`` lists ``ogv_cmd_pkg.sv`` (frame record, frame length
rule, reset configuration), ``ogv_cmd_frame.sv`` (frame assembly),
``ogv_cmd_dec.sv`` (decode and legality), ``ogv_cmd_wdog.sv`` (watchdog) and
``ogv_cmd.sv`` (the unit). It needs ``rtl/pkg`` and ``ogv_fifo`` from
``rtl/common/common.f``. ``rtl/cmd/cmd_chk.f`` lists the bound checkers
``ogv_cmd_chk.sv`` and ``ogv_cmd_wdog_chk.sv`` (each with its ``bind``
statement; simulation only).

Ports
-----

============== ==================== ==========================================
port           type                 meaning
============== ==================== ==========================================
clk, rst_ni    in                   clock, synchronous active-low reset
s_cmd          ogv_axis_if.dst      64-bit command frames
uop_o          ogv_uop_if.src       decoded micro-instructions to issue
ctl            ogv_ctl_if.unit      flush, trapped, committed configuration,
                                    ``cq_busy``, ``commit_valid``
regs           ogv_regs_if.cmd      ``cfg.wdog_limit``
wdog_fault     ogv_fault_if.src     watchdog expiry report (FSRC_WATCHDOG)
wdog_expired_o out                  watchdog has expired since reset
============== ==================== ==========================================

Pipeline
--------

=========== ===================================================================
stage       work
=========== ===================================================================
frame       ``ogv_cmd_frame``: one beat per cycle; the command word and up to
            two scalar beats are kept; on the TLAST beat the frame (word,
            scalars, malformed bit) is pushed into the command queue
queue       ``ogv_fifo`` of ``CFG.cmdq_depth`` frames (193 bits each)
decode      ``ogv_cmd_dec`` (combinational) on the queue head, against the
            speculative configuration; the result is registered in the output
            stage when the stage is empty or issue takes its uop
output      one registered uop, offered to issue on ``uop_o``
=========== ===================================================================

A one-beat frame accepted in cycle t is offered to issue in cycle t+2. With
issue taking a uop every cycle, one-beat commands flow at one per cycle end to
end; a frame of n beats takes n cycles on ``s_cmd``. TREADY is low only while
the command queue is full (the output stage holds one more command).

Timing
------

Synthesis of the unit alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires): ``bash syn/run_synth.sh edge ogv_cmd_syn``,
through the flat-port wrapper ``syn/wrap/ogv_cmd_syn.sv`` (interfaces
instantiated inside, wires only; the register-interface members the front
end does not read tied to zero). The SDC gives every port 20% of the period,
so a path from an input to a register has 2.0 ns. On the RTL of commit
8c37353: 20,607 cells, 2,833.9 um2, setup WS +1,395.9 ps, TNS 0, hold WS
+48.2 ps. The worst path runs from ``ctl.flush`` (input at 500 ps) through
the decode advance into the sequence-number increment (``seq_q``, 1,085.2 ps
arrival against 2,481.1 ps required). The worst path between registers
ends in the output-stage uop register (907.4 ps arrival, slack
+1,584.9 ps; OpenSTA ``report_checks -from [all_registers -clock_pins] -to
[all_registers -data_pins]`` on the same netlist). No path fails.

In the synthesis of the whole main configuration (``make synth``,
hierarchical, RTL of commit 8c37353, before the cuts of the architecture
chapter's Timing between units) the worst path ends in this unit: from the
load data path's token register through the load writer's bank grant, the
scoreboard's write event, the issue decision and ``uop_i.ready`` into the
front end's dequeue and sequence number (3,177.9 ps arrival against
2,480.9 ps required, setup WS -697.0 ps); the next four endpoints are the
same chain into the command queue's count (``u_cmd.u_cmdq.count_o``) and
``seq_q``.

Timing budget
~~~~~~~~~~~~~

Measured on the unit's netlist from the unit-by-unit synthesis of
``ogv_top`` (``syn/run_units.sh``; the unit as elaborated in the top level,
ports named ``<interface>.<signal>``) by ``bash syn/feedthrough.sh edge
safety`` (``make feedthrough``): ASAP7 slow corner, post-synthesis, no
wires, RTL of commit 6ab273f. Outputs, latest arrival after the clock edge
(main configuration / safety-monitor configuration):

==================== ===========================================================
output               arrival
==================== ===========================================================
``s_cmd.tready``     231.8 / 163.6 ps (the command queue's full flag, from
                     its count)
``uop_o.valid``      182.1 / 154.9 ps from the output stage's flops, plus
                     the feed-throughs below
``uop_o.uop``        driven from a flop
``wdog_fault.valid`` driven from a flop
``wdog_fault.info``  constant (source FSRC_WATCHDOG, other fields zero)
``wdog_expired_o``   driven from a flop
==================== ===========================================================

Feed-throughs: the flush and the completion-queue state gate the output
stage's valid in the cycle they arrive; both come from flops of the commit
unit.

.. feed-throughs: ogv_cmd

=============== =============== ====== =========================================
input           output          budget reason
=============== =============== ====== =========================================
ctl.flush       uop_o.valid     300    no uop is offered in the flush cycle;
                                       the held uop is rewritten to FLUSHED
                                       at the same edge
ctl.cq_busy     uop_o.valid     300    a CLRTRAP is offered only while the
                                       completion queue is empty, so that
                                       issue never holds it behind an older
                                       command that may still trap
=============== =============== ====== =========================================

Frames
------

The number of scalar beats a command needs follows the programming model's
command-stream table and is computed from the command word (the first beat).
A frame whose TLAST comes on another beat is malformed: the front end takes
every beat up to and including TLAST (the beat count saturates at three, so
a frame of any length is consumed), pushes one frame marked malformed, and
the command decodes as illegal. Commands of unknown class or function need no
scalar beat; they are illegal whatever their length. Scalar beats a frame
does not carry read as zero.

Decode
------

Every uop field is filled except ``tag`` and ``par_*`` (issue fills them):

- identity: ``seq`` (frame counter from 0 after reset, modulo 2^16),
  ``host_tag``, ``suppress``, ``irq``;
- ``cls``, ``funct``, ``fmt``, ``stype``, ``dtype``, ``widen``, ``vscalar``,
  ``vd``, ``vs1``, ``vs2`` from the command word;
- ``rm``: the command's mode, or the dynamic mode when the field is 7;
  ``trap_en``, ``sew``, ``lmul``, ``vl``: the configuration at decode;
- ``unit``: UNIT_FMA, UNIT_LOAD, UNIT_STORE for legal vector commands, else
  UNIT_NONE;
- register use: FMA reads ``vs1`` unless VSCALAR, always ``vs2``, ``vd`` for
  MACC to NMSUB (functions 4 to 11), writes ``vd``; LOAD writes ``vd``; STORE
  reads ``vd`` (its data). UNIT_NONE uops read and write nothing. The old destination value
  needed to merge a partial last beat is not flagged in ``rd_vd``; the pipe
  and the LSU read it through their own ports;
- ``scalar``: the FP scalar beat of an FMA with VSCALAR, bits above SEW
  cleared; ``addr``: the first scalar beat of a load or store; ``stride``: the
  second scalar beat of a strided access; otherwise zero;
- ``src_beats = ceil(VL x SEW / BEAT)`` and ``dst_beats`` the same, or
  ``ceil(VL x 32 / BEAT)`` for widening; both by shift and a rounding add,
  with BEAT = 64 x NLANES. For a store, ``dst_beats`` counts the beats of its
  data group. A segmented LOAD or STORE (``nf = NF > 0``) counts its register
  span instead: ``dst_beats`` and ``src_beats`` are ``nf x LMUL x BPR +
  ceil(VL x SEW / BEAT)`` (a shift of ``nf`` by ``LMUL`` and ``log2 BPR``,
  and an add), the beats from the first beat of field 0 to the last touched
  beat of the last field (load-store unit chapter, Segmented and
  fault-only-first accesses); at ``VL = 0`` both are zero (the access
  touches no beat: no filler beat is written or read);
- ``nf`` (bits 42:40) and ``fof`` (bit 43) of a LOAD or STORE, zero for
  every other command;
- ``pre_status``, ``pre_cause``, ``pre_result`` (below).

Legality
--------

A command is illegal (UNIT_NONE, ``pre_status`` ST_TRAP, ``pre_cause``
CAUSE_ILLEGAL, no register access) when any rule of the programming model's
legality section fails:

- the frame is malformed;
- the class is not 0 to 5, or the function is not listed for the class;
- vector classes: bits 47:40 are not zero (LOAD and STORE: bits 47:44, or
  bit 43 on anything but a unit-stride LOAD; FDOT4 and MISC CVT: below); RM
  is 5 or 6; the FMT width
  differs from SEW (not checked for a LOAD or STORE at SEW 8), or SEW is 8 on
  a command other than a LOAD, STORE or FP8 operation; VD is not aligned to
  its group (``2 x LMUL`` for widening), VS1 (when read) or VS2 (FMA) is not
  aligned to LMUL;
- FMA: WIDEN outside functions 0 to 7 with FMT FP16 or BF16 and LMUL at most
  4, or a widening destination group that overlaps a source group read;
- FMA FDOT4 (function 16): legal with FMT FP32, SEW 32, WIDEN clear, VD,
  VS2 and VS1 (when read) aligned to LMUL, and of bits 47:40 only F8A (44)
  and F8B (45) possibly set; the uop carries them as ``f8a`` and ``f8b``
  (``fp8_fmt_e``), reads VD as the addend like the accumulate forms, and has
  ``src_beats = dst_beats = ceil(VL x 32 / BEAT)`` (VL counts dot products);
- MISC CVT with F8CVT (bit 46): legal when exactly one of STYPE and DTYPE is
  zero (the FP8 side, format F8A, bit 44) and the other is FP32, FP16 or
  BF16; widening (STYPE zero) at SEW 8, the only MISC command legal at SEW
  8, narrowing (DTYPE zero) at the SEW of STYPE; SAT (bit 47) only when
  narrowing; F8B (45) and bits 43:40 reserved; F8A, F8CVT and SAT illegal on
  every other MISC function. The group rules of CVT apply with the FP8 side
  8 bits wide: destination group ``max(1, LMUL x dw / sw)`` registers (at
  most 8, VD aligned to it), no overlap with the source group,
  ``src_beats = ceil(VL x sw / BEAT)``, ``dst_beats = ceil(VL x dw / BEAT)``.
  The uop carries ``f8cvt``, ``sat`` and ``f8a`` to the misc pipe;
- LOAD and STORE: VSCALAR or WIDEN set, or the base address has bits 63:32
  set; an indexed access (function 2) whose VS2 is not aligned to LMUL;
  ``NF > 0`` on an indexed access, ``(NF + 1) x LMUL > 8`` or ``VD + (NF +
  1) x LMUL > 32``;
- configuration class: a bit outside CLASS, FUNCT, SUPPRESS, IRQ, HTAG and
  the function's own fields is set (the masks are built from the package's
  named field positions and the widths of their types); SETRM with a mode
  above 4. SETVL accepts SEW 0 (8 bits): ``VLMAX = LMUL x VLEN / 8``.

FMT is checked against SEW for every vector class, loads and stores included,
as the legality rule is written, except for a MISC convert, whose STYPE sets
SEW instead (FMT not used). An indexed load or store reads VS2 (``rd_vs2``)
and has one scalar beat, the base address. DIV commands (DIV, RDIV, SQRT) go
to ``UNIT_DIV`` with the rules of the divide and square root chapter (Front
end). MISC commands go to ``UNIT_MISC`` with the rules of the misc and
convert pipe chapter (Destination group and legality): STYPE and DTYPE are
checked for a convert and passed through for every MISC command.

Configuration commands
----------------------

Configuration commands execute at decode, in program order, on the
speculative configuration (VL, SEW, LMUL, dynamic rounding mode, trap
enables): SETVL sets SEW and LMUL and grants ``VL = min(AVL, VLMAX)`` with
``VLMAX = LMUL x VLEN / SEW`` (a shift of ``VLEN / 16``); SETRM and SETTRAP
set their fields. CLRTRAP, FENCE, GETFLAGS and CLRFLAGS change nothing here;
commit acts on them. Each configuration command leaves as a UNIT_NONE uop
with ``pre_status`` ST_OK, stamped with the configuration after it, and
``pre_result`` the granted VL for SETVL (zero otherwise). Every later
command is stamped with the new configuration.

The configuration at decode is speculative: commands decoded after a command
that will trap must not keep its effects. The front end keeps a copy of the
committed configuration, loaded from ``ctl.vcfg`` on every
``ctl.vcfg_valid``, and on ``ctl.flush`` restores the speculative
configuration from it (including an update in the same cycle).

Fault-only-first hold
---------------------

A fault-only-first load (``fof``) changes VL when it trims, and the new VL
is known only when it completes. When such a load (legal, not FLUSHED)
enters the output stage, the front end sets ``fof_hold``; while it is set,
the command at the head of the command queue is not decoded when it depends
on VL: every command of a vector class, and SETVL (which sets VL and must
not be overtaken by the trimmed one). The configuration commands SETRM,
SETTRAP, CLRTRAP, FENCE, GETFLAGS and CLRFLAGS are decoded as usual. The hold
ends when commit broadcasts the load's VL (``ctl.fof_valid`` with
``ctl.fof_vl``, one cycle after the load's OK commit; a trapping load
flushes instead) or on ``ctl.flush``. On ``ctl.fof_valid`` both the
speculative and the committed configuration take ``VL = ctl.fof_vl`` (SEW,
LMUL and the rest unchanged; no SETVL can be decoded between the load and
its commit), so the next decoded command is stamped with the trimmed VL.
Cost: the commands behind the load wait from the cycle after the load is
decoded until the cycle after its VL broadcast, which is the load's
latency to commit plus two cycles (measured in the test plan's
fault-only-first rows); commands that do not depend on VL are not held.

Trapped state and flush
-----------------------

On ``ctl.flush`` the front end enters flushing: every command it decodes
afterwards leaves as UNIT_NONE with ``pre_status`` ST_FLUSHED and cause
NONE, configuration commands included (they change nothing), until it decodes
a legal CLRTRAP, which passes as a normal CLRTRAP and ends flushing. Commands
waiting in the command queue at the flush are younger than the trap and are
decoded this way; the queue is not emptied, since each of them owes a
response.

In the flush cycle ``uop_o.valid`` is low and no command is decoded. A uop
held in the output stage at the flush is rewritten to FLUSHED (this is the
only case in which the uop changes before issue takes it), except a legal
CLRTRAP: it is the first CLRTRAP after the trap, so it stays a CLRTRAP, takes
the restored committed configuration, and the front end does not enter
flushing. A CLRTRAP is offered to issue only while the completion queue is
empty (``ctl.cq_busy`` low), so issue never holds a CLRTRAP behind an older
command that may still trap: the first CLRTRAP after a trap is always in this
stage or in the command queue when the flush comes.

Watchdog
--------

``regs.cfg.wdog_limit`` (cycles, 0 = off) limits the time the oldest command
may go without progress. The oldest command is the completion-queue head
while ``ctl.cq_busy`` is high, else the oldest command waiting in the command
queue or the output stage. A cycle is a stall cycle when

- ``ctl.cq_busy`` is high, the unit is not trapped, and ``ctl.commit_valid``
  is low; or
- the completion queue is empty (or the unit trapped), a complete command
  frame waits in the front end, and issue does not take a uop.

Any other cycle (a commit, issue taking a uop, nothing in flight) clears the
count. While trapped the completion queue retires FLUSHED entries without
commit events; that is progress, so the commit condition is not applied then.
When the count of consecutive stall cycles reaches the limit (the limit-th
stall cycle), one report is sent on ``wdog_fault`` in the next cycle (source
FSRC_WATCHDOG, other fields zero: block code 0 is the formatter's residue
code, since the package defines no neutral block code; only the source is
meaningful for a watchdog report) and ``wdog_expired_o`` is set until reset.
The count then holds until the next cycle that is not a stall cycle, so one
stall gives one report. The expiry is also a machine check of the stalled
command. While the completion queue is busy the report itself
(``wdog_fault.valid``) goes to the commit unit, which forces its head
complete as MCHECK WATCHDOG (commit unit chapter). A front-end stall
(completion queue empty, ``fe_hit_o`` of ``ogv_cmd_wdog`` in the expiry
cycle) names the uop held in the output stage: it is rewritten as a
UNIT_NONE uop with ``pre_status`` ST_MCHECK and ``pre_cause`` WATCHDOG, so it
completes MCHECK without executing; not a CLRTRAP, and not while the front
end is flushing (the uop then completes FLUSHED). The register block's
``STATUS.WATCHDOG`` is the safety manager's watchdog syndrome bit, not
``wdog_expired_o``: it is held until software clears the source in
``SAF_SYND``.

Assertions
----------

``ogv_cmd_chk`` (bound into ``ogv_cmd``): TREADY equals "command queue not
full"; no push into a full queue, no pop from an empty one; a push only with
an accepted beat; the uop and its valid are held until issue takes it, except
at a flush (the payload also at a front-end watchdog machine check); no uop is offered in the flush cycle; a UNIT_NONE uop accesses no
register; a uop for a unit has ``pre_status`` ST_OK; a watchdog report lasts
one cycle. The common FIFO checker binds to the command queue.

``ogv_cmd_wdog_chk`` (bound into ``ogv_cmd_wdog``) keeps its own count of
consecutive stall cycles from the watchdog's ports (the stall rule above)
and checks: a cycle that is not a stall, or a limit of 0, clears the count;
in a stall the count steps by one or holds, never wraps and stays below the
limit; a report comes exactly in the cycle after the limit-th stall cycle of
a stall and at no other time (one report per stall); ``wdog_expired_o`` is
set with the first report and held until reset.

Verification
------------

``dv/tests/cmd/run.py`` builds the harness ``ogv_cmd_tb`` (flat ports) for
both configurations with assertions on and random initial state, and runs:

=================== ===========================================================
test                what
=================== ===========================================================
cmd_random          3,000 random frames near the legality boundary (about 5%
                    malformed; reductions, FDOT4, segmented and fault-only-
                    first accesses among them, no FP8 conversion), random
                    s_cmd gaps and uop back-pressure
cmd_legality        159 directed commands, one per legality rule next to a
                    legal neighbour; the intended verdict is typed in and the
                    model must agree with it
cmd_setvl           every SEW (8 included) and LMUL with AVL 0, 1, VLMAX-1,
                    VLMAX, VLMAX+1 and 65535, each followed by an FMA (illegal
                    at SEW 8) and a load whose stamp and beat counts are
                    checked; a SETVL with SEW 0 (8 bits) after each LMUL
cmd_flush           60 flushes with a uop held and commands queued, committed
                    configuration updates, CLRTRAP held at the flush
cmd_watchdog        off, front-end stall (exact cycle; the held uop becomes
                    MCHECK WATCHDOG), completion-queue stall,
                    progress just before the limit, one report per stall,
                    sticky status, no report while trapped
cmd_throughput      200 one-beat commands in 200 cycles, 200 two-beat loads in
                    399 cycles
cmd_fof             the decode hold behind a fault-only-first load: what it
                    holds and what passes, the release after commit's VL
                    broadcast, VL 0, a flush during the hold
=================== ===========================================================

Expected uops come from ``cmd_model.py``, a Python model of the programming
model's decode written for the test (not from the RTL). Every uop field the
front end fills is compared in program order.

Quiesce stop
------------

``stop_i`` (from a flop of the quiesce sequencer, clock gating chapter)
stops the command port at the next command boundary: while it is high the
frame assembler drives TREADY low whenever no beat of a frame has been
accepted (its beat count at the command word); beats of a frame already
started are accepted up to its TLAST as before (TREADY still follows the
queue's room). ``idle_o`` (registered) is high when the frame assembler is
at a boundary, the command queue is empty and the output register holds no
uop; the quiesce sequencer's drain condition uses it. The front end runs on
``clk`` and is never gated.
