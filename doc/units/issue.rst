Scoreboard and issue
====================

``ogv_issue`` (``rtl/issue/``) issues decoded instructions in order, at most
one per cycle, keeps the per-beat scoreboard and contains one FMA sequencer
(``ogv_fma_seq``) per FMA pipe. Files: ``ogv_issue_pkg.sv`` (queue record,
bank phase rule, pipe timing constants, operand helpers), ``ogv_issue_sb.sv``
(scoreboard), ``ogv_issue_dec.sv`` (two-entry issue register and per-beat
group decode), ``ogv_fma_seq.sv`` (sequencer), ``ogv_issue_pick.sv`` (pipe
choice), ``ogv_issue.sv`` (decision, queues); checkers ``ogv_issue_chk.sv``, ``ogv_issue_sb_chk.sv``
and ``rtl/fma/ogv_fma_pipe_chk.sv``, bound by ``ogv_issue_bind.sv``. File
lists: ``rtl/issue/issue.f`` (before ``rtl/fma/pipe.f``) and
``rtl/issue/issue_chk.f``.

FDOT4 (FMA function 16) is scheduled as an FP32 multiply-accumulate: it
reads VS1 (unless VSCALAR), VS2 and VD, writes VD, and touches
``ceil(VL x 32 / BEAT)`` beats of each group, so source beat ``j`` feeds
destination beat ``j``; chaining, forwarding, hazards, pipe choice and the
lane-compare passes are those of FP32. The queue record (``fma_uop_t``) and
the beat carry its FP8 formats ``f8a`` and ``f8b`` to the pipe; nothing in
the sequencer's launch decision reads them.

Scoreboard state
----------------

A slot is one beat of one register (``slot = reg x BPR + beat``, NSLOT =
32 x BPR). Every slot has ``NGEN = 4`` generations (``ogv_pkg::NGEN``,
``GEN_W = 2`` bits), numbered modulo 4: the generation numbers ``gen - 3``
to ``gen`` are live, so up to three writers of a beat may be issued and not
yet written while their readers are still pending. Per slot ``s``:

=================== ======================================================
``gen[s]``          current generation (the generation the latest issued
                    writer of ``s`` produces)
``written[s][p]``   generation ``p`` of ``s`` is in the VRF
``rdcnt[s][p]``     issued, not yet performed, counted reads of
                    generation ``p`` (width ``clog2(3 x cq_depth + 1)``:
                    an instruction reads a slot at most three times)
``wpend[s][p]``     the writer of generation ``p`` has not yet passed its
                    own WAW and WAR checks
=================== ======================================================

Writes of one slot happen in generation order (the WAW rule below), so the
unwritten generations of a slot are always its newest ones. Stage records,
forwarding buses, VRF write ports and write events carry only a
generation's parity (its low bit): a write event completes the slot's oldest
unwritten generation, whose parity the bound checker compares with the
event's. ``prev_wr[s][p]`` (``ogv_issue_sb``) is high when ``p`` is the
oldest unwritten generation of ``s``, that is, every generation older than
``p`` is written; the written flag of ``p - 1`` cannot tell this once its
number has been reused by a younger writer.

Reset and ``ctl.flush``: every generation written, every count zero, every
``gen`` 0 (a flush kills every uncommitted instruction, so no read or write
of the old state remains; the pipes and queues drop everything in the same
cycle).

Updates, all in one cycle and summed per slot (``ogv_issue_sb``):

- Issue of an instruction: for every slot it reads, ``rdcnt[s][gen[s]]``
  grows by the number of its counted reads of ``s`` (0 to 3); the
  instruction records ``p = gen[s]`` of every beat it reads in
  ``par_vs1/par_vs2/par_vd`` (two bits per beat). For every slot it writes
  it records the old ``p = gen[s]`` in ``par_vd``, sets
  ``gen[s] = p + 1``, clears ``written[s][p + 1]`` and sets
  ``wpend[s][p + 1]``; its write completes generation ``p + 1``.
- Read events subtract from ``rdcnt[s][p]``: three ports per FMA pipe (at
  the launch of a step), the misc and convert pipe's ``sb_misc`` events
  (in the grant cycle of its counted reads), the LSU's ``sb_ld`` and
  ``sb_st`` events and the divide unit's ``sb_div`` events (all with
  two-bit generations). Each event gives one hit bit per slot and
  generation; the hits of the four other clients are summed by a tree and
  those of each FMA pipe's three ports apart. A sequencer offers its step's
  counted reads (``dec_en_o``) before its launch checks settle, and its
  launch (``launch_o``) only selects whether they count: the issue
  increment and the launches select the terms of a small signed change
  that is added once to the count less the other clients' reads, so the
  launch checks and the issue decision meet the count in one add.
- Write events (``wr_evt[bank]`` from the writeback network) are
  registered at the issue unit's input (valid, slot and parity of each
  bank); the registered event, one cycle after the VRF write, sets the
  written flag of the slot's oldest unwritten generation. Nothing in the
  unit uses the event of the write cycle itself. The units' views and the
  sequencers read ``wr_now`` (the flags with the registered event of the
  cycle), so they see a generation written from the cycle after its VRF
  write (see Chaining with registered write events).
- ``wpend[s][p]`` clears when an FMA step writing ``s`` with generation
  ``p`` launches (``wl_gen``), when generation ``p`` is written, or, for a
  load or divide writer (``iss_ld_i``: both check WAW and WAR before the
  write, the load path on the beat entering its write register), as soon as generation ``p - 1`` is written and has no pending
  reader (the unit's checks then hold until ``p - 1`` is reused, and the
  reuse waits for this bit). The unit then writes on ``wr_ok`` (below),
  which stays set. The misc and convert pipe also checks before the write (on
  the beat entering its write register) but
  is not in ``iss_ld_i``: its pending bit clears only with its write, so
  ``p - 1`` is not reused before it; its tail merge read of ``p - 1`` (not
  counted) comes before its write check and must find that generation.

Counted reads are those whose unit reports a read event per beat: FMA
``vs1`` (not when the scalar replaces it), ``vs2`` and ``vd`` of the
accumulate forms, each over the source beats (``vd``: destination beats);
store data (``vd`` of a store, source beats), reported by the LSU through
``sb_st``; divide ``vs1`` (DIV and RDIV without the scalar) and ``vs2``,
over the source beats, reported by the divide unit through ``sb_div``;
misc ``vs1`` and ``vs2`` reads, reported by the misc and convert pipe through
``sb_misc`` (its tail merge reads of the old destination are not counted);
the index vector of an indexed load or store (``vs2``, source beats),
reported by the LSU through ``sb_ld`` or ``sb_st``. Load old-value merge
reads are not counted, because the LSU reports no event for them.

``sb_ld``, ``sb_st``, ``sb_div`` and ``sb_misc`` carry ``written``,
``rd_idle = (rdcnt == 0)`` and ``wr_ok = !wpend`` of every slot and
generation.

Hazard rules
------------

RAW
   A reader of generation ``p`` of slot ``s`` may read when
   ``written[s][p]``; an FMA step may also launch when the producing FMA
   beat will be on a forwarding bus in the step's operand cycle (see the FMA
   pipe chapter) and ``prev_wr[s][p]``: a bus record of ``p``'s parity is
   then ``p``'s writer (the writer of ``p - 2`` is done, and the writer of
   ``p + 2`` cannot launch before ``p`` is written, by its WAW check). An FMA
   step may also launch when the misc and convert pipe shows the beat
   pending in its write register in the launch cycle (``misc_pend_i``, the
   register's flops without a flush gate: the sequencer launches nothing in
   a flush cycle; with the whole two-bit generation, which must equal
   ``p``) and ``prev_wr[s][p]``; the beat is on that pipe's bus in the
   operand cycle (misc and convert pipe chapter, Forwarding). The misc
   pipe's write check of ``p + 2`` needs ``p + 1`` written and idle, not the
   readers of ``p`` done, so it may show generation ``p + 2`` while a
   reader of ``p`` waits: its pending beat and bus carry two-bit
   generations, and the operand stage compares them whole.
   A store-data read of ``(s, p)`` by the LSU is present when the beat is
   written or is on a forwarding bus (an FMA pipe's ``fwd_early`` or
   ``fwd_final``, the misc pipe's ``fwd``) in the reader's read cycle;
   either way the LSU reports the read on ``sb_st`` in that cycle
   (load-store unit chapter, Store-data forwarding).
WAW
   A writer of generation ``p + 1`` may write when ``written[s][p]``. An FMA
   step checks this at launch and also accepts an older FMA writer of
   ``(s, p)`` still in flight in any pipe whose write comes before this
   step's (all pipes have the same write distance, and the distance check
   covers the longer 16-bit one), when ``prev_wr[s][p]``: at most two
   writers of a slot, of different parity, are then in flight. Loads, the
   divide unit and the misc and convert pipe check it before the write (the
   load path and the misc pipe on the beat entering their write registers,
   a cycle or more ahead: the check cannot become false before the write) through
   ``sb_ld``, ``sb_div`` and ``sb_misc``
   (``written[s][p]`` and ``rd_idle[s][p]``, or ``wr_ok[s][p + 1]`` once the
   scoreboard has marked the writer checked); they write with the parity of
   ``p + 1``.
WAR
   A writer may write when ``rdcnt[s][p] == 0`` apart from its own reads of
   ``s`` in the same step (an accumulate reads the slot it writes). FMA
   steps check this at launch (their reads are counted as performed at
   launch: the VRF read happens in that cycle and a forwarded operand does
   not depend on the VRF); loads, the divide unit and the misc and convert
   pipe check ``rd_idle`` before the write, as for WAW.
Generation reuse
   A writer creates generation ``n = gen[s] + 1``, reusing the number of
   generation ``n - 4``. Issue stalls when a slot the instruction writes has
   ``rdcnt[s][n] != 0`` (readers of ``n - 4`` still pending), generation
   ``n - 4`` neither written nor written in this cycle (a later write would
   complete the new generation with old data), or ``wpend[s][n + 1]`` (the
   writer of ``n - 3`` has not checked ``n - 4`` yet: the reuse would change
   what it checks). A registered write event in the issue cycle counts
   (``wr_now`` of ``ogv_issue_sb``): that is the VRF write of the cycle
   before, whose data is in the VRF; a write in the issue cycle itself is
   not seen and the reuse waits one more cycle for it. With four generations a load of a register group can
   issue, and have its bursts on AXI, while the group's two previous
   writers (the previous strip's load and its MACC) and their readers are
   still in flight; this is what the FP32 axpy needs (see the load-store
   unit chapter, Throughput).

Chaining with registered write events
-------------------------------------

The write events are registered at the issue unit's input, so the
scoreboard learns of a VRF write one cycle after it. For a beat written
(bank grant, ``wr_evt`` valid) in cycle ``W``: the VRF holds the data from
``W + 1`` (a read in ``W + 1`` sees it); the registered event is applied in
``W + 1`` and the written flag register is set from ``W + 2``. The
scoreboard's ``wr_now`` is the written flags with the registered event of
its cycle (from flops only: the event register, the written flags and the
generation numbers), so it shows the generation written from ``W + 1``.
What each user sees, against a scoreboard that took the event in its own
cycle (flag register set from ``W + 1``):

- Readers (RAW on ``written``) and the write-time WAW checks: no cost. The
  views ``sb_ld``, ``sb_st``, ``sb_div`` and ``sb_misc`` and the FMA
  sequencers' ``written`` are ``wr_now``: a beat written in ``W`` is seen
  written from ``W + 1``, the first cycle its data can be read, as before.
  Load data to a dependent FMA step, store or misc, divide results,
  misc-to-misc chains and an FMA result read from the VRF after its bus
  window (distance 9 and later) keep their cycles; an FMA writer that
  launches right after the older writer's write still finds it written.
- FMA to FMA on the buses: unchanged; a dependent step launches at
  distance 6 (early bus; 16-bit: half result), 7 (final bus) or 8
  (delayed copy of the final bus), then from the VRF. The dependent-distance
  targets (6 cycles FP32, FP16 and BF16, 7 cycles FP64) keep their figures.
- ``prev_wr`` (every older generation written) is formed from the written
  flag registers, one cycle later than before: a bus copy of generation
  ``p`` is taken once the write of ``p - 1`` is in the flag registers, from
  ``W + 2``. In an accumulation chain (and in a product chain alternating
  between two registers) the write of ``p - 1`` comes two dependent
  distances before the step that takes ``p`` from a bus: FP32 writes at 8
  and the step launches at 12 (flag from 10), FP64 at 8 and 14 (flag from
  10), 16-bit at 10 and 12 (flag from 12, in time). A step that takes a bus
  copy right after the previous generation's write waits one cycle.
- Pending writers: ``wpend`` of a generation clears with its registered
  write event (one cycle after the write); the early clear of a load or
  divide writer waits for the flag register of the previous generation
  (``W + 2``). The generation reuse that waits for this bit is one cycle
  later.
- Generation reuse: an issue that waits for the write of generation
  ``n - 4`` issues in ``W + 1`` at the earliest (was ``W``), taking the
  registered event in that cycle (``wr_now``): the scoreboard sets the
  written flag of the old generation before the issue clears it, as
  before. A write in the issue cycle itself is not seen.
- Unchanged: the read events and counts (``rdcnt``, WAR), the FMA steps'
  ``wl_gen`` clears and the writeback network's ``hold`` (registered by
  the writeback network, used by the sequencers in its cycle). No
  sequencer check used the event of the write cycle: the FMA sequencers
  read ``wr_now``, ``prev_wr`` and ``rdcnt`` (registers and logic on them),
  the stage records and ``hold``, so their checks stay correct (no flag is
  ever set before the data is in the VRF).
- Flush: the event of the cycle before ``ctl.flush`` reaches the
  scoreboard in the flush cycle, in which the scoreboard resets; nothing is
  granted in the flush cycle, so no event of the old state follows it.

Issue
-----

The uop of the issue register (see Issue stages) issues when it is valid,
the VRF clear after reset is not
running (``vrf_init_busy_i``), there is no flush, no generation-reuse stall,
the completion queue can allocate (``alloc.ready``) and the target queue has
room (FMA: every pipe queue has room for it in the push cycle, so that a
full queue never forces a dependent instruction into the other pipe; issue
runs ahead of a dependent chain, whose queue fills first; load, store,
DIV and MISC: the skid entry of the unit push buffer is empty, a flop). In
that cycle issue writes the uop with its tag (``alloc.tag``)
and captured parities into the completion queue, updates the scoreboard
and moves the uop towards its queue: a load, store, DIV or MISC uop into
the unit push buffer, from which it enters the unit's queue one cycle
later at the earliest; with two pipes an FMA uop into the FMA push
register, from which the pipe choice pushes it one cycle later; with one
pipe an FMA uop into its queue (see Issue stages):

============ ===============================================================
unit         target
============ ===============================================================
UNIT_NONE    allocation only (configuration, illegal and flushed commands)
UNIT_FMA     the queue of the pipe that can start the first step first (see
             Pipe choice); CFG.uq_depth entries each, ``ogv_fifo`` cells
             holding only the fields the FMA path needs
UNIT_LOAD    ``ld_uop`` (the LSU's load queue)
UNIT_STORE   ``st_uop``
UNIT_DIV     ``div_uop`` (the divide unit's queue, divide and square root
             chapter)
UNIT_MISC    ``misc_uop`` (the misc and convert pipe's queue; its RAW, WAW
             and WAR checks are the pipe's own, through ``sb_misc``)
============ ===============================================================

A pipe's queued lane cycles grow at push by the instruction's step count
(16-bit non-widening: twice its beats; widening: twice its source beats; a
lane-compare diagnosed instruction: its passes, twice its steps, four times
its beats for FP16 and BF16) and drop by one per pass the pipe starts.
``ld_uop.valid``, ``st_uop.valid``, ``div_uop.valid`` and
``misc_uop.valid`` come from the head of the unit push buffer (valid flop,
one-hot unit select flops, the uop flops, gated only by the output copy of
the flush, ``flush_gate_i``) and stay high until the unit takes the uop;
``alloc.valid`` includes the room of the target queue or push buffer,
from flops only. The unit push buffer has two entries: the head, offered
to its unit, and a skid entry, which takes a uop issued while the head
waits and moves to the head when the head's uop is taken. Its room is the
skid entry's empty flop, so a unit's ready ends in the buffer's flops and
reaches neither the issue decision nor ``alloc.valid`` in its cycle (it
was a feed-through into ``alloc.valid`` before the skid entry). The
allocation ready likewise reaches only flops of the issue unit (the
scoreboard, the issue register, the push registers), never a third unit's
queue in its cycle (commit chapter, Timing budget). The buffer costs one
cycle between the decision and the unit's queue for every load, store, DIV
and MISC instruction, as the one-entry register before it did; one buffer
for the four units keeps their pushes in program order, and back-to-back
uops of these units still issue one per cycle while the units take them
(the skid entry stays empty); a unit that holds its ready low lets one
more uop issue into the skid entry before the decision stalls. The
scoreboard treats the divide unit as a
pipe of variable latency: its writes are checked at write time like the
loads', so younger independent FMA, load and store instructions keep issuing
while it runs, and its destination beats chain into dependents beat by beat
through ``written``. ``perf_stall_o`` is high in each cycle the issue
register holds a uop that does not issue, registered (one cycle late; the
count is the same).

Segmented accesses
------------------

A segmented load writes ``NF`` destination groups ``VD + f x LMUL`` and a
segmented store reads ``NF`` data groups. They are contiguous, so issue
treats them as one register span ``VD .. VD + NF x LMUL - 1`` (the uop's
``dst_beats`` of a load, ``src_beats`` of a store, are the span count set by
the front end: ``(NF - 1) x LMUL x BPR + ceil(VL x SEW / BEAT)``, zero at
``VL = 0``). Every
span beat is marked pending-write (load) or counted as a read (store) at
issue with its generation in ``par_vd``, exactly as the beats of one group,
so the per-beat rules hold on every field group: RAW chaining of a dependent
on each field beat's write, WAW (the load's write of a span beat waits for
the older generation to be written and idle), WAR (a younger writer of a
store's field beat waits for that beat's read event). The load-store unit
writes (or reads) every span beat once, the beats of a field beyond its VL
(filler beats) with no lane enabled, so no beat stays pending. The history
buffer reservation at allocation is ``dst_beats`` and so covers every field
group (commit chapter, History buffer). Nothing else in issue changes: the
span fits the ``MAX_GRP_BEATS`` generation vector (``NF x LMUL <= 8``
registers).

Pipe choice
-----------

With two pipes, issue estimates for each pipe ``p`` the cycle, counted from
the next one, in which the uop's first step could launch there:

- no earlier than ``1 + queued lane cycles of p``;
- no earlier than its operands can be forwarded, for every read of the first
  step (beat 0 of the counted sources ``vs1``, ``vs2`` and the accumulated
  ``vd``):

  - generation produced by a stage record in flight in any pipe: ``d - 2``
    cycles for a record on the early bus, ``d - 1`` otherwise, ``d`` being
    the record's write distance; for a 16-bit first pass and a 16-bit
    first-pass record of the same pipe ``d - 4`` (the half result, see the
    FMA pipe chapter). The uop reads the slot's latest generation, so the producer is the
    slot's latest writer; once launched it is the record of the slot with
    the largest write distance (an older writer of the same parity writes
    earlier), and that record is taken;
  - latest writer an FMA uop of pipe ``q`` whose step of the slot has not
    launched: issue keeps, per slot, whether its latest writer is such a
    queued FMA uop (set at issue, cleared when a step of that slot with the
    latest generation launches, ``wl_gen``) and its pipe. The producer's
    first step can launch at the earliest in ``t0``: the first cycle in
    which ``q`` may start a bank-0 step (1 or 2), or, when later, the
    queued lane cycles of ``q`` minus the uop's own cost plus one, rounded
    to that parity (the producer is assumed to have the consumer's format
    and cost and to be last in ``q``'s queue: issue runs ahead of a
    dependent chain, so its producers may be several deep in a queue).
    The estimate is ``t0 + 6`` in ``q`` (FP64: ``t0 + 8``) and ``t0 + 7`` in
    the other pipe (16-bit two-pass: ``t0 + 9``). Its parity is exact,
    which is what places the dependent step on the right phase;

- rounded up to a cycle in which the bank phase lets ``p`` start a step of
  bank 0 (the first step's destination beat 0 is in bank 0, a register
  being a whole number of bank rows).

The uop goes to the pipe with the earlier estimate, then to the one with
fewer queued lane cycles, then to pipe 0; a full queue is never chosen. The
estimate decides only the queue: the sequencer makes the exact checks. The
rule puts a dependent FP32 or 16-bit step in its producer's pipe (even
distance 6) and a dependent FP64 step in the other pipe (odd distance 7),
and spreads independent instructions over both pipes on opposite phases.

Issue stages
------------

Issue takes one instruction per cycle in three stages (two with one pipe):

Issue register (cycle ``t - 1`` or earlier)
   ``ogv_issue_dec`` is a two-entry skid register: a head entry, which the
   decision reads, and a skid entry behind it. Each entry holds a uop
   together with its per-slot group decode, formed from the uop's fields
   alone when it enters: the mask of slots it writes (``iss_wr``) and its
   counted reads of every slot (``iss_inc``, 0 to 3). A uop enters the head
   when the head is empty or issues in this cycle with the skid entry
   empty, else the skid entry; when the head issues, the skid entry moves
   to the head. ``uop_i.ready`` is an occupancy flop, high while the
   register holds fewer than two uops (the skid entry is empty); it never
   depends on this cycle's issue decision, allocation, write grants or
   write events, and the only input term is the CLRTRAP test below. With
   one uop held and the head issuing every cycle, one uop enters every
   cycle; when the head stalls, the skid entry takes the uop that the front
   end had in flight, and ready falls in the next cycle. The front end's uop
   reaches nothing but this register (and the CLRTRAP test).
Decision (cycle ``t``)
   From registers only (the issue register's head, the scoreboard, the
   registered write events, the queue counts, the push registers) and the
   allocation and unit ready inputs: the generation-reuse check (the
   registered write mask, one AND per slot with the scoreboard's per-slot
   reuse term, an OR tree), the unit and allocation checks, the allocation
   with the captured parities (a multiplexer per beat from the registered
   generations), the scoreboard update (registered at the end of ``t``),
   the load of the unit push register (a load, store, DIV or MISC uop,
   offered to ``ld_uop``, ``st_uop``, ``div_uop`` or ``misc_uop`` from
   ``t + 1`` on) and, with one pipe, the FMA queue push. The scoreboard's
   next-state logic takes the issue as the last select: the count and
   generation increments come from the registered decode while the checks
   settle. The issue decision drives no output of the unit: the
   allocation handshake's ``alloc.valid`` is formed without
   ``alloc.ready``, and the stall and lane-compare pulses are registered.
FMA push (cycle ``t + 1``, two pipes)
   An issued FMA uop goes into a one-entry push register (the reduced queue
   record and its lane-cycle cost), together with the mask of slots written
   by the instruction issued in ``t`` (any unit). In ``t + 1`` the pipe
   choice runs on that register and pushes the uop into the chosen pipe
   queue; the queued-lane-cycle counter of that pipe grows, and the
   latest-writer record of the slots in the mask (queued FMA uop and its
   pipe) is set. With one pipe the target is known at the decision, so the
   uop is pushed there and the push register is not used.

   The pipe choice starts from registers. Its one arithmetic chain, the
   queued producer's lane cycles ``max(0, queued lane cycles + 1 - cost)``
   of each pipe, is prepared in the decision cycle for the push cycle
   (``tq_q``, loaded with the push register) from the four next-state
   values of the pipe's counter (push of the uop then in the push register
   or not, a step launched or not), selected by that cycle's push and step.
   In the push cycle (``ogv_issue_pick``) the estimate is split in two.
   The register part, the maximum of 1 + queued lane cycles and the
   offsets of reads whose producer is queued, is formed from registers
   and rounded to the pipe's parity. The stage records arrive last: each
   record's offset (at most 15) is formed as a thermometer code (bit
   ``j``: offset greater than ``j``) from its distance and flags alone,
   in parallel with the slot compares, so the maximum over the matching
   records and reads is an OR, the parity rounding moves every other bit
   by one place, and the compare of the two pipes' estimates is an AND-OR
   tree (an estimate whose register part is beyond the code's range is
   that part alone). Rounding up to a parity is monotone, so rounding the
   two parts apart and taking their maximum gives the estimate of the
   rule above. Both queues' counters form their sums with and without the
   push ahead of the push select.

The hazard terms that depend on the scoreboard are formed in the decision
cycle from the registered scoreboard, which already holds the update of the
instruction decided in ``t - 1``: the issue register precomputes only terms
of the uop itself, so no bypass of the previous instruction's scoreboard
effect is needed, and a dependent instruction decided right behind its
producer sees the producer's generation, counts and pending bits. The
latest-writer record and the queued lane cycles that the pipe choice of the
instruction in ``t + 2`` reads include the push of ``t + 1``: both are one
cycle behind the decision, in step with each other.

Room: an FMA uop is decided only when every pipe queue can take it in its
push cycle. With the push register empty (always so with one pipe), a queue
has room when it is not full; with it holding an FMA uop (whose pipe is
chosen only in that cycle), every queue must have two free entries. With two
pipes a uop pushed in ``t + 1`` can start its first FMA step in ``t + 2``,
and the sequencer's checks see its reads counted from ``t + 1``; with one
pipe a uop pushed in ``t`` can start in ``t + 1``.

Flush: ``ctl.flush`` empties the FMA push register and both entries of the
unit push buffer with the queues, resets the sequencers and the
scoreboard, and blocks issue and the issue register's load in its cycle.
The unit takes the flush twice, from two flops of the commit unit with the
same input (commit chapter, Flush copies): ``ctl.flush`` clears the state
(its fan-out is every cleared flop of the unit), ``flush_gate_i`` gates
the outputs in the flush cycle (``alloc.valid``, the four unit queue
valids, ``lc_take_o``, the FMA step and its VRF read requests), so that no
output of the unit depends on the clearing net and its buffer tree
(Timing budget); ``ogv_issue_chk`` asserts that the two are equal in
every cycle. A uop in the unit push buffer at the
flush was allocated at the latest in the cycle before the flush, which is
the commit unit's TS_IDLE cycle, so commit has marked it flushed and it
needs no report; the push buffer's outputs are low in the flush cycle.
Every uop held in the issue register at the flush (head and skid entry)
was taken before it, so it is younger than the trap; it must still
allocate (every command owes a response), so it is rewritten, as the front
end rewrites the uop of its output stage, to a UNIT_NONE uop with
``pre_status`` ST_FLUSHED and no reads or writes (its decode masks
cleared), and completes FLUSHED.

CLRTRAP: the front end offers a legal CLRTRAP only while the completion
queue is empty (command front end chapter), so that no older command can
still trap. An older uop held in the issue register is not yet in the
completion queue, so a legal CLRTRAP (class CFG, function CLRTRAP,
``pre_status`` ST_OK) enters the issue register only when both entries
are empty (``uop_i.ready`` is low for it while the head holds a uop: a
compare of the uop's class, function and status ANDed with the head's
valid flop, the only path from the front end's uop to its ready, listed
in the Timing budget). A legal CLRTRAP therefore always enters the head,
never the skid entry. The front end has then seen every older command
allocated; a flush can therefore never find a legal CLRTRAP in the issue
register (the checker asserts both). A legal CLRTRAP refused this way is
withdrawn by the front end once the older uop has allocated and offered
again when the queue has drained. An illegal or FLUSHED CLRTRAP is an
ordinary uop (it may be held at a flush and is rewritten to FLUSHED).

Watchdog: the issue register is not visible to the front end's watchdog. A
uop waits there with the completion queue empty only while the VRF clear
after reset runs (every other stall needs an older instruction in the
queue), and the watchdog then counts the front end's waiting command as
stalled, as it would count a uop refused by issue.

FMA sequencer
-------------

One ``ogv_fma_seq`` per pipe steps the head instruction of its queue.
A step is one lane pass of one destination beat:

- FP64 and FP32: step ``j`` is beat ``j`` (sources and destination beat
  ``j``), one per cycle.
- FP16 and BF16 (non-widening): every beat is two lane passes. The first
  pass reads the operands; the second pass starts exactly two cycles later
  from the pipe's hold (see the FMA pipe chapter for operands that arrive
  as half results) and writes the beat (the sequencer forces it and
  starts nothing else in that cycle). Beats ``j`` and ``j + 1`` interleave:
  first passes in cycles ``t`` and ``t + 1``, second passes in ``t + 2`` and
  ``t + 3``, so the lane is busy every cycle.
- An instruction marked for the lane-compare diagnostic (``lc``: every FMA
  instruction but FP64 with one lane): every step runs several lane passes
  in the same way, each starting two cycles after the one before and the
  last one writing the beat: two for FP32, widening and FP64 (the pair
  computes the even lane's elements, then the odd lane's), four for FP16
  and BF16 (the even lane's elements 0 and 1, the odd lane's 0 and 1, the
  even lane's 2 and 3, the odd lane's 2 and 3; FMA pipe chapter). The
  sequencer forces every later pass (starting nothing else in its cycle),
  so the two interleaved beats ``j`` and ``j + 1`` of a four-pass
  instruction run their passes in ``t, t + 2, t + 4, t + 6`` and ``t + 1,
  t + 3, t + 5, t + 7``. The write distance and order checks use the write
  latency of the pass count (``FMA_WLAT + 2 (npass - 1)``: 10 or 14), and
  its first pass never takes a half result. Issue sets ``lc`` on the FMA
  instruction it issues while the safety manager's ``lc_armed`` is high
  and the instruction is diagnosable, and counts its lane cycles once per
  pass (twice per step, four times per beat for FP16 and BF16). The take is
  reported from flops: ``lc_take_o`` (with ``lc_diag_o``) pulses in the
  cycle after the decision of the first FMA instruction issued while
  armed. ``lc_armed`` is still high in that cycle, so the decision marks no
  uop in it (``lc_take_q``); from the next cycle the safety manager is no
  longer armed. A take whose pulse falls in a ``ctl.flush`` cycle is
  withdrawn (the pulse is low: its uop is killed in the FMA push register
  or its queue), the diagnostic stays armed, and the next FMA instruction
  after the flush takes it.
- Widening FP16/BF16 to FP32: steps go by source beat ``i``; the first
  step writes the destination beat in the source's bank (``2i`` for even
  ``i``, ``2i + 1`` for odd ``i``) and reads the source beat, the second
  writes the other destination beat from the pipe's held copy of the
  source. A destination beat past ``dst_beats`` is a step with no write.
- VL = 0: one step with no read and no write that only completes the
  instruction.

A step launches when:

1. there is a head instruction, no flush and no forced second pass (the
   step's state takes the launch with ``ctl.flush``; the step offered to
   the pipe and its VRF reads take the same checks with ``flush_gate_i``);
2. the bank phase allows it (``ogv_issue_pkg::phase_ok``, the one place the
   rule is written): with two pipes, pipe ``p`` starts a step of bank ``k``
   only when ``(phase + p) % 2 == k``, ``phase`` being a free-running bit in
   ``ogv_issue``; the step's bank is its destination beat's, which is also
   the bank of every slot it reads from the VRF;
3. the pipe's writes stay in order: no step in flight in this pipe writes
   later than this one would (only after a 16-bit or a diagnosed
   instruction);
4. every operand it reads (``vs1``, ``vs2``, ``vd`` when accumulated or for
   the tail merge of a partial beat) is written or will be on a forwarding
   bus in its operand cycle (a 16-bit first pass not diagnosed: also the
   half result of a 16-bit first pass of its own pipe at that pipe's C7 or
   C8, write distance 4 or 3 at launch);
5. its write obeys WAW and WAR as above;
6. the writeback network does not hold the bank of its destination beat
   (``wr_evt[bank].hold``; a first pass of a multi-pass beat counts, since
   its last pass writes; a forced later pass still runs). This is the issue side of
   the bounded wait of the arbitrated VRF writers (writeback chapter).

At launch the sequencer reports its counted reads (``vs1``, ``vs2``,
accumulated ``vd``) to the scoreboard and pops the instruction with its last
step. The in-flight view it checks comes from every pipe through
``ogv_fma_beat_if``: for each stage record C1..C8 whether it writes, its slot
and generation, the cycles until its write, whether its result also
appears on the early bus, and whether it is a 16-bit first pass (half
result on its pipe's half buses). Every entry of that view is a flop of
the pipe (C1: the pipe's view register, loaded at the launch; C2..C8: the
view shift register beside the stage records; FMA pipe chapter).

The launch also drives the step's VRF reads: ``fma_rd[3p+k].req`` is pipe
``p``'s launch with its read enable ``k`` (``fma_beat[p].valid &&
fma_beat[p].rd_en[k]``; 0 vs1, 1 vs2, 2 old vd), ``fma_rd[3p+k].slot``
the read slot and ``fma_rd[3p+k].tag`` the launched instruction's
completion-queue tag (``fma_beat[p].tag``, from the queue head's flops; the
register file reports an uncorrectable read once per tag), on the request
side of the read ports (modport ``client_req`` of ``ogv_vrf_rd_if``; the
FMA pipe takes the read data on the data side of the same ports in its
operand cycle). The VRF grants an FMA port in its request cycle
(``ogv_issue_chk`` asserts it); the grant goes into no logic. No FMA
request is held, so none is held across a flush: ``fma_rd[3p+k].orphan``
is 0. The read request has no flush gate of its own: the sequencer offers
no step in a flush cycle (``flush_gate_i``), so no read starts in one.
That gate stays, although a read of a flushed launch would change no
state that the flush leaves (the pipe's C1 valid is cleared by the flush,
so the data would be dropped): every FMA read also reports the ECC status
of the words it reads to the safety manager (register file chapter, ECC),
and a read of a step that never runs would report a fault of a word that
no instruction uses, or report a word's fault a second time.

Reductions
----------

A reduction (FMA functions REDUSUM to REDMIN) is an FMA uop like any
other: issue allocates its tag, pushes it into the queue of the pipe that
can start first and records its reads and its write per beat. The front
end decodes it with ``rd_vs1``, ``rd_vs2`` and ``wr_vd`` set and ``rd_vd``
clear, ``src_beats`` the source beats touched (16-bit beats when widening)
and ``dst_beats`` 1 (0 at VL = 0). The scoreboard counts a pending read of
every source beat of vs2 below ``src_beats``, of beat 0 of vs1 only (the
seed; ``ogv_issue_dec``), and a pending write of beat 0 of vd; so write
after read, write after write and chaining hold on the source beats as for
any reader, and a younger writer of a source beat waits until the
reduction's read step of that beat has launched. The history buffer
reserves and saves the one destination beat (commit chapter, History
buffer).

``ogv_fma_seq`` runs the reduction's step program (``ogv_fma_red_seq``; FMA
pipe chapter, Reductions): while a reduction is at the head, the offered
step's reads, slots, generations, write, passes and fields come from that
program's registers instead of the beat geometry, and go through the same
launch checks (bank phase of the step's reads and write: a step with
neither may start in either phase), plus the presence of its partial
operands. The counted reads reported to the scoreboard are the step's own:
a read step reports the beats it reads, the seed's step the seed. The
launch of the program's first step waits one cycle after the uop reaches
the head (its fields are registered).

Pipe load: a reduction's queue cost (lane cycles) is the passes of its last
step (``dst_beats`` = 1 times the passes per step), and only the last
step's passes count down the pipe's queued lane cycles (``nocnt`` on the
launch interface marks the other steps); the pipe choice thus sees a
reduction as a short instruction (its estimate, not its run time).

A flush clears the program with the sequencer's state in the flush cycle;
the pipe clears its stages. A reduction in flight is dropped, its write not
made (a write already made is restored by the history buffer).

Timing
------

- Issue: one instruction per cycle when nothing stalls; the FP32 kernel
  with eight accumulators keeps both pipes launching a beat every cycle.
- Dependent FMA distance (launch to dependent launch): FP32, FP16 and BF16
  6 cycles (early bus, 16-bit: half result), FP64 7 cycles (final bus); a
  later launch uses the delayed copy of the final bus (distance 8) or the
  VRF.
- The paths of concern are the sequencer's ready checks (NFMA x 8 stage
  comparators per operand), the decision (per-slot reuse check against the
  registered write mask and the registered write events into the
  scoreboard update and the push registers), the scoreboard's read counts
  (the sequencers' launches into the count update), and the pipe choice
  (3 x NFMA x 8 stage comparators and an OR of thermometer codes, an
  AND-OR compare) from the push register into the queue push (push stage);
  all are compare-and-reduce trees starting from registers. The group
  decode runs from the front end's uop into the issue register only. The
  uop's ready is the issue register's occupancy flop (with the CLRTRAP
  term): it depends on neither the decision nor the pipe choice, and the
  front end's dequeue and command-queue count start from it.
- Between units (architecture chapter, Timing between units): the bank
  grant of the writeback network ends in this unit's write-event flops;
  the allocation ready (the commit unit's fit check) ends in this unit's
  flops; the load, store, divide and misc queues are pushed from the unit
  push register. The feed-throughs that remain are listed in the Timing
  budget below.

Synthesis of the unit alone (main configuration, ASAP7 slow corner):
``bash syn/run_synth.sh edge ogv_issue_syn``, through the flat-port
wrapper ``syn/wrap/ogv_issue_syn.sv`` (interfaces instantiated inside,
wires only; the unused fields of the ``ctl`` broadcast tied to zero). The
SDC gives every port 20% of the period, so a path from an input to an
output has 1.5 ns and a path from an input to a register or from a
register to an output 2.0 ns. Figures (post-synthesis, no wires):

====================================== ========= ============ ================
revision                               cells     setup WS     setup TNS
====================================== ========= ============ ================
decision and FMA push in one cycle     75,645    -2,144.5 ps  -6,039,561 ps
(unit file split from the whole
design by ``syn/split_units.tcl``)
FMA push register, decision from       80,021    -2,185.4 ps  -6,450,452.5 ps
``uop_i`` (RTL of commit b015cd9,
wrapper of commit 4c26ce6)
issue register, decision and pipe      93,275    -175.6 ps    -279,188.0 ps
choice from registers (RTL of commit
a90c0c7)
pipe choice on thermometer codes,      79,767    +159.6 ps    0 ps
read counts with the launches and
the issue last (RTL of commit
5612914)
====================================== ========= ============ ================

In the one-cycle revision the worst paths ran from the uop's fields (input
at 500 ps) through the issue decision and the pipe choice to the queue
push: the queued-lane-cycle counters ``load_q`` (4,625.5 ps arrival
against 2,481 ps required) and the pipe queues' entry registers. With the
push register alone the worst paths ran from the stage records' write
distances (``fma_flt_dist_i``, input at 500 ps) through the pipe choice's
record maxima (a chain of 16 compare-and-select steps per read) and the
start estimates to ``load_q`` (4,677.0 ps arrival against 2,491.6 ps
required) and the pipe queues' entry registers (-2,180.4 ps): the push
register had moved the decision off that path but left the pipe choice
itself longer than a cycle. Its hold WS was +46.3 ps. With the issue
stages of this chapter the worst path runs from the stage records' slots
(input at 500 ps) through the pipe choice to the enables of the pipe-0
queue entries (2,656.2 ps arrival against 2,480.6 ps required); hold WS
+46.3 ps.

With the pipe choice on thermometer codes and the read counts taking the
launches and the issue last (RTL of commit 5612914; 79,767 cells, 9,569
um2) the unit meets 400 MHz alone: setup WS +159.6 ps, TNS 0, hold WS
+46.3 ps. The worst path runs from a write event's slot (input at 500 ps)
through the generation-reuse check and the issue decision, then a chain of
buffers of the issue signal's fan-out, to ``perf_stall_o`` (1,840.4 ps
arrival against 2,000 ps required); next ``lc_take_o`` (+196.6 ps) and
``uop_i.ready`` (+279.7 ps), then the read counts ``rdcnt`` (+346.3 ps,
the worst register endpoints). Read with OpenSTA ``report_checks -to`` on
that netlist: the pipe-0 and pipe-1 queue entries +583.8 ps (-175.6 ps on
the RTL of commit a90c0c7), the queued-lane-cycle counters and ``tq_q``
+591.9 ps, the sequencers' step and pass registers +837.8 ps, the FMA
launch outputs (``rd_en``) +397.6 ps. The figures are post-synthesis, with
no placement or wires, and the ports' 20% budgets stand for the
neighbouring units; inside the whole design the stage records, write
events and the issue's consumers are registers of other units.

Timing budget
~~~~~~~~~~~~~

Outputs of ``ogv_issue`` (names of the flat-port netlist boundary; latest
arrival after the clock edge, post-synthesis, slow corner). The arrivals
are not measured (n. m.) for the RTL of this chapter: its synthesis had
not finished (see below), so the column gives the source of each output
only, from the RTL.

============================ ================================================ ========
output                       driven from                                      arrival
============================ ================================================ ========
``uop_i.ready``              the occupancy flop, ANDed with the CLRTRAP test  n. m.
                             of ``uop_i.uop`` (feed-through below)
``alloc.valid``              the decision's checks from registers (the push   n. m.
                             buffer's room is its skid flop), the VRF clear
                             flag and ``flush_gate_i`` (feed-throughs
                             below); neither ``alloc.ready`` nor a unit's
                             ready
``alloc.uop``                the issue register's head (flops), the captured  n. m.
                             parities (multiplexers of the registered
                             generations) and ``alloc.tag`` (wires)
``ld_uop.valid``,            the unit push buffer's head valid and            n. m.
``st_uop.valid``,            unit-select flops, gated by ``flush_gate_i``
``div_uop.valid``,
``misc_uop.valid``
``ld_uop.uop``,              a flop (the unit push buffer's head)             n. m.
``st_uop.uop``,
``div_uop.uop``,
``misc_uop.uop``
``fma_beat[*].valid``,       the sequencer's launch: its checks of the        n. m.
``fma_beat[*].pass_a``,      registered scoreboard and of the stage-record,
``fma_beat[*].rd_en``,       misc-pending and hold inputs, gated by
``fma_rd[*].req``            ``flush_gate_i`` (feed-throughs below);
                             ``fma_rd[*].req`` is the launch ANDed with the
                             read enable
``fma_rd[*].slot``           the sequencer's step state and the pipe queue's  n. m.
                             head (flops, the read slot's multiplexers and
                             add), the same signal as ``fma_beat[*].rd_slot``
other ``fma_beat[*]``        the sequencer's step state and the pipe queue's  n. m.
fields                       head (flops, step multiplexers)
``sb_ld.*``, ``sb_st.*``,    the scoreboard's flops: ``written`` is            n. m.
``sb_div.*``,                ``wr_now`` (flags and the registered write
``sb_misc.*``                event), ``wr_ok`` a flop, ``rd_idle`` a zero
                             compare of the registered counts
``perf_stall_o``             a flop                                           n. m.
``lc_take_o``                a flop, gated by ``flush_gate_i``                n. m.
``lc_diag_o``                a flop                                           n. m.
============================ ================================================ ========

Feed-throughs (budget: combinational delay from input to output; the
write events' valid, slot and parity, the read events of ``sb_*``,
``alloc.ready``, the units' ready inputs and ``ctl.flush`` reach no
output):

.. feed-throughs: ogv_issue

===================== ==================== ====== ===================================
input                 output               budget reason
===================== ==================== ====== ===================================
uop_i.uop             uop_i.ready          250    a legal CLRTRAP enters only an empty
                                                  issue register (compare of class,
                                                  function and status, ANDed with
                                                  the head's valid flop); the
                                                  front end's uop is its output
                                                  register
vrf_init_busy_i       alloc.valid          250    no issue while the VRF clear runs
                                                  (a flop of the writeback network)
flush_gate_i          alloc.valid          250    no issue in the flush cycle
                                                  (flush_gate_i is a commit flop
                                                  whose only loads are this
                                                  unit's output gates)
flush_gate_i          ld_uop.valid         150    no unit queue push in the flush
                                                  cycle
flush_gate_i          st_uop.valid         150    as for ld_uop.valid
flush_gate_i          div_uop.valid        150    as for ld_uop.valid
flush_gate_i          misc_uop.valid       150    as for ld_uop.valid
flush_gate_i          lc_take_o            150    a take in the flush cycle is
                                                  withdrawn (its uop is killed)
flush_gate_i          fma_beat[*].valid    400    no FMA step starts in the flush
                                                  cycle (a due second pass neither)
flush_gate_i          fma_beat[*].pass_a   400    as for fma_beat[*].valid
flush_gate_i          fma_beat[*].rd_en    400    as for fma_beat[*].valid
flush_gate_i          fma_rd[*].req        400    as for fma_beat[*].valid: no VRF
                                                  read starts in the flush cycle (a
                                                  read reports its words' ECC status)
alloc.tag             alloc.uop            150    the allocated uop carries the tag
                                                  commit offers (tail flop); wires
fma_beat[*].flt_*     fma_beat[*].valid    1300   the step's RAW, WAW and write-order
                                                  checks against the stage records of
                                                  every pipe (flops of the FMA pipes)
                                                  decide the launch in the cycle the
                                                  VRF read starts; the FMA pipe's
                                                  operand stage takes the launch
                                                  into its own flops and the VRF
                                                  read address
fma_beat[*].flt_*     fma_beat[*].pass_a   1300   as for fma_beat[*].valid
fma_beat[*].flt_*     fma_beat[*].rd_en    1300   as for fma_beat[*].valid
fma_beat[*].flt_*     fma_rd[*].req        1300   the launch drives the step's VRF
                                                  reads: the request ends in the
                                                  VRF's read register (the VRF's
                                                  request-to-grant wire goes into
                                                  no logic); the stage records are
                                                  flops of the FMA pipes (C1: the
                                                  pipe's view register)
misc_pend_i           fma_beat[*].valid    1300   the misc pipe's pending result beat
                                                  (a flop of its write register) is
                                                  a RAW source of the launch
misc_pend_slot_i      fma_beat[*].valid    1300   as misc_pend_i
misc_pend_par_i       fma_beat[*].valid    1300   as misc_pend_i
misc_pend_i           fma_beat[*].pass_a   1300   as misc_pend_i
misc_pend_slot_i      fma_beat[*].pass_a   1300   as misc_pend_i
misc_pend_par_i       fma_beat[*].pass_a   1300   as misc_pend_i
misc_pend_i           fma_beat[*].rd_en    1300   as misc_pend_i
misc_pend_slot_i      fma_beat[*].rd_en    1300   as misc_pend_i
misc_pend_par_i       fma_beat[*].rd_en    1300   as misc_pend_i
misc_pend_i           fma_rd[*].req        1300   as misc_pend_i
misc_pend_slot_i      fma_rd[*].req        1300   as misc_pend_i
misc_pend_par_i       fma_rd[*].req        1300   as misc_pend_i
wr_evt[*].hold        fma_beat[*].valid    1300   the writeback network's registered
                                                  bank hold stops a writing launch
                                                  (bounded wait of the arbitrated
                                                  writers)
wr_evt[*].hold        fma_beat[*].pass_a   1300   as for fma_beat[*].valid
wr_evt[*].hold        fma_beat[*].rd_en    1300   as for fma_beat[*].valid
wr_evt[*].hold        fma_rd[*].req        1300   as for fma_beat[*].valid
===================== ==================== ====== ===================================

Whole-design paths through these: the front end's output register,
the CLRTRAP test, ``uop_i.ready``, the front end's dequeue flops (one
feed-through); the commit unit's output flush copy, ``alloc.valid``, the
commit unit's flops (one); a unit's ready ends in the unit push buffer's
flops; commit's tail flop, ``alloc.uop``, the LSU, divide
or misc queue (through the unit push register: none in one cycle; into
commit's own per-index state: one); the FMA pipes' stage records, the
launch, the FMA pipe's C0 flops (one); the FMA pipes' stage records
(C1: the view register), the launch, ``fma_rd[*].req``, the VRF's read
register (one: the FMA pipe is not on the path, and the VRF's only FMA
feed-through, request to grant, goes into no logic). The bank grant of the writeback network and the allocation ready
end in flops of this unit.

``make synth`` on the RTL of commit bb73575 (the unit as elaborated in
``ogv_top``, synthesized alone with the SDC's port budgets): setup WS
+351.1 ps, hold WS +46.3 ps, so the unit keeps the 250 ps margin. The
feed-through check on that netlist lists 229 paths, all in the table above;
22 exceed their budgets (README, known issues): the ``ctl.flush`` paths
into the FMA launch outputs and ``fma_rd[*].req`` up to 776.0 ps against
400, the units' ready inputs into ``alloc.valid`` up to 599.9 ps against
350. In the whole design the launch path (an FMA pipe's stage record, the
launch checks, ``fma_rd[*].req``, the VRF read register) is the worst at
-430.1 ps (FMA pipe chapter, Timing).

Synthesis of the two-entry issue register, the registered write events
and the unit push register (RTL of commit fba7fea; ``TMPDIR=/tmp
NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge ogv_issue_syn``, the
wrapper unchanged: no port of ``ogv_issue`` changed) was started and had
not finished when this chapter was written (technology mapping still
running after 1 h 40 min on the loaded machine). The setup slack of this
revision, and so the margin of 250 ps that the unit must keep alone, is
not measured; the figure of the table above (+159.6 ps) is that of the
RTL of commit 5612914 and is below the margin. The worst paths of that
run (a write event's slot, an input at 500 ps, through the reuse check
and the decision to ``perf_stall_o``, ``lc_take_o`` and ``uop_i.ready``)
no longer exist in this revision: the write events, the stall and
lane-compare pulses and the ready start or end at flops.

The RTL of commit 0d93e5c (FMA read requests driven by this unit, through
the wrapper's ``fma_rd_req_o`` and ``fma_rd_rslot_o``) was not measured:
``TMPDIR=/tmp NUM_CORES=2 nice -n 10 bash syn/run_synth.sh edge
ogv_issue_syn`` was stopped unfinished after 1 h 20 min, still in ABC's
technology mapping on the loaded machine (load average 22 to 26); the
unit's setup slack on this RTL and the 250 ps margin are not shown, and
``syn/feedthrough.sh`` was not run on it.

Measured with ``python dv/tests/issue/run.py`` (both configurations, unit
bench ``ogv_issue_tb``; the same figures on the RTL of commit fba7fea,
with the two-entry issue register, the registered write events and the
unit push register, as before them, and on the RTL of commit 0d93e5c,
with the FMA read requests driven here and the pipes' registered C1 view:
``python dv/tests/issue/run.py --jobs 2``; all nine tests passed in both
configurations):

============================================ ============= ===============
measure                                      CONFIG 0      CONFIG 1
============================================ ============= ===============
dependent launch distance, accumulation      6 / 7 / 6 / 6 6 / 7 / 6 / 6
chain, FP32 / FP64 / FP16 / BF16
(``test_issue_latency``, 2-beat groups)
dependent launch distance, product chain     6 / 7 / 6 / 6 6 / 7 / 6 / 6
alternating between two registers
FP32 kernel, 8 accumulators, 1,000 MACCs     15.98 FMAs    2.00 FMAs per
(``test_issue_kernel``, first to last beat   per cycle     cycle (the peak
launch)                                                    of one lane)
============================================ ============= ===============

Through the whole unit, ``python dv/tests/top/run.py --config 0 --tests
test_perf_fma_kernel,test_perf_fma_latency,test_perf_axpy`` measured, on
the RTL of commit 5612914 as on that of commit 8c37353 before it, 15.73
FP32 FMAs per cycle for the kernel (1,000 instructions, first command beat
to last response), 6.00 (FP32, FP16, BF16) and 7.00 (FP64) cycles per link
of a dependent accumulation chain, and 88.7% busy R beats for the FP32
axpy (1,024 R beats in 1,154 cycles); the same figures on the RTL of
commit 0d93e5c, with the FMA read requests driven by this unit (FMA pipe
chapter, Unit test results). The pipe choice of commit 5612914
(``ogv_issue_pick``) is the same function of its inputs as the estimate
and compare it replaces: a Yosys miter (``miter -equiv``) of the module and
a copy of the earlier logic behind the same ports, kept outside the
project, was proved by ``sat -prove`` for every input value (no
counterexample).

In the synthesis of the whole safety-monitor configuration (``bash
syn/run_synth.sh safety``, RTL of commit 8c37353, before the read-count
change of commit 5612914) the worst path (setup WS +193.0 ps) ends in the
scoreboard's read counts (``u_issue.u_sb.rdcnt``), the path that change
shortens; that configuration has not been synthesized again since.

With the two-entry issue register, the registered write events and the
unit push register (RTL of commit 3691186, whose logic is that of commit
fba7fea), ``python dv/tests/top/run.py --config 0 --tests
test_perf_fma_kernel,test_perf_fma_latency,test_perf_axpy,...`` (31
tests, ``--jobs 1``) measured the same figures: 15.73 FP32 FMAs per cycle
for the kernel (target 15), 6.00 cycles per link for FP32, FP16 and BF16
and 7.00 for FP64 (targets 6 and 7), and 88.7% busy R beats for the FP32
axpy (1,024 R beats in 1,154 cycles; target 85%). In that run
``test_store_fwd`` and ``test_perf_misc_latency`` failed: on that RTL the
units' scoreboard views showed a generation written only from the second
cycle after its write (misc-to-misc chains 5 and 8 cycles per link against
the misc chapter's 4 and 7, a store-data read taken from the VRF a cycle
late). Commit 84ad552 gives the units and the sequencers ``wr_now``
(Chaining with registered write events), which restores the earlier
cycles; on it the issue unit bench passed ``test_issue_smoke``,
``test_issue_latency`` (the same distances), ``test_issue_fwd``,
``test_issue_mix`` and ``test_issue_flush`` in CONFIG 0; its other tests,
CONFIG 1 and the top-level tests have not been run on it.

With the output copy of the flush and the two-entry unit push buffer
(RTL of commit 68458e9): ``python dv/tests/issue/run.py --jobs 2`` passed
all nine tests in both configurations (dependent launch distances 6, 7, 6,
6 for FP32, FP64, FP16, BF16 in both; ``test_issue_kernel`` 15.98 FMAs per
cycle in CONFIG 0, 2.00 in CONFIG 1); ``python dv/tests/top/run.py --config
0 --tests test_perf_fma_kernel,test_perf_fma_latency,test_perf_red,...
--jobs 2`` measured 15.73 FP32 FMAs per cycle (1,017 cycles, also with the
DZ trap enabled), 6.00 cycles per link for FP32, FP16 and BF16 and 7.00
for FP64, and the reduction figures of the FMA pipe chapter's targets
(tree FP32 sum 44 and 76 cycles, ordered sums within 6 VL + 20). The
synthesis of this RTL (``bash syn/run_synth.sh edge ogv_issue_syn``) was
stopped unfinished after 2 h on the loaded machine, so the unit's setup
slack and the 250 ps margin are not shown. The feed-through check of the
safety-monitor configuration (``OGV_UNITS=ogv_issue bash syn/feedthrough.sh
safety``, RTL of 68458e9) fails: of its 112 paths, every listed path is
within its budget (the flush into ``alloc.valid`` 8.1 ps against 250, into
the unit queue valids and ``lc_take_o`` 80 ps against 150, into the FMA
outputs and ``fma_rd[*].req`` up to 179.3 ps against 400; ``flt_*`` into
``fma_rd[*].req`` up to 550 ps against 1,300; no ready input reaches
``alloc.valid``), but 25 paths into ``fma_beat[0].nocnt`` and
``fma_beat[0].ldec`` (from ``flt_*``, ``misc_pend_*``, ``wr_evt.hold`` and
``flush_gate_i``, 96 to 558 ps) are not in the table; the pipe reads
neither signal. The check of the main configuration was stopped in the
elaboration of ``ogv_top`` and has no figure.

Verification
------------

``dv/tests/issue`` holds a unit test of issue, the sequencers and the pipes
with a behavioural register file (``ogv_issue_tb``). The reference model
(``issue_ref.py``) executes each instruction on a register file of slots as
the programming model describes; element results and flags come from the
project's model arithmetic (``dv/model/fparith``: SoftFloat for FP64, FP32
and FP16, the exact path cross-checked with ml-dtypes for BF16). The harness
checks every VRF write as it happens against the model's value of that beat
after the writing instruction (writes of one beat come in program order),
every completion (flags, trap, element) and, at the end, the whole register
file. ``dv/tests/issue/run.py`` builds ``build/issue/cfg0`` and
``build/issue/cfg1`` and runs every test in both configurations:

====================== =====================================================
test                   content
====================== =====================================================
``test_issue_smoke``   three dependent FP32 instructions
``test_issue_random``  150 random FP32, then 150 FP64 instructions on 16
                       registers (all functions, LMUL 1 and 2, partial VL,
                       scalar operands, all rounding modes, trap enables)
``test_issue_latency`` dependent launch distances (targets) of accumulation
                       chains into one register and of product chains
                       alternating between two registers, every format
``test_issue_kernel``  the eight-accumulator FP32 kernel (target in CONFIG 0)
``test_issue_fp16``    120 FP16, then 120 BF16 instructions, 40 % widening
``test_issue_flush``   flush in the middle of a stream: no write or
                       completion after it, then a clean stream
``test_issue_mix``     300 instructions mixing all formats and widening on one
                       register pool (cross-format and cross-pass
                       forwarding), allocation back-pressure, idle gaps
``test_issue_fwd``     producer, second producer after 0 to 7 idle cycles,
                       consumer of both: every forwarding source in turn, in
                       every format, one- and two-beat groups
``test_issue_reset``   reset of a few cycles under traffic: no write or
                       completion from the first reset edge on, then a clean
                       stream
====================== =====================================================

Results are listed in the FMA pipe chapter.

Clock-gating wake and idle
--------------------------

``ogv_issue_cg`` (instantiated in ``ogv_issue``; clock gating chapter)
drives, from its own flops:

- ``cg_wake_o[r]``: one bit per gated region, loaded every cycle: the FMA
  regions (both pipes) when the issue register holds an FMA uop; divide,
  misc, load data and store data when the issue register holds a uop of
  that class or the unit push register offers one to that unit; the
  history-buffer banks when the issue register holds an FMA, DIV, MISC or
  LOAD uop. Not loaded in a flush cycle.
- ``fma_busy_o[p]``: pipe p's queue holds an instruction (registered).
- ``idle_o``: the issue register, the unit push register, the FMA push
  register and every FMA queue are empty (registered).

A uop reaches a unit or FMA queue at the earliest the cycle after it sits
in the issue register, and a step launches at the earliest the cycle after
its queue push, so the wake is high in the cycle of the first valid input of
the woken region: no launch check or push waits for a gated clock, the FMA
launch path is unchanged, and the only added load on the issue decision is
none (the wake flops take the issue register's flops and the push
register's). The scoreboard and issue unit themselves are never gated.
