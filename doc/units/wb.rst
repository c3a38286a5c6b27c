Writeback network
=================

``ogv_wb`` (``rtl/wb/``) arbitrates the VRF write port of each bank among the
writers, SECDED-encodes every lane word on its way to the bank, reports every
performed write to the scoreboard, and clears the VRF after reset. The
forwarding buses of the pipes (``ogv_fwd_if``: ``fwd_early`` and
``fwd_final`` of every FMA pipe, ``fwd`` of the misc and convert pipe) run
from the pipes to the operand stages of every FMA pipe and to the LSU's
store-data reader (load-store unit chapter, Store-data forwarding) and do
not pass through this unit.

Files: ``rtl/wb/wb.f`` lists ``ogv_wb.sv`` (it needs ``rtl/vrf/vrf.f`` for
``ogv_vrf_pkg`` and ``ogv_vrf_bank_if``); ``rtl/wb/wb_chk.f`` lists the bound
checker ``ogv_wb_chk.sv`` and ``ogv_wb_bind.sv`` (simulation only).

Ports
-----

============ ===================== ============================================
port         type                  meaning
============ ===================== ============================================
clk, rst_ni  in                    clock, synchronous active-low reset
fma_wr       ogv_vrf_wr_if.wb      ``[nfma]`` FMA pipe writebacks
ld_wr        ogv_vrf_wr_if.wb      load data writes
div_wr       ogv_vrf_wr_if.wb      divide and square-root unit writes
misc_wr      ogv_vrf_wr_if.wb      misc and convert pipe writes
bank_wr      ogv_vrf_bank_if.wb    ``[nbank]`` bank writes to ``ogv_vrf``
wr_evt       ogv_wr_evt_if.src     ``[nbank]`` write events (slot, par, tag)
hb           ogv_hb_if.wb          history buffer: ``save`` bit per queue
                                   index (in), saves pushed to commit (out),
                                   restore writes from commit (in)
flush_i      in                    ``ctl.flush``: every writer withdraws its
                                   request; nothing is granted
init_busy_o  out                   VRF clear after reset in progress
fma_hold_o   out                   a variable-latency writer waits past
                                   ``WB_HOLD_WAIT``: FMA launches stop
                                   (registered, to issue)
============ ===================== ============================================

Writers and arbitration
-----------------------

A writer's bank is the low bit of its slot, the bank word address the slot
bits above it. Per bank, one writer among those requesting that bank is
granted: the FMA pipes first (an ``ogv_arb_fixed`` over them; at most one
requests a bank), then, in a cycle without an FMA write on the bank, the
variable-latency writers round-robin (an ``ogv_arb_rr`` whose pointer moves
past every granted writer):

========= ======================= ==========================================
index     writer                  rule
========= ======================= ==========================================
0..nfma-1 FMA pipes               fixed latency, slot reserved at beat launch;
                                  granted in the cycle they present the beat
nfma      load data               variable latency: granted when its bank has
                                  no FMA write that cycle and the
                                  round-robin reaches it; holds ``req`` and
                                  payload until gnt
nfma+1    divide unit             the same
nfma+2    misc and convert pipe   the same
========= ======================= ==========================================

The list is a set of localparams (``WR_FMA0``, ``WR_LD``, ``WR_DIV``,
``WR_MISC``, ``WR_VAR0`` the first variable-latency writer, ``NVAR`` their
number, ``NWR``) so that further writers take their place in it;
``ogv_vrf_pkg::WB_NVAR`` (3) names the number of variable-latency writers
the wait bound counts, and the unit checks it against ``NVAR`` at
elaboration. The history restore writer of a
bank (``hb.rst_valid[b]``) is ahead of the whole list: while it writes, no
listed writer of that bank is granted (none requests: the flush has stopped
every writer before a restore starts, which the checker asserts); a restore
runs only in the trap sequence, when no writer waits, so it is outside the
bounded wait. The two FMA pipes write
opposite banks by construction (equal latency, opposite bank phases); the
checker asserts that no two FMA writers meet on a bank and that an FMA
writer is never refused.

Bounded wait
------------

FMA writes cannot be refused (their slot was reserved at beat launch), so a
variable-latency writer could otherwise wait as long as the pipes write its
bank every cycle. The network bounds the wait with the FMA launches:

- Per variable-latency writer a counter holds the number of consecutive
  cycles it has been refused (reset by a grant or when it stops requesting;
  the clear after reset does not count).
- In a cycle in which a writer is refused for the ``WB_HOLD_WAIT``-th time
  (``ogv_vrf_pkg::WB_HOLD_WAIT`` = 16) ``fma_hold_o`` is set for the next
  cycle; it stays high as long as some writer has waited that long and is
  still refused.
- While ``fma_hold_o`` is high no FMA sequencer launches a new step (issue
  chapter); the beats already launched write within ``WB_FMA_DRAIN`` (10)
  cycles of their launch (the 16-bit first pass to its beat's write, the
  longest distance; the top level checks ``ogv_issue_pkg`` against it at
  elaboration), after which the bank has no FMA write and the round-robin
  grants the writer after at most ``WB_NVAR - 1`` other variable writers.

A variable-latency writer is therefore granted within
``WB_WAIT_BOUND = WB_HOLD_WAIT + WB_FMA_DRAIN + WB_NVAR`` = 29 cycles of its
first request cycle. The rule costs FMA throughput only when a variable
writer has already waited 16 cycles; an FMA kernel alone never raises it.
The bound checkers of the divide unit and of the misc and convert pipe
assert the bound for their writers at the top level; this unit's checker
asserts that ``fma_hold_o`` follows the waits exactly.

A writer's lane words are whole 64-bit words: a writer that owns only part of
a lane word (tail elements past VL) has merged it with the old value before
presenting it; ``lane_we`` selects the lane words written.

Timing
------

Everything is in the writer's request cycle: ``gnt``, the bank write
(``bank_wr``: valid, word address, per-lane encoded words and write enables)
and the write event. The RAM is written at the end of that cycle, so a read
requested in the next cycle returns the new data, and a read in the same
cycle returns the old data. The path is writer register, grant, one-hot
payload select, SECDED encode (an XOR tree of at most 27 inputs per check
bit), the VRF's injection XOR and the RAM write data: well within the
400 MHz cycle.

History saves and restores
--------------------------

*Save.* Each listed writer's ``hb.save`` bit is looked up by the index of its
tag before arbitration; when bank ``b`` grants a writer whose bit is set, the
network raises ``bank_wr[b].save``: the VRF reads the word at the write
address on the bank's history read port in that cycle and returns the raw
stored word (check bits included, before the write) on
``bank_wr[b].old_word`` in the next cycle. The network registers slot and tag
of the write and, in that next cycle, pushes slot, tag and raw word to commit
(``hb.push_valid[b]``): at most one push per bank per cycle, one cycle after
the grant. The clear after reset and restore writes save nothing.

*Restore.* ``hb.rst_valid[b]`` with ``hb.rst_slot[b]`` and ``hb.rst_word[b]``
(per lane 72 raw bits) writes that word to the bank unchanged: all lanes
enabled, the encoder bypassed, no write event (the scoreboard was reset by
the flush), no save.

Write events
------------

``wr_evt[b]`` is **combinational, in the write cycle**: valid with the slot,
generation parity and tag of the write that bank ``b`` performs in this
cycle. The scoreboard sets ``written[slot][par]`` from it at the clock edge,
so a consumer that sees the flag from the next cycle on reads the new data.
The clear after reset produces no write events.

Clear after reset
-----------------

After reset a sequencer (``INIT_CLEAR`` then ``INIT_DONE``) writes word
addresses 0 to ``NSLOT/2 - 1`` in both banks in parallel, all lanes enabled,
with zero data and the check bits the encoder computes for zero: NSLOT/2
cycles (32 in both shipped configurations), counted from the cycle in which
reset is released. ``init_busy_o`` is high until the last word is written;
meanwhile no writer is granted and no write event is produced (the issue
logic issues nothing while it is high, so no FMA writer can be present; the
checker asserts that). A held load request is granted in the first cycle
after the clear.

Checker
-------

``ogv_wb_chk`` (bound into every ``ogv_wb``): per bank at most one grant
(one-hot), grants only to requesters, no two FMA writers on one bank, FMA
writers always granted, no grant during the clear, a refused
variable-latency writer holds ``req`` and its whole payload unless the next
cycle is a flush cycle (the flush withdraws it), no writer request in a flush
cycle, none for a bank while a history restore writes it, slots below NSLOT,
``fma_hold_o`` high exactly in the cycle after a cycle in which a variable
writer was refused for at least the ``WB_HOLD_WAIT``-th consecutive time.
Checks start after the first reset.

Verification
------------

Tested together with the register file by ``dv/tests/vrf/run.py`` (see the
register file chapter): every grant, bank write, write event and the clear
are checked against the rules above in both configurations.

At the top level every test writes through it. In the FP32 axpy
(``test_perf_axpy``, 0.491 of R beats busy; command and analysis in the
load-store unit chapter, Throughput) the load writes wait only in the cycles
in which an FMA pipe writes the same bank; the figure is bounded by issue
(scoreboard generations), not by this arbitration.

Limitations
-----------

- The register file bench drives the FMA writers itself and does not follow
  ``fma_hold_o``; the wait bound is asserted only at the top level, and no
  top-level test yet makes a variable writer wait long enough to raise the
  hold (see the README's known-issues list).
