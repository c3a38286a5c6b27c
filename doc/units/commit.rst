Commit unit
===========

``ogv_commit`` (``rtl/commit/``) holds the completion queue in program order,
records completion reports, retires the head in order at most once per cycle,
keeps the accrued flags and the trapped state, takes traps and machine checks,
writes the response stream and merges the asynchronous BUS_ERROR reports into
it.

Files: ``rtl/commit/commit.f`` lists ``ogv_commit_pkg.sv`` (entry fields,
entry kinds, response packing), ``ogv_commit_cq.sv`` (queue storage) and
``ogv_commit.sv`` (the unit). It needs ``rtl/pkg`` and ``ogv_fifo`` from
``rtl/common/common.f``. ``rtl/commit/commit_chk.f`` lists the bound checker
``ogv_commit_chk.sv`` (with its ``bind`` statement; simulation only).

Ports
-----

============ ====================== ===========================================
port         type                   meaning
============ ====================== ===========================================
clk, rst_ni  in                     clock, synchronous active-low reset
alloc        ogv_alloc_if.commit    allocation from issue
cpl          ogv_cpl_if.commit      ``[nfma+3]`` reports: 0..nfma-1 FMA pipes,
                                    nfma load, nfma+1 store, nfma+2 divide
buserr       ogv_buserr_if.dst      write-response errors of committed stores
ctl          ogv_ctl_if.commit      commit broadcast; ``lsu_wr_idle`` in
m_rsp        ogv_axis_if.src        128-bit responses, TLAST on every beat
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
not full (state only) and ``alloc.tag`` is the tail tag; the uop allocated
must carry that tag.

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
- for a trap or machine check: the history-buffer restore is done (see
  Rollback).

At most one entry retires per cycle. What a retirement does:

============== ===============================================================
outcome        action
============== ===============================================================
OK             response unless SUPP; ``commit_valid`` with the tag; flags OR
               into the accrued flags (CLRFLAGS: cleared); CLRTRAP clears the
               trapped state; configuration commands pulse ``vcfg_valid``
               with the configuration they carry
TRAP, MCHECK   response (cause, elem, flags); ``flush``; trapped state set;
               every other entry in the queue, and every entry allocated in
               this cycle or the flush cycle, is marked flushed
flushed        FLUSHED response (flags, cause, elem, result zero)
============== ===============================================================

A trap is an entry with the trap or mcheck bit (from its report, or ST_TRAP
at allocation for an illegal command); MCHECK takes precedence when both are
set. ``commit_valid`` is given for OK retirements only: a trapping store must
not be released to AXI, and a flushed entry did not commit. Every retirement
pulses ``perf_cmd_o``, and ``done_evt_o`` when the entry has IRQ set, whatever
the status.

Response result: SETVL the granted VL, GETFLAGS the accrued flags of all older
committed commands, other OK entries the result of their report (MVFS), zero
otherwise. FLUSHED responses carry zero flags, cause, element and result.

The broadcast is registered: ``ctl.commit_valid``, ``commit_tag``, ``flush``,
``vcfg_valid`` and ``vcfg`` follow the retiring cycle by one cycle, and
``ctl.trapped`` changes one cycle after the retirement that sets or clears it.
``ctl.cq_busy`` is "queue not empty". Because the flush pulse comes one cycle
after the trap retires, entries allocated in the trap cycle and in the flush
cycle are flushed by commit; issue must not drop a uop it took before the
flush without allocating it (every command owes a response). After the
flush the front end marks new commands FLUSHED until CLRTRAP.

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

Rollback
--------

The history buffer is not built yet: a trap does not restore the destinations
of the trapping and younger instructions (known issue). The hook is the
``rollback_done`` condition in ``ogv_commit``: the trap sequence (TRAP or
MCHECK response, flush, trapped state) waits for it; it is tied high until
the history buffer drives it when its youngest-first restore is complete.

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
again; the guard length is passed to the checker from ``ogv_commit``). The
common FIFO checker binds to the response FIFO.

Verification
------------

``dv/tests/commit/run.py`` builds the harness ``ogv_commit_tb`` for both
configurations with assertions on and random initial state. One clocked loop
plays issue (allocations, FLUSHED after a flush until a CLRTRAP), the units
(reports after random delays, none after a flush), the LSU (write completion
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
