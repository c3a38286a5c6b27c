Commit unit
===========

``ogv_commit`` (``rtl/commit/``) holds the completion queue in program order,
records completion reports, retires the head in order at most once per cycle,
keeps the accrued flags and the trapped state, takes traps and machine checks,
writes the response stream and merges the asynchronous BUS_ERROR reports into
it.

Files: ``rtl/commit/commit.f`` lists ``ogv_commit_pkg.sv`` (entry fields,
entry kinds, response packing), ``ogv_commit_cq.sv`` (queue storage), ``ogv_commit_hb_bank.sv`` (one bank of
the history buffer), ``ogv_commit_hb.sv`` (history-buffer control) and
``ogv_commit.sv`` (the unit). It needs ``rtl/pkg`` and ``ogv_fifo`` from
``rtl/common/common.f``. ``rtl/commit/commit_chk.f`` lists the bound checkers
``ogv_commit_chk.sv``, ``ogv_commit_hb_chk.sv`` and ``ogv_commit_hb_ctl_chk.sv``
(each with its ``bind`` statement; simulation only).

Ports
-----

============ ====================== ===========================================
port         type                   meaning
============ ====================== ===========================================
clk, rst_ni  in                     clock, synchronous active-low reset
alloc        ogv_alloc_if.commit    allocation from issue
cpl          ogv_cpl_if.commit      ``[nfma+4]`` reports: 0..nfma-1 FMA pipes,
                                    nfma load, nfma+1 store, nfma+2 divide,
                                    nfma+3 misc
buserr       ogv_buserr_if.dst      write-response errors of committed stores
ctl          ogv_ctl_if.commit      commit broadcast; ``lsu_wr_idle`` in
m_rsp        ogv_axis_if.src        128-bit responses, TLAST on every beat
hb           ogv_hb_if.commit       history buffer: ``save`` per queue index,
                                    saves pushed by ``ogv_wb`` (slot, tag,
                                    raw word, ``push_we``, ``push_rep``),
                                    restore writes to ``ogv_wb`` (slot, raw
                                    word, the marks to put back:
                                    ``rst_mark_we``, ``rst_mark``) and the
                                    VRF's marks before them (``rst_rep``,
                                    in)
hb_ue        ogv_fault_if.src       uncorrectable word found by a restore
wdog_i       in                     pulse: watchdog expiry while the queue
                                    is busy
done_evt_o   out                    pulse: a command with IRQ set retired
idle_o       out                    queue empty and committed stores finished
trapped_o    out                    trapped state
perf_cmd_o   out                    pulse per retired command
============ ====================== ===========================================

Completion queue
----------------

``CFG.cq_depth`` entries (a power of two). The tag of an entry is its index
and a wrap bit that toggles each time the tail passes the last index, so a
tag names one entry generation. ``alloc.ready`` is high while the queue is
not full and the history-buffer reservation of ``alloc.uop`` fits (see
History buffer; the uop comes from the head of the issue unit's issue
register, a register of that unit) and ``alloc.tag`` is the tail tag; the
uop allocated must carry that tag.

Allocation timing: ``alloc.ready`` is the one feed-through of the unit
(``alloc.uop`` to ``alloc.ready``: the fit check of the reservation need,
see Timing budget); the queue's fullness and the tail tag are registers.
The issue unit uses ``alloc.ready`` only into its own registers (its
scoreboard, issue register and push registers): the pushes into the load,
store, divide and misc queues come from the issue unit's push register,
one cycle after the allocation, and ``alloc.valid`` is formed without
``alloc.ready``. So no path from the issue register through the fit check
comes back through the issue unit into a third unit in the same cycle, and
the fit rule (History buffer, Reservation) is the same function of the
same uop in the same cycle as before.

An entry stores only what commit needs, not the uop:

========= ===================================================================
field     content
========= ===================================================================
control   valid, done (complete), flushed, wrap bit (reset)
identity  seq, host tag, suppress, irq, kind (written at allocation)
outcome   flags, trap, mcheck, cause, elem, result (64 bits)
========= ===================================================================

The kind names the commit-time action: a vector instruction, a store (arms
the FENCE guard), SETVL, SETRM or SETTRAP, CLRTRAP, FENCE, GETFLAGS,
CLRFLAGS. Only configuration commands with ``pre_status`` ST_OK get a
configuration kind. For them the result field holds the configuration after
the command (``ogv_pkg::vcfg_t``, stamped by the front end), since their
response result is either the granted VL (part of it) or the accrued flags
(known only at commit).

UNIT_NONE entries are complete at allocation with their ``pre_status``
(ST_OK, ST_TRAP for an illegal command, ST_FLUSHED), ``pre_cause`` and
``pre_result``. Other entries complete with a report: a report whose tag
(index and wrap bit) names a valid, incomplete, unflushed entry writes flags,
trap, mcheck, cause, elem and result and marks the entry done. Reports for
flushed entries are ignored. Two reports for one entry in one cycle are a
protocol error (the lower port wins; the checker flags it).

Commit
------

The head retires when it is valid and

- complete, or flushed (a flushed entry needs no report);
- for an unflushed FENCE: ``ctl.lsu_wr_idle`` is high and no store committed
  in the last three cycles (see below);
- when it produces a response: the response FIFO has room and no BUS_ERROR
  report is waiting (BUS_ERROR reports go first);
- for a trap or machine check: the trap sequence has reached TS_RSP (see
  Trap sequence).

At most one entry retires per cycle. What a retirement does:

============== ===============================================================
outcome        action
============== ===============================================================
OK             response unless SUPP; ``commit_valid`` with the tag; flags OR
               into the accrued flags (CLRFLAGS: cleared); CLRTRAP clears the
               trapped state; configuration commands pulse ``vcfg_valid``
               with the configuration they carry
TRAP, MCHECK   response (cause, elem, flags) after the trap sequence
               (flush first, then restore); trapped state set; every other
               entry in the queue is marked flushed
flushed        FLUSHED response (flags, cause, elem, result zero)
============== ===============================================================

A trap is an entry with the trap or mcheck bit (from its report, or ST_TRAP
at allocation for an illegal command); MCHECK takes precedence when both are
set. ``commit_valid`` is given for OK retirements only: a trapping store must
not be released to AXI, and a flushed entry did not commit. Every retirement
pulses ``perf_cmd_o``, and ``done_evt_o`` when the entry has IRQ set, whatever
the status.

Response result: SETVL the granted VL, GETFLAGS the accrued flags of all older
committed commands, other OK entries the result of their report (MVFS; a
fault-only-first load: the VL after it), zero otherwise.

Fault-only-first loads. The entry of a load with ``fof`` set records it
(``cq_id_t.fof``, written at allocation). Its OK retirement pulses
``ctl.fof_valid`` one cycle later (registered, as ``vcfg_valid``) with
``ctl.fof_vl``, the low ``VL_W`` bits of its report's result: the front end
takes that VL into its speculative and committed configurations and ends its
decode hold (command front end chapter, Fault-only-first hold). A trapping or
flushed fault-only-first load pulses nothing; its flush ends the hold. FLUSHED responses carry zero flags, cause, element and result.

The broadcast is registered: ``ctl.commit_valid``, ``commit_tag``,
``vcfg_valid`` and ``vcfg`` follow the retiring cycle by one cycle,
``ctl.flush`` follows the TS_IDLE cycle of the trap sequence by one cycle,
and ``ctl.trapped`` changes one cycle after the retirement that sets or
clears it. ``ctl.cq_busy`` is "queue not empty". Entries allocated from the
TS_IDLE cycle until the trap retires are flushed by commit; issue must not
drop a uop it took before the flush without allocating it (every command owes
a response). After the flush the front end marks new commands FLUSHED until
CLRTRAP.

Flush copies
------------

The flush pulse leaves the commit unit from several flops with the same
input (``flush_now``, the TS_IDLE decision), reset to 0: ``ctl.flush``,
used by this unit (completion queue, history buffer, trap sequence) and by
the top level's checkers, and one copy per destination unit on
``flush_rep_o`` (``ogv_commit_pkg::FL_*``): the front end, the issue unit
twice (``FL_ISSUE`` clears its state, ``FL_ISSUE_OUT`` gates its outputs in
the flush cycle; issue chapter, Flush), the misc and convert pipe, the
writeback network, the load-store unit, the divide unit, the safety
manager's lane-compare diagnostic and each FMA pipe. ``ogv_top`` gives each
of these units an ``ogv_ctl_if`` of its own (the commit events and state
of ``ctl``, the flush from the unit's copy), or the copy alone where the
unit takes a flush input; the units' RTL reads ``ctl.flush`` as before
and sees no change of cycle (each copy is the same pulse as
``ctl.flush``). Each unit's flush loads thus hang on one net driven by a
flop, and no unit's input-to-output path carries the buffer tree of
another unit's loads. Every copy is a flop of its own in its own
``always_ff`` block with the ``keep`` attribute, so that synthesis does
not merge the copies (they have the same input); ``ogv_commit_chk``
asserts in every cycle that every copy equals ``ctl.flush``.

FENCE and committed stores
--------------------------

A FENCE completes when every older command has committed (it is at the head)
and every committed store has its write response (``ctl.lsu_wr_idle``). The
commit pulse is registered, so the LSU learns of a store commit one cycle
late; to keep a FENCE right behind a store from seeing a stale
``lsu_wr_idle``, commit ignores ``lsu_wr_idle`` for three cycles after an OK
store retirement. The LSU must lower ``lsu_wr_idle`` within three cycles of
the ``commit_valid`` pulse of a store, and keep it low until its BUS_ERROR
report, if any, has been accepted, so that the BUS_ERROR response precedes the
FENCE response. ``idle_o`` applies the same guard.

Response stream and bus errors
------------------------------

Responses pass through a 4-entry ``ogv_fifo`` before ``m_rsp``; back-pressure
on ``m_rsp`` fills it and then stalls commit; nothing is dropped. The FIFO has
one writer per cycle: a BUS_ERROR report when one is waiting and there is
room (``buserr.ready`` = FIFO not full), else the retiring entry's response.
In-order responses are never reordered among themselves. A BUS_ERROR follows
the response of its store: the store's response entered the FIFO when the
store retired, before the LSU could release the store to AXI. BUS_ERROR
responses carry the store's host tag, sequence number and cause; flags,
element and result are zero.

Trap sequence
-------------

A head that takes a trap or a machine check (its report has the trap or
mcheck bit, it was allocated with ST_TRAP or ST_MCHECK, or the watchdog forced
it, see Machine checks) does not retire at once. Commit runs the trap
sequence (state ``ts_q``):

============ =================================================================
state        what happens
============ =================================================================
TS_IDLE      the head is complete with a trap: ``flush_now`` this cycle
             (``ctl.flush`` in the next cycle); every other queue entry is
             marked flushed, and so is every entry allocated from this cycle
             until the head retires
TS_DRAIN     the ``ctl.flush`` cycle: every unit kills its uncommitted work
             and no writer is granted from this cycle on; the save of a write
             granted in the cycle before is pushed in this cycle
TS_RESTORE   a TRAP or MCHECK head: every bank of the history buffer
             restores its live entries youngest-first (below). Left when
             both banks are done
TS_RSP       the head retires when the response FIFO has room and no
             BUS_ERROR report waits: TRAP or MCHECK response, trapped state
             set; the history buffer is cleared in the next cycle (see
             Freeing)
============ =================================================================

The flush therefore comes before the response: a TRAP or MCHECK response is
sent only after the destinations are restored, and ``ctl.flush`` precedes the
retirement by at least three cycles. Reports that arrive for younger entries
after TS_IDLE are ignored (the entries are flushed). A reset in any state
returns to TS_IDLE with an empty history buffer; the VRF clear after reset
then rewrites every register, so a restore cut short by reset leaves no
partial state.

History buffer
--------------

``ogv_commit_hb`` keeps, for every completion-queue index, whether the
instruction's writes save the old value (``hb_save``) and per bank the number
of reserved entries it has not used. It holds
one ``ogv_commit_hb_bank`` per VRF bank. A slot lives in one bank (bank =
slot bit 0), so a last-in-first-out restore per bank restores every slot's
writes in reverse order; each bank takes at most one save per cycle (the
bank has one write port).

Depth per bank ``HBD = CFG.hb_depth / nbank``: 128 in the edge-inference
configuration, 32 in the safety-monitor one (the configuration table of the
architecture chapter gives the reason). Storage per bank: an ``ogv_ram_1wnr``
of HBD words of ``NLANES x 72`` bits (the saved word with its stored check
bits, never re-encoded; ``FORCE_MACRO = CFG.force_macro``, else the
4,096-bit rule: 36,864 bits per bank in the edge-inference configuration,
so macros in both). Per-entry control in flops: slot, writer tag, the
saving write's lane enables (``push_we``) and the reported lanes
(``push_rep``), each one bit per lane word, and a live bit (written, not
freed).

*May trap.* Decided from the allocated uop alone. An instruction may trap
when

- it is an FMA, DIV or MISC instruction (``UNIT_FMA``, ``UNIT_DIV``,
  ``UNIT_MISC``) whose ``trap_en`` is not zero;
- it is a LOAD or a STORE (an access can fault);
- it is allocated with ``pre_status`` ST_TRAP (an illegal command).

*Save decision.* ``hb_save(tag)`` is fixed at allocation: the instruction
may trap, or the completion queue already holds an entry (the count before
the allocation is not zero). Every entry in the queue is older than the
allocated instruction, and any instruction may take a machine check
(residue, uncorrectable ECC, AXI timeout, watchdog, lane compare), after
which every younger instruction is restored (Machine checks). Only an
instruction allocated into an empty queue that cannot trap skips the save:
nothing older can flush it, and its own destination is unspecified if it
takes a machine check. An entry that retires in the allocation cycle still
counts (the count is the registered one), which only saves more. A
register-resident FMA kernel with traps disabled therefore saves every
destination beat but those of an FMA allocated into an empty queue. The
writeback network looks ``hb_save`` up by the write's tag
(``ogv_hb_if.save``, one bit per queue index).

*Reservation.* An instruction with ``hb_save`` that writes its destination
(``wr_vd``, unit FMA, DIV, MISC or LOAD) reserves at allocation one entry per
destination beat in each bank it writes: the group starts on an even slot
(beats per register is even), so bank 0 gets ``ceil(dst_beats / 2)`` and bank
1 ``floor(dst_beats / 2)`` entries. Every writer writes each destination beat
exactly once (a two-pass 16-bit FMA beat writes at the second pass; a load
merges before its single write; a reduction writes only beat 0 of vd, with
``dst_beats`` 1, at its last step, and so reserves and saves one entry in
bank 0). Per bank, ``resv`` counts reserved entries
not yet used and ``occ`` the entries between head and tail. ``alloc.ready``
is low while, in some bank, ``occ + resv + need > HBD`` (issue then stalls):
the buffer never overflows. A push uses one reserved entry. When an
instruction retires OK its unused reservation is released one cycle later;
its entries are freed (below) and leave ``occ`` when the head passes them.
Legal configurations have ``HBD`` at least one largest instruction
(``MAX_LMUL x BPR / 2`` entries), so an instruction alone in the queue always
fits. A segmented load reserves its whole register span (``dst_beats`` is the
span count, load-store unit chapter, Segmented and fault-only-first
accesses), at most ``NF x LMUL <= 8`` registers, so every field group it
writes, filler beats included, is saved and restored on a trap.

*Save.* When the writeback network grants bank ``b`` a write whose tag has
``hb_save``, the VRF reads the same word address on the bank's history read
port in that cycle (the old word: a read in the write cycle does not see the
write) and the network pushes slot, tag, the write's lane enables
(``bank_wr.lane_we``, ``push_we``), the raw word and the VRF's mark of it
(``bank_wr.old_rep``, ``push_rep``) into bank ``b``'s buffer the next
cycle, at the tail.

*Ordering of saves and reports.* A unit reports an instruction complete no
earlier than the cycle after the grant of its last destination write (the
FMA pipe reports after its last beat, the LSU's load report is registered
from the grant of the load's last register write), so every push of an
instruction reaches the buffer at the latest in the cycle its report is
seen, before or with its retirement. A push after the writer's retirement
would find no reservation; the checker flags it (no push without a
reservation).

*Freeing.* The retirement reaches the banks through a register:
``ogv_commit_hb`` registers, in the cycle an instruction retires OK, its tag
and per bank its unused reservation (less a push of it in that cycle), and
in the cycle a trap retires, the clear request. The banks' live bits, head
pointers and reservation counts therefore never depend on the retirement
decision of the same cycle (the completion-queue head, the response FIFO,
the bus-error and FENCE inputs). For an OK retirement in cycle t:

- cycle t+1: every entry whose writer tag equals the registered tag loses
  its live bit (comparators on the flop tags). Every push of the instruction
  has reached the buffer by cycle t (see Ordering of saves and reports), so
  an entry pushed in the retirement cycle is freed as well; no push of the
  tag can follow (the checker flags one: no reservation is left). The
  unused reservation leaves ``resv`` at the same edge.
- cycle t+2: the head pointer moves to the first live entry at or after it
  in push order, or to the tail when there is none (a find-first over the
  registered live bits), and the freed entries leave ``occ`` at that edge.

Back-pressure: an allocation in cycle t+1 still counts the released
reservation, one in cycle t+2 still counts the freed entries; each is
reusable one cycle later than if the retirement acted in its own cycle. The
rule ``occ + resv + need <= HBD`` only sees larger counts for that cycle, so
the buffer still never overflows. A trap retirement in cycle t clears the
buffer (live bits, pointers, reservations, the per-index save, may-trap and
reservation state) in cycle t+1; an allocation in cycle t+1 is kept (its
reservation is the count after the clear). Allocations in those cycles are
FLUSHED shortcuts or CLRTRAP (the front end marks every command FLUSHED
until CLRTRAP, and CLRTRAP waits for an empty queue), which reserve nothing;
one allocated behind the flushed younger entries gets ``hb_save`` (the
queue is not empty) and writes nothing.

The trap sequence is unchanged: an OK retirement in cycle t makes the next
entry the head in cycle t+1, so a trap head's TS_IDLE cycle is t+1 at the
earliest. The free request of the last OK retirement acts in that cycle at
the latest, and the restore, which starts in TS_DRAIN, never writes back an
entry of a committed instruction. This holds for a TRAP and an MCHECK head
alike.

*Restore.* Per bank, a read pointer starts at the tail and walks down to the
head, one entry per cycle: a live entry is read from the RAM and, the cycle
after, written back to its slot through the writeback network's restore
writer, raw (the stored check bits are written unchanged), ahead of every
other writer; dead entries are skipped in one cycle. No write event goes to
the scoreboard: the flush has already reset it. Each restored lane word is
decoded on the way, in its write cycle, for the restore's status and
report (below). With the write go the entry's lane enables and marks,
``hb.rst_mark_we`` (``push_we``) and ``hb.rst_mark`` (``push_rep``): the
VRF puts back the mark at the save on the lanes the saving write wrote and
keeps the marks of the other lanes, whose words were never overwritten
(register file chapter, Reported-since-written marks). The restore's own
report sets no mark, so a damaged word that no read has reported is
reported again by a later restore of it, a machine check of its own (after
CLRTRAP), while a word that a read reported stays marked through any
number of saves and restores.

*Restore report.* Lane ``l`` of a restored entry is *marked* (its error
already reported) when

- the saving write wrote lane ``l`` (``push_we``): the mark at the save
  (``push_rep``; a read that the VRF's ECC report covers, an
  instruction's, the saving writer's own included, or the scrubber's,
  found the word uncorrectable after it was last written and no later
  than the save). Reads after the save read the newer data, not the saved
  word;
- the saving write did not write lane ``l``: the VRF's mark of that lane
  word just before the restore write (``hb.rst_rep``, the VRF's
  ``bank_wr.old_rep`` of the restore write, the cycle after it). The saved
  copy of such a lane word is the word still in the register file (a
  younger save of it is restored first and puts back its marks), so that
  mark covers the reads before and after the save.

The decision for a restore write in cycle ``t`` is made in ``t + 1``, when
``rst_rep`` arrives, from the write cycle's status, lane enables and marks
registered in ``t``. The first uncorrectable restored lane word found not
marked is reported to the safety manager, once per restore, in the cycle
after its decision (``hb_ue``, merged into the VRF's ``ecc_ue`` report as a
report of its own), with the lowest such lane of that decision cycle (both
banks together). The restore's busy covers the decision cycle of its last
write, and the report is reset neither by the clear nor by a new restore,
which may come from the cycle after that decision on. The restore's status
is any uncorrectable restored lane word, marked or not, written by the
saver or not: it turns a TRAP into MCHECK with cause ECC_UE (flags and
element of the trap are kept); an MCHECK head keeps its response (MCHECK
with its own cause, flags and element; WATCHDOG with zero flags and
element). The restore takes at most ``HBD + 3`` cycles per bank (the walk,
the write of the last entry and its decision), both banks in parallel.

Cost of the restore decision, per bank: ``HBD x NLANES`` lane-enable flops
beside the marks, the read entry's lane enables (``NLANES``) and the
decision register (``2 x NLANES + 1``: per lane uncorrectable and written
by the save unmarked, uncorrectable and not written by the save; a write in
the cycle before):

================================ ============== ===============
                                 Edge inference Safety monitor
================================ ============== ===============
entry lane enables (2 banks)     2 x 128 x 4    2 x 32 x 1
                                 = 1,024        = 64
read entry and decision          2 x (4 + 9)    2 x (1 + 3)
(2 banks)                        = 26           = 8
total flops added                1,050          72
================================ ============== ===============

Timing
------

The unit is synthesized alone through the flat-port wrapper
``syn/wrap/ogv_commit_syn.sv`` (``bash syn/run_synth.sh edge
ogv_commit_syn``, main configuration, 20% of the period as I/O budget on
every port). RTL of commit 0215b6a (save decision from the queue
occupancy, restore on a machine check): 58,978 cells, setup worst slack
+852.2 ps, TNS 0, hold worst slack +10.5 ps post-synthesis at the slow
corner. The worst path is the allocation's uop (unit, trap enables,
destination beats) through the save decision and the reservation need into
the per-index reservation counts (``left_q``); ``alloc.ready``, which the
chapter defines as combinational, has +853.4 ps. The save decision reads
the registered queue count, not per-index state. With per-index may-trap
bits in the save decision (the RTL before commit 0215b6a): 59,095 cells,
+742.8 ps, the worst path the same
uop through the fit check to ``alloc.ready``. Since the retirement reaches
the buffer banks through a register (History buffer: freeing), no timing
path runs from the completion-queue head or the retirement's inputs into a
bank; the bank's head pointer (live bits, find-first) had +1101.8 ps in the
earlier run (not read from this one).

The same run on the RTL of commit fba7fea (the commit unit's RTL is
unchanged since commit 0215b6a; ``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash
syn/run_synth.sh edge ogv_commit_syn``): 58,978 cells, 9,958 um2, setup
worst slack +852.2 ps, TNS 0, hold worst slack +10.5 ps: the margin of
250 ps that every unit keeps alone is met. The output arrivals and the
input-to-output paths below were read from that netlist with OpenSTA
(``find_timing_paths`` to every output, and from every input to every
output, slow corner, the ports' 20% budgets: an input arrives at 500 ps,
an output is required at 2,000 ps).

With the per-unit flush copies (RTL of commit 68458e9; ``TMPDIR=/tmp
NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge ogv_commit_syn``):
59,225 cells, 9,999.6 um2, setup worst slack +805.1 ps, TNS 0, hold worst
slack +10.5 ps; the worst path is the one above (``alloc.uop`` through the
fit check to ``alloc.ready``). The same run on the RTL of commit 1ff9df1,
before the copies: 59,132 cells, 9,985.6 um2, +805.3 ps, hold +10.5 ps, the
same worst path. In that netlist the flush is eleven separate flops
(``ctl.flush`` and the ten copies of the main configuration, each a
``DFFHQx4`` cell on the same D net), so the copies were not merged.

With the restore decision from the entry's lane enables and ``rst_rep``
(History buffer: restore report; RTL of commit 7a70dd6, the same command):
70,449 cells, 11,547.3 um2, setup worst slack +647.3 ps, TNS 0, hold worst
slack +10.5 ps; the worst path is ``alloc.uop`` through the fit check to
``alloc.ready`` (852.7 ps from the input). The same run on the RTL of
commit 8ff7720, before the decision: 64,279 cells, 10,733.3 um2, +667.2 ps,
hold +10.5 ps, the same worst path (832.8 ps from the input). The new paths
in that netlist (OpenSTA ``report_checks`` from and to the ports):
``hb.rst_rep`` (input at 500 ps) through the decision and the first-lane
select to the report flop 675.1 ps, slack +1,817.2 ps; ``hb.push_we`` into
the entry flops 651.0 ps; no path from ``hb.rst_rep`` or ``hb.push_we`` to
an output. The restore writes' marks (``hb.rst_mark_we``,
``hb.rst_mark``) leave from the entry records read the cycle before
(flops) through one AND with the write's valid flop; the SECDED decoder of
the restored word ends in this unit's status and decision flops only. No
synthesis run has timed that RTL.

Timing budget
~~~~~~~~~~~~~

Outputs (latest arrival after the clock edge, post-synthesis, slow
corner, RTL of commit fba7fea):

====================== ============================================ =======
output                 driven from                                  arrival
====================== ============================================ =======
``alloc.ready``        feed-through: fit check of ``alloc.uop``     1,147
                       (input at 500 ps) with the registered
                       counts
``alloc.tag``          a flop (tail tag)                            105
``ctl.commit_valid``,  flops                                        103
``ctl.commit_tag``,
``ctl.flush``,
``ctl.trapped``,
``ctl.vcfg_valid``,
``ctl.vcfg``
``flush_rep_o``        flops (one per destination unit, a buffer    n. m.
                       each in the netlist of commit 68458e9)
``ctl.cq_busy``        the registered count (compare)               239
``buserr.ready``       the response FIFO's count (compare)          195
``m_rsp.tvalid``,      the response FIFO (flops, read multiplexer)  325
``m_rsp.tdata``
``m_rsp.tlast``        constant 1
``hb.save``            flops (per-index save bits)                  99
``hb.rst_valid``,      the restore flops and the history RAM's      218
``hb.rst_slot``,       read data
``hb.rst_word``
``hb.rst_mark_we``,    flops (the entry's lane enables and marks)   n. m.
``hb.rst_mark``        ANDed with the write's valid flop
``hb_ue.valid``,       flops                                        99
``hb_ue.info``
``idle_o``             feed-through: ``ctl.lsu_wr_idle`` with the   567
                       registered count and FENCE guard
``done_evt_o``,        flops                                        124
``trapped_o``,
``perf_cmd_o``
====================== ============================================ =======

Feed-throughs (budget: combinational delay from input to output; the
netlist has 646.6 ps and 66.9 ps):

.. feed-throughs: ogv_commit

=================== ============ ====== =========================================
input               output       budget reason
=================== ============ ====== =========================================
alloc.uop           alloc.ready  750    the history-buffer fit check of the
                                        offered uop's reservation need (History
                                        buffer, Reservation); the uop comes from
                                        the issue unit's issue register and
                                        the issue unit takes alloc.ready into
                                        its own flops only (no second
                                        feed-through behind it)
ctl.lsu_wr_idle     idle_o       150    the idle status ANDs the LSU's
                                        registered write idle with the queue
                                        count and the FENCE guard; idle_o goes
                                        to the performance counters' flops
=================== ============ ====== =========================================

Path through the allocation: issue register (flop of the issue unit) to
``alloc.uop``, the fit check here, ``alloc.ready`` into the issue
decision, which ends in the issue unit's flops (scoreboard, issue
register, unit and FMA push registers, registered stall and lane-compare
pulses): one feed-through. The load, store, divide and misc queues are
pushed from the issue unit's unit push register one cycle later, so the
fit check never reaches a third unit in its cycle.

Paths of the restore marks: ``hb.rst_mark_we`` and ``hb.rst_mark`` (from
flops) pass the writeback network's feed-through to
``bank_wr.rst_mark_we`` and ``bank_wr.rst_mark`` and end in the VRF's mark
flops; the VRF's ``bank_wr.old_rep`` passes the same network's
feed-through to ``hb.rst_rep`` and ends in this unit's report flop: one
feed-through each.

Machine checks
--------------

Every machine check completes its instruction MCHECK with its cause, younger
work flushed and the unit trapped until CLRTRAP. The trap sequence restores
as for a TRAP (TS_RESTORE): every live entry of every bank is written back
youngest-first, so every destination beat that a younger instruction wrote
before the flush gets its old value back and a FLUSHED instruction leaves
no trace in the registers (every younger instruction has ``hb_save``: it was
allocated behind the machine-checked one). The machine-checked
instruction's own destination is unspecified: its beats are restored when
its writes were saved (it may trap, or it was allocated behind an older
entry) and keep whatever it wrote otherwise. The sources:

- uncorrectable VRF error on an FMA operand (the pipe's report: mcheck,
  ECC_UE), on a load merge read or on store data (the LSU's report);
- residue mismatch (the report of an FMA pipe, the divide unit or the misc
  pipe: mcheck, RESIDUE);
- lane-compare mismatch (the FMA pipe's report: mcheck, LANE_CMP);
- AXI read timeout (the LSU's report: mcheck, AXI_TIMEOUT);
- watchdog (``wdog_i``, the watchdog's fault report): when the completion
  queue holds an instruction, the expiry forces the head complete with
  MCHECK and cause WATCHDOG (``wdog_head_q``), with zero flags and element,
  whatever its report says or will say; an expiry in the cycle the head retires forces nothing (the stall
  has ended). When the queue is empty the front end completes the stalled
  command itself as MCHECK WATCHDOG (command front end chapter).

The safety manager gets each report from its source (the pipe, the VRF, the
LSU, the watchdog), not from commit, so a fault is reported exactly once
whether or not its instruction is flushed in the same cycle.

Assertions
----------

``ogv_commit_chk`` (bound into ``ogv_commit``): the queue count never exceeds
the depth, no allocation into a full queue, the allocated uop carries the
offered tag, no retirement from an empty queue, one retirement kind per cycle,
retirements in tag order, no commit and flush pulse together, every report
names a live entry of the same generation, no second report for an unflushed
entry, no two ports report one entry in a cycle, the response FIFO is never
written when full, an ``m_rsp`` beat is held under back-pressure, a bus-error
report is held until accepted, and the premise of the FENCE guard: after an
OK store retirement in cycle t, ``ctl.lsu_wr_idle`` is low in at least one of
the cycles t+1 to t+4 (t+4 is the first cycle in which commit trusts it
again; the guard length is passed to the checker from ``ogv_commit``), and a
TRAP or MCHECK head retires only after its trap sequence started the
history-buffer restore and the restore ended. The common FIFO checker binds
to the response FIFO.

``ogv_commit_hb_chk`` (bound into every ``ogv_commit_hb_bank``): head and
tail at most HBD apart, ``occ + resv`` never above HBD, no push without a
reservation (``resv`` not zero, and the writer's own count not zero), no push
while full, no push and no freeing during a restore, the restore pointer
between head and tail and moving down by one per step, the restore writes
in strictly decreasing push order (youngest first), and no restore write
outside TS_RESTORE. It keeps its own copy of every entry's ``push_we`` and
``push_rep`` and checks that every restore write carries the copy's
``push_we`` and ``push_rep`` of its entry as ``hb.rst_mark_we`` and
``hb.rst_mark`` (both zero in a cycle without a restore write), and, in
every cycle, that the lanes the bank reports
as not marked are exactly the uncorrectable lanes of the previous cycle's
restore write whose mark (the copy's ``push_rep`` where the copy's
``push_we`` is set, else the ``rst_rep`` of this cycle) is clear, and none
in a cycle after no restore write; and that the bank is busy in the cycle
after every restore write (its decision).

``ogv_commit_hb_ctl_chk`` (bound into ``ogv_commit_hb``) checks each queue
index's save bit against the save decision, recomputed from the allocated
uop's unit, trap enables, ``pre_status`` and the queue's occupancy (set when
the instruction may trap or the queue holds an entry; clear after the index
retires or the buffer is cleared), and its unused reservation per bank
(``left_q``) against the reservation rule: set at allocation to
``ceil(dst_beats / 2)`` entries in bank 0 and ``floor(dst_beats / 2)`` in
bank 1 for a destination writer with ``hb_save``, else zero, never above
``MAX_LMUL x BPR / 2``
(no overflow), one less per push with the index's tag, never a push with no
entry left (no underflow), zero after the index retires or the buffer is
cleared (the registered clear), unchanged otherwise. Restore reports: no
restore starts and no clear comes while the buffer is busy; ``hb_ue`` at
most once per restore (counted from its start), only after a decision
found an unmarked uncorrectable lane word, always in the cycle after the
first such decision of the restore (whatever follows it), with source
ECC_UE and the lowest unmarked lane of that decision cycle; ``ue_o`` set
after any uncorrectable restored word, marked or not, since the restore's
start or the last clear.

Verification
------------

``dv/tests/commit/run.py`` builds the harness ``ogv_commit_tb`` for both
configurations with assertions on and random initial state. One clocked loop
plays issue as the front end feeds it (allocations; a uop held at the flush
and every later one FLUSHED until a CLRTRAP; a CLRTRAP offered only while the
queue is empty), the units
(reports after random delays, none after a flush; no history-buffer push
and no watchdog: the history-buffer ports are driven idle, the buffer is
exercised by the top-level trap tests), the LSU (write completion
one to three cycles after the commit pulse and later, ``lsu_wr_idle``,
BUS_ERROR reports on 30% to 60% of the stores) and the response sink (random
TREADY). ``commit_model.py``, written from the programming model for the
test, gives every expected response; BUS_ERROR responses are checked to
follow their store's response, FENCE responses to follow the write completion
of every older committed store, and the commit tags, configuration pulses,
done events, command pulses, flush count and final trapped state are compared
with the model.

==================== ==========================================================
test                 what
==================== ==========================================================
commit_random        3,000 commands: configuration, illegal, FMA, load, store,
                     traps and machine checks, FLUSHED drains, bus errors
commit_backpressure  1,500 commands, TREADY high 15% of cycles, 60% of stores
                     with a bus error, no traps
commit_traps         2,000 commands, allocation every cycle, frequent traps,
                     machine checks and illegal commands
==================== ==========================================================

``dv/tests/commit/run_hb.py`` (suite ``commit_hb``) builds the same harness
``ogv_commit_tb`` (which brings out the history-buffer port, the restore ECC
report and the watchdog input) in a build folder of its own, for both
configurations. Its
environment (``hb_env.py``) plays issue, the units, the writeback network's
history pushes (raw words: random data with their SECDED check bits, each
with its per-lane ``push_rep`` mark and ``push_we`` lane enables, all lanes
unless a test gives them, one push per bank per cycle and one in the
``ctl.flush`` cycle), the VRF's marks returned after each restore write
(``rst_rep``, from a per-slot record that a test may set, that a push
clears on its written lanes and on which a restore write puts back
``rst_mark`` on its ``rst_mark_we`` lanes, or from a responder a test sets)
and the watchdog, with issue fed as the command front end does at a flush,
and records the save bit of every allocation, every restore write with its
``rst_mark_we`` and ``rst_mark`` and every response. The
tests of the restore's report take their expected values from the bench's
model ``hb_model.py`` (per entry slot, tag, word, lane enables and mark;
live entries restored youngest first per bank; a lane word marked by
``rep`` where the saving write wrote it, by ``rst_rep`` where it did not).
Expected values come from this chapter's rules, not from the design:

==================== ==========================================================
test                 what
==================== ==========================================================
commit_hb_full       HBD / (LMUL x BPR / 2) LMUL-8 reservations fit and the
                     next allocation waits; freed entries behind a younger
                     instruction's live ones keep issue waiting until that
                     instruction commits; FMAs without trap enables get
                     save 0 only when allocated into an empty queue, save
                     1 behind an older entry, and stream through
commit_hb_restore    a trap restores, per bank, exactly the live entries of
                     the trapping and younger instructions in reverse push
                     order (slots and raw words), none of a committed one's,
                     all before the TRAP response; a saved word with an
                     uncorrectable lane turns the trap into MCHECK ECC_UE
                     with the trap's element, reported once on ``hb_ue``
commit_hb_flush      a push in the flush cycle is restored first; allocations
                     and reports during the restore end FLUSHED and are
                     ignored; an MCHECK report and a watchdog expiry of an
                     instruction alone in the queue give MCHECK, restoring
                     at most its own entries, youngest-first
commit_hb_mcheck     an MCHECK head (report with the mcheck bit, RESIDUE or
                     ECC_UE, or a watchdog expiry) with three younger
                     instructions behind it: the younger ones have save 1,
                     every younger entry is restored youngest-first (also a
                     push in the flush cycle) before the MCHECK response,
                     the head's own entries in their place or left out,
                     none of an older committed one's; an uncorrectable
                     restored word is reported once on ``hb_ue`` and the
                     response keeps the head's cause
commit_hb_free       300 instructions push, commit OK and free their entries
                     with no restore and no lasting stall; every save bit
                     as the save decision predicts (the bench reads the
                     retirement cycle from ``ctl.commit_valid``); a final
                     trap restores only its own entries
commit_hb_odd        odd ``dst_beats`` with a save: bank 1 is filled behind a
                     younger live entry, then each trap-enabled FMA with odd
                     beats is accepted or waits as ``ceil`` / ``floor`` per
                     bank predicts (bank 1 filled exactly, the next one
                     waits on bank 1 alone); all beats pushed; a three-beat
                     load's trap restores its two bank-0 and one bank-1
                     entries youngest-first
commit_wdog_report   a watchdog expiry at the head, then one or two cycles
                     later (before the trap sequence ends) a trap report of
                     the load with cause LOAD_SLVERR, element 5 and flags:
                     MCHECK WATCHDOG with zero element and flags
commit_hb_rep        restores (trap head, and MCHECK head whose own entries
                     hold marked damage only) whose words hold uncorrectable
                     lane words, on several lanes, entries and tags of both
                     banks, all marked (``push_rep``), none marked, mixed
                     (marked ones restored first), or none damaged: one
                     ``hb_ue`` report per restore exactly when an unmarked
                     one is restored, with the lane of an unmarked one of
                     the earliest restore cycle holding one (the order
                     within a cycle is not fixed) and after that cycle;
                     the trap completes MCHECK ECC_UE when any restored
                     word is uncorrectable, marked or not; an older
                     committed instruction's damaged word is never reported
commit_hb_rep_we0    an entry whose saving write left lane l unwritten holds
                     an uncorrectable word on lane l (every lane, both
                     banks, trap head and machine-check head, both values of
                     ``push_rep`` and ``rst_rep``): ``rst_rep`` set, no
                     report; clear, one ``hb_ue`` report naming lane l two
                     cycles after the restore write; MCHECK either way;
                     in the restore write cycle ``hb.rst_mark_we`` and
                     ``hb.rst_mark`` are the entry's lane enables and mark
commit_hb_rep_we1    the same with lane l written by the save: ``push_rep``
                     decides, ``rst_rep`` is ignored for that lane
commit_hb_rep_order  restores of a trap or MCHECK head and three younger
                     instructions (one saving the head's slots a second
                     time) over both banks, an older committed one's damage
                     never restored: marked damage restored before the first
                     unmarked word, through either mark, then any: one
                     report two cycles after the earliest restore cycle with
                     an unmarked word, naming one of its lanes; all damage
                     marked: no report, MCHECK ECC_UE; no damage: no report,
                     TRAP; ``hb.rst_mark_we`` and ``hb.rst_mark`` of every
                     restore write (the entry's lane enables and mark)
commit_hb_rep_end    the only uncorrectable lane word is in the restore's last
                     write (the oldest entry of the bank that restores most;
                     trap and MCHECK heads; unmarked through either mark, or
                     marked): the report comes two cycles after that write
                     although the restore ends and the buffer is cleared at
                     once, and none for a marked word; the response no
                     earlier than two cycles after that write
commit_hb_rep_random episodes of one to five instructions (random kinds,
                     LMUL and shared destinations; random damage, lane
                     enables, marks and ``rst_rep``, or ``rst_rep`` from the
                     record of the VRF's marks, on which each restore write
                     puts back ``hb.rst_mark`` on ``hb.rst_mark_we``) that
                     all commit, or in which one traps or takes a machine
                     check: per bank the live entries youngest first, none
                     of a committed one's; one report per restore exactly
                     when an unmarked uncorrectable lane word is restored,
                     at the model's cycle and lane; ``hb.rst_mark_we`` and
                     ``hb.rst_mark`` of every restore write; no report
                     without a restore; every response
==================== ==========================================================

When the harness does not build (a design without the history-buffer port),
the runner records every test of the configuration as failed with the build
failure.

Clock gating
------------

The history buffer's storage is one gated region (clock gating chapter):
in every ``ogv_commit_hb_bank`` the saved-word RAM and the per-entry slot
and tag registers, which change only on a save, run on ``clk_hb_i``; the
pointers, live bits, reservation counts and the restore control stay on
``clk``. Busy term ``hb_busy_o`` (registered in ``ogv_commit_hb``): a bank
holds an entry, a reservation, or runs a restore. Wake: the issue register
holds a uop of the FMA, DIV, MISC or LOAD class (a writer that may save).
A save is always reserved at allocation, at least two cycles before its
push, and a restore reads only entries the bank holds, so no access comes
while the storage is gated. The completion queue, responses and the trap
sequence are never gated; ``idle_o`` is one of the quiesce sequencer's
drain conditions.
