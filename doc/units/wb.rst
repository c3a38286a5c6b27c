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
checkers ``ogv_wb_chk.sv`` and ``ogv_wb_scrub_chk.sv`` (the scrubber's
write-back) and ``ogv_wb_bind.sv`` (simulation only).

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
scrub_wr     ogv_vrf_wr_if.wb      scrubber write-back (lowest priority;
                                   no write event, no save)
bank_wr      ogv_vrf_bank_if.wb    ``[nbank]`` bank writes to ``ogv_vrf``
                                   (a restore write with ``rst`` and the
                                   marks to put back, ``rst_mark_we``,
                                   ``rst_mark``)
wr_evt       ogv_wr_evt_if.src     ``[nbank]`` write events (slot, par, tag)
                                   and the bank hold (``hold``)
hb           ogv_hb_if.wb          history buffer: ``save`` bit per queue
                                   index (in), saves pushed to commit (slot,
                                   tag, old word, ``push_we``, ``push_rep``;
                                   out), restore writes from commit (slot,
                                   word, ``rst_mark_we``, ``rst_mark``; in)
                                   and the VRF's marks before them
                                   (``rst_rep``; out)
flush_i      in                    ``ctl.flush``: nothing is granted or
                                   written (a writer's request may be up)
init_busy_o  out                   VRF clear after reset in progress
============ ===================== ============================================

Writers and arbitration
-----------------------

A writer's bank is the low bit of its slot, the bank word address the slot
bits above it. The writer list has two classes:

========= ======================= ==========================================
index     writer                  rule
========= ======================= ==========================================
0..nfma-1 FMA pipes               fixed latency, slot reserved at beat launch;
                                  granted in the cycle they present the beat
nfma      load data               arbitrated: granted when its bank has no
                                  fixed-latency write that cycle and the
                                  round robin reaches it; holds ``req`` and
                                  payload until gnt
nfma+1    divide unit             the same
nfma+2    misc and convert pipe   the same
========= ======================= ==========================================

Per bank, an ``ogv_arb_fixed`` grants the fixed-latency writer (at most one
per bank: the two FMA pipes write opposite banks by construction, equal
latency and opposite bank phases; the checker asserts that no two meet on a
bank and that one is never refused). When no fixed-latency writer writes the
bank, an ``ogv_arb_rr`` grants the arbitrated writers of that bank round
robin (its pointer moves past each grant). The list is a set of localparams
(``WR_FMA0``, ``NFIX``, ``WR_ARB0``, ``WR_LD``, ``WR_DIV``, ``WR_MISC``,
``NWR``, ``NARB``); ``ogv_pkg::WB_NARB`` (3) names the number of arbitrated
writers the wait bound counts, and the unit checks it against ``NARB`` at
elaboration. A unit whose writes are not reserved at launch (load data,
divide unit, misc and convert pipe) is an arbitrated writer and gets the
bounded wait; a unit with a fixed launch-to-write distance reserved at
launch would join the fixed-latency writers and obey the hold below.

Below the whole list is the scrubber's write-back (``scrub_wr``, register
file chapter, Scrubber), the lowest-priority writer. It is granted a bank
in a cycle in which no listed writer is granted that bank and no clear,
restore or flush is under way; it is not in the round robin. Its write
creates no write event (the scoreboard does not track it: the word's value
does not change) and saves nothing (``bank_wr.save`` stays low). Its lane
enables may narrow, and its request may be withdrawn, while it waits (the
scrubber drops the lanes that another writer wrote), so the hold-payload
rule of the arbitrated writers does not apply to it; its slot and data are
held. Its refused cycles count toward the bank's wait counter like an
arbitrated writer's (a cycle in which the scrubber or an arbitrated writer
requests the bank and neither is granted), so the hold drains FMA writes
out of the bank for it as well; an arbitrated writer's grant resets the
count, so the scrubber never delays an arbitrated writer and the bound
below is unchanged. The scrubber requests only after an error was found,
so an error-free scrub pass costs the FMA pipes nothing.

The history restore writer of a bank (``hb.rst_valid[b]``) is ahead of the
whole list: while it writes, no listed writer of that bank is granted (none
requests: the flush has stopped every writer before a restore starts, which
the checker asserts). A restore runs only in the trap sequence, when no
writer waits, so it is outside the bounded wait.

Bounded wait
------------

Every arbitrated writer that requests a bank write port is granted within a
bound, whatever the fixed-latency writers do:

- Per bank a counter (``wait_q``) counts the consecutive cycles in which an
  arbitrated writer requests the bank and none is granted. When it reaches
  ``WB_WAIT_LIMIT`` (``ogv_pkg``, 4), the registered ``wr_evt[bank].hold``
  rises in the next cycle and stays high until an arbitrated writer of the
  bank is granted (it falls in the cycle after that grant).
- While ``hold`` of a bank is high, issue launches no fixed-latency beat
  that writes the bank (FMA sequencer, launch condition 6 of the issue
  chapter; a forced later pass still runs). Every fixed-latency writer
  writes at most ``WB_HOLD_DRAIN`` (``ogv_pkg``, 14: the first pass of a
  lane-compare diagnosed FP16/BF16 beat to its write, FMA pipe chapter; a
  16-bit first pass writes after 10) cycles after its launch, so the bank
  has no fixed-latency write from ``WB_HOLD_DRAIN`` cycles after ``hold``
  rose.
- The arbitrated writers of the bank then share it round robin; the FMA
  beats that launch again once ``hold`` falls write at least
  ``FMA_WLAT`` (8) cycles later, so every waiting arbitrated writer gets its
  turn first.

Bound: an arbitrated writer that requests from cycle ``r`` is granted at the
latest in cycle ``r + WB_WAIT_BOUND`` with ``ogv_pkg::WB_WAIT_BOUND =
WB_WAIT_LIMIT + WB_HOLD_DRAIN + WB_NARB - 1`` = 20 (load data, divide unit,
misc and convert pipe: each refused at most 20 cycles in a row; 16 before
diagnosed FP16/BF16 beats were built: the bound follows the longest FMA
write distance, which the four-pass diagnostic raised from 10 to 14). A
writer added to the list keeps the bound only if it follows the same rule:
fixed-latency writers launch nothing into a held bank and write within
``WB_HOLD_DRAIN`` of their launch (``ogv_issue`` checks its FMA distances
against it at elaboration); arbitrated writers hold ``req`` and payload
until granted. The cost falls on the FMA pipes only when they keep a bank
busy for ``WB_WAIT_LIMIT`` cycles while an arbitrated writer waits for it.
The hold is per bank: FMA beats into the other bank keep launching.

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
bit), the VRF's injection XOR and the RAM write data.

Synthesis of the unit alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires): ``bash syn/run_synth.sh edge ogv_wb_syn``, through
the flat-port wrapper ``syn/wrap/ogv_wb_syn.sv`` (interfaces instantiated
inside, wires only; the writers flattened in the unit's order: FMA pipes,
load data, divide unit, misc and convert pipe). The SDC gives every port 20%
of the period, so a path from an input to an output has 1.5 ns. On the RTL
of commit 8c37353: 5,093 cells, 616.0 um2, setup WS +781.5 ps, TNS 0, hold WS
+49.9 ps. The worst path runs from an FMA pipe's write request (input at
500 ps) through the bank grant, the one-hot payload select and the SECDED
encoder to the bank write data (``bank_wdata_o``, 1,218.5 ps arrival against
2,000 ps required). No path fails.

With the scrubber's write-back as the lowest-priority writer (its request,
slot, data and lane enables as flat ports of the wrapper), the same run
(``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge
ogv_wb_syn``) on the RTL of commit 95d1bfe: 5,112 cells, 614.6 um2, setup
WS +836.0 ps, TNS 0, hold WS +49.9 ps. The worst path runs from a history
restore valid (``hb_rst_valid_i``, input at 500 ps) to the bank write data
(``bank_wdata_o``, 1,164.0 ps arrival against 2,000 ps required). No path
fails.

With the restore marks (``bank_wr.rst`` and one vector per lane from the
history buffer to the VRF, ``hb.push_we`` and ``hb.rst_rep`` as flat
ports of the wrapper), the same run on the RTL of commit 7a70dd6: 5,223
cells, 621.1 um2, setup WS +785.2 ps, TNS 0, hold WS +47.2 ps; the worst path runs from the load writer's request
(``wr_req_i``, input at 500 ps) through the grant, the payload select and
the encoder to ``bank_wdata_o`` (1,214.8 ps). The same run on the RTL of
commit 8ff7720, before them: 4,800 cells, 603.5 um2, +862.9 ps, hold
+47.2 ps (the RTL adds the eight ``push_we`` flops and wires). The new
paths in that netlist: ``hb.rst_valid`` to ``bank_wr.rst`` 239.9 ps, the
per-lane vector from ``hb`` to ``bank_wr`` and ``bank_wr.old_rep`` to
``hb.rst_rep`` 21.4 ps each (buffers), ``hb.push_we`` from its flops
99.4 ps. That vector is now two, ``hb.rst_mark_we`` to
``bank_wr.rst_mark_we`` and ``hb.rst_mark`` to ``bank_wr.rst_mark``, wires
of the same kind; no run has timed them.

The bank write together with the register file: ``bash syn/run_synth.sh
edge ogv_vrf_wb_syn``, through ``syn/wrap/ogv_vrf_wb_syn.sv`` (``ogv_wb``
and ``ogv_vrf`` connected by their bank write ports as in ``ogv_top``, every
other port flat, 20% of the period on each). On the RTL of commit 8c37353:
270,480 cells, 30,773.7 um2, setup WS +1,010.4 ps, TNS 0, hold WS +49.9 ps
(54 min wall on the loaded machine). The worst path runs from ``flush_i``
(input at 500 ps) through the grant to the write event (``wr_evt.slot``,
989.7 ps arrival against 2,000 ps required). Into the register arrays
(OpenSTA ``report_checks -from`` the writer, history and flush inputs
``-to [all_registers -data_pins]`` on the same netlist): from ``flush_i``
through the grant, the payload select, the encoder and the injection XOR to
a bank word (1,345.5 ps arrival, slack +1,146.0 ps); from the write data
1,072.6 ps (slack +1,408.0 ps). The writers' registers in front of the
request are outside this run (the 500 ps input budget stands for them).

Timing budget
~~~~~~~~~~~~~

Measured on the unit's netlist from the unit-by-unit synthesis of
``ogv_top`` (``syn/run_units.sh``; the unit as elaborated in the top level,
ports named ``<interface>.<signal>``) by ``bash syn/feedthrough.sh edge
safety`` (``make feedthrough``): ASAP7 slow corner, post-synthesis, no
wires, RTL of commit 6ab273f. Outputs, latest arrival after the clock edge
of paths from the unit's own registers (the arbiters' state, the wait
counters, the clear sequencer; main configuration / safety-monitor
configuration); the grant, bank write and write event also carry the
feed-throughs below, from the writers' registers:

=========================== =======================================================
output                      arrival
=========================== =======================================================
``wr_evt[*].valid``         561.4 / 485.6 ps
``wr_evt[*].slot``          597.5 / 497.2 ps
``wr_evt[*].par``           564.8 / 494.1 ps
``wr_evt[*].tag``           597.5 / 497.2 ps
``wr_evt[*].hold``          driven from a flop
``bank_wr[*].valid``        599.3 / 527.5 ps
``bank_wr[*].addr``         639.6 / 557.4 ps
``bank_wr[*].wdata``        705.4 / 659.7 ps
``bank_wr[*].lane_we``      577.7 / 527.6 ps
``bank_wr[*].save``         620.0 / 585.2 ps
``bank_wr[*].rst``          the feed-through from ``hb.rst_valid`` (not in that
                            netlist)
``bank_wr[*].rst_mark_we``, no register: the feed-through from ``hb.rst_mark_we``
``bank_wr[*].rst_mark``     and ``hb.rst_mark``
``fma_wr[*].gnt``           473.0 / 435.6 ps
``ld_wr.gnt``               540.3 / 483.3 ps
``div_wr.gnt``              535.2 / 485.4 ps
``misc_wr.gnt``             493.9 / 458.6 ps
``hb.push_valid``           driven from a flop
``hb.push_slot``            driven from a flop
``hb.push_tag``             driven from a flop
``hb.push_we``              driven from a flop
``hb.push_word``            no register: the feed-through from ``bank_wr[*].old_word``
``hb.push_rep``             no register: the feed-through from ``bank_wr[*].old_rep``
``hb.rst_rep``              no register: the feed-through from ``bank_wr[*].old_rep``
``init_busy_o``             driven from a flop
=========================== =======================================================

Feed-throughs (Timing above: everything is in the writer's request cycle).
Measured at most (main / safety-monitor configuration): request or slot to
a grant 480.9 / 393.7 ps, to the bank write 627.0 / 553.2 ps, to a write
event 508.0 / 401.0 ps; flush and restore valid to the bank write 615.3 /
541.2 ps; write data to the bank write data 371.8 / 354.0 ps. A writer that
drives ``req``, ``slot`` and its payload from flops keeps the rule's one
feed-through per path: its grant goes into its own flops, and the write
event into the issue unit's input register. The FMA pipes (C8 stage
record), the divide unit (its state register) and the misc and convert pipe
(its write register, entered after the write-time WAW/WAR check) drive
``req`` without a flush gate; this unit masks every request in a flush
cycle (``flush_i`` rows below), and their flush clears the request at the
end of that cycle.

.. feed-throughs: ogv_wb

=================== ====================== ====== ==================================
input               output                 budget reason
=================== ====================== ====== ==================================
``*.req``           ``*.gnt``              600    write grant in the writer's
                                                  request cycle: FMA writers always,
                                                  the others round robin per bank
``*.req``           bank_wr[*].*           800    the granted write reaches the bank
                                                  in its request cycle: grant,
                                                  one-hot payload select, SECDED
                                                  encode
``*.req``           wr_evt[*].*            700    the write event names the write
                                                  the bank performs in this cycle
``*.slot``          ``*.gnt``              600    the slot's low bit selects the
                                                  bank whose arbiter grants
``*.slot``          bank_wr[*].*           800    bank select and word address of
                                                  the granted write
``*.slot``          wr_evt[*].*            700    the slot of the write in its write
                                                  event
flush_i             ``*.gnt``              600    nothing is granted in a flush
                                                  cycle
flush_i             bank_wr[*].*           800    nothing is written in a flush
                                                  cycle (every request masked)
flush_i             wr_evt[*].*            700    no write event in a flush cycle
hb.rst_valid        ``*.gnt``              600    a history restore writes ahead of
                                                  every writer
hb.rst_valid        bank_wr[*].*           800    the restore word is written in its
                                                  cycle
hb.rst_valid        wr_evt[*].*            700    a restore has no write event
hb.rst_slot         bank_wr[*].addr        250    restore address, selected in the
                                                  restore cycle
hb.rst_word         bank_wr[*].wdata       250    restore word, written raw (encoder
                                                  bypassed)
hb.save             bank_wr[*].save        600    the save bit of the granted
                                                  writer's tag, looked up before
                                                  arbitration
``*.tag``           bank_wr[*].save        600    the tag indexes the save bits
``*.tag``           wr_evt[*].tag          250    the granted writer's tag in the
                                                  write event
``*.par``           wr_evt[*].par          250    the granted writer's generation
                                                  parity in the write event
``*.wdata``         bank_wr[*].wdata       500    payload select and SECDED encode
                                                  of the granted writer
``*.lane_we``       bank_wr[*].lane_we     250    lane enables of the granted writer
bank_wr[*].old_word hb.push_word           100    the raw old word that the VRF
                                                  returns in the cycle after a save
                                                  goes to commit in that cycle
                                                  (history push)
hb.rst_mark_we      bank_wr[*].rst_mark_we 100    the saving write's lane enables
                                                  of the restored entry (history
                                                  buffer flops, restore cycle):
                                                  the lanes whose VRF mark the
                                                  restore write puts back
hb.rst_mark         bank_wr[*].rst_mark    100    those lanes' marks at the save,
                                                  which the VRF's marks take
bank_wr[*].old_rep  hb.push_rep            100    the VRF's mark of the saved
                                                  word (lane words already reported
                                                  uncorrectable), returned with
                                                  ``old_word``, goes to commit with
                                                  it (history push)
bank_wr[*].old_rep  hb.rst_rep             100    the VRF's marks before a restore
                                                  write, returned the cycle after
                                                  it, go to the history buffer's
                                                  report decision
=================== ====================== ====== ==================================

The scrubber's write-back (``scrub_wr``) falls under the same rows: its
``req``, ``slot``, ``wdata`` and ``lane_we`` reach the bank write like
any writer's, and every listed writer's ``req`` and ``slot``, ``flush_i``
and ``hb.rst_valid`` reach ``scrub_wr.gnt`` (it is granted only when no
other writer is). The scrubber drives its request and payload from its
flops and takes ``scrub_wr.gnt`` into its own state register only (register
file chapter, Scrubber timing), so the paths through this unit keep one
feed-through.

History saves and restores
--------------------------

*Save.* Each listed writer's ``hb.save`` bit is looked up by the index of its
tag before arbitration; when bank ``b`` grants a writer whose bit is set, the
network raises ``bank_wr[b].save``: the VRF reads the word at the write
address on the bank's history read port in that cycle and returns the raw
stored word (check bits included, before the write) on
``bank_wr[b].old_word`` in the next cycle, with the VRF's mark of it
(``bank_wr[b].old_rep``: per lane word, written or not, a read that the VRF's
ECC report covers found it uncorrectable since it was last written; register
file chapter, Reported-since-written marks). The network registers slot and
tag of the write and, in that next cycle, pushes slot, tag, the write's lane
enables, raw word and mark to commit (``hb.push_valid[b]``,
``hb.push_we[b]`` registered with slot and tag from ``bank_wr[b].lane_we``,
``hb.push_rep[b]`` wired from ``bank_wr[b].old_rep``): at most one push per
bank per cycle, one cycle after the grant. The clear after reset and restore
writes save nothing.

*Restore.* ``hb.rst_valid[b]`` with ``hb.rst_slot[b]`` and ``hb.rst_word[b]``
(per lane 72 raw bits) writes that word to the bank unchanged: all lanes
enabled, the encoder bypassed, no write event (the scoreboard was reset by
the flush), no save. The write carries ``bank_wr[b].rst`` with
``bank_wr[b].rst_mark_we = hb.rst_mark_we[b]`` and ``bank_wr[b].rst_mark =
hb.rst_mark[b]`` (the restored entry's saving lane enables and its marks
at the save, from the history buffer's entry record): the VRF puts back
those marks on the lanes the saving write wrote and keeps the marks of the
others (register file chapter, Reported-since-written marks). The cycle
after, the VRF returns the marks before the write on
``bank_wr[b].old_rep``, wired to ``hb.rst_rep[b]`` for the history
buffer's report decision (commit chapter, History buffer: restore
report). ``old_rep`` serves the push and
the restore on one wire: no writer, and so no save, is granted from the
flush on, and a restore runs only after it.

Write events
------------

``wr_evt[b]`` is **combinational, in the write cycle**: valid with the slot,
generation parity and tag of the write that bank ``b`` performs in this
cycle. The scoreboard completes the slot's oldest unwritten generation from
it at the clock edge (its parity is the event's), so a consumer that sees
the flag from the next cycle on reads the new data. ``wr_evt[b].hold`` is
registered (see Bounded wait).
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
writers always granted outside a flush cycle, no grant during the clear, a
refused arbitrated writer (load data, divide, misc) holds ``req`` and its
whole payload when neither cycle is a flush cycle, no grant and no bank
write in a flush cycle (a writer's request may be up then: writers drive it
from their flops, without a flush gate), no request for a bank while a
history restore writes it, slots below NSLOT; a restore write (``rst``) is
a valid bank write of every lane with no save, and no push comes in the
cycle after it (``old_rep`` then carries the restore's marks); every push
comes in the cycle after its save and carries that write's lane enables.
Checks start after the first reset.

``ogv_wb_scrub_chk`` (bound into every ``ogv_wb``): the scrubber's write-back
is granted a bank only when it requests that bank, no listed writer is
granted the bank and no clear, restore or flush is under way, on at most one
bank per cycle, and its write makes no write event and no history save.
Checks are off in reset and the cycle after it.

``ogv_wb_wait_chk`` (``rtl/wb/wb_wait_chk.f``, bound by
``ogv_wb_wait_bind`` and listed in ``rtl/ogv_chk.f`` only): every arbitrated
writer is refused at most ``WB_WAIT_LIMIT + WB_HOLD_DRAIN + NARB - 1``
cycles in a row. The bound checkers of the divide unit and of the misc and
convert pipe assert the same bound (``ogv_pkg::WB_WAIT_BOUND``) for their
writers. The bound needs the issue logic to obey the hold, so it is
checked in the whole unit (top-level tests) and not in the register-file
bench, which drives the FMA write ports directly.

Verification
------------

Tested together with the register file by ``dv/tests/vrf/run.py`` (see the
register file chapter): every grant, bank write, write event and the clear
are checked against the rules above in both configurations.

At the top level every test writes through it, with ``ogv_wb_wait_chk``
bound. ``test_wb_wait`` (top level) issues four rounds of one LMUL-8 load
followed by 24 LMUL-8 vector-scalar MACCs alternating between two other
groups, which keep both FMA pipes writing both banks every cycle in the
main configuration while the load's data lands (the load is the oldest
instruction, so a completion queue of MACCs behind it keeps the pipes
busy). It checks that every load beat is written within the bound (14
refused cycles), that the hold was exercised (a load refused at least
``WB_WAIT_LIMIT`` cycles in a row, main configuration) and, through the
end-of-test register dump, the loaded and accumulated values. Measured with
``python dv/tests/top/run.py --config 0 --tests test_wb_wait``: 64 load
beats, longest wait 12 refused cycles; CONFIG 1: 0 (one pipe leaves every
other cycle of a bank free). On a copy of the RTL with the hold tied low the
same test measured a 153-cycle wait and failed.

``test_wb_wait_div_misc`` (top level) does the same for the divide and misc
writers: each of two rounds is an LMUL-8 FP32 DIV into group 24 followed by
24 LMUL-8 MACCs (the DIV is the oldest instruction, so the MACCs behind it
keep both pipes writing both banks while its first beats are written), then
4 MACCs, an LMUL-8 MVVV into group 24 and 20 MACCs (the MACCs ahead of it
already write both banks when its first beats are ready). It checks that
every divide and misc write is granted within the bound (20 refused
cycles; 16 when these figures were measured), that each of the two writers was refused at least
``WB_WAIT_LIMIT`` cycles in a row in the main configuration, and the values
through the responses and the register dump. Measured with ``python
dv/tests/top/run.py --config 0 --tests test_wb_wait_div_misc``: 32 divide
beats and 32 misc beats, longest wait 12 refused cycles for each; CONFIG 1:
0 for both. On a copy of the RTL with the FMA sequencers' hold check tied
off (``hold_good`` always true) the same run stopped on
``ogv_wb_wait_chk`` (the divide writer refused more than 16 cycles in a
row, the bound at that time).

A flush in the cycle a writer requests its write is tested at the top
level by ``test_flush_wr_fma``, ``test_flush_wr_misc``, ``test_flush_wr_div``
and ``test_flush_wr_load`` (one sweep per writer kind: FMA FP32 and FP16
beats, MIN and a convert, DIV and SQRT, unit-stride and strided loads),
``test_flush_wr_bp`` (the same kinds at random under AXI back-pressure and
random read latency) and ``test_flush_wr_chain`` (a trap on a chained load,
FMA and store while the store has read its first beat); the test plan gives
their cases. Each compares every register with the reference model after
every case and, from this chapter's and the commit chapter's rules, checks
on the writer ports, the bank writes and ``hb.rst_valid`` that nothing but
history restores is written and no writer is granted from the
``ctl.flush`` cycle to the TRAP response, and that each destination beat
is written at most once. A trap-first sweep places a writer's write in the
cycle before the flush (its save is pushed in the flush cycle) and cuts a
multi-beat writer's writes. The writers gate their requests with
``ctl.flush`` (Timing), so the network's own flush term on the bank
requests is not observable while they do. On a copy of the RTL of commit
fd61e68 whose history push is dropped in the flush cycle
(``hb.push_valid[b] = save_q && !flush_i``: the save of a write granted in
the cycle before the flush is lost), ``python dv/tests/top/run.py --config
1 --tests test_flush_wr_load,test_flush_wr_misc,test_flush_wr_fma,test_flush_wr_div``
failed all four tests on the register comparison, in the cases with a
writer write granted in the cycle before the flush (in the divide test
only those two, one per kind); no checker fired. On a copy without the
flush term of ``breq`` (the network's own refusal in the flush cycle),
``test_flush_wr_misc`` and ``test_flush_wr_load`` passed in that
configuration: every writer of that RTL withdraws its request in the flush
cycle itself, so the term has no effect there. On a copy whose misc pipe
does not empty its result queue at the flush, ``test_flush_wr_misc`` and
``test_flush_wr_bp`` stopped on the history buffer's checker (a push
during the restore: the queued beat was written after the flush; the misc
test in its first case); built without the bound checkers (``--filelist
rtl/ogv_top.f``), ``test_flush_wr_misc`` failed on the write watch (a misc
grant and bank write the cycle after the flush) and on the register
comparison, in 12 trap-first cases (6 MIN, 6 convert). On a copy built
the same way whose four writers no longer gate ``wr.req`` with the flush
(FMA pipe, misc pipe, divide unit, load write stage) and whose ``breq``
has no flush term, ``test_flush_wr_misc``, ``test_flush_wr_load``,
``test_flush_wr_fma`` and ``test_flush_wr_div`` failed on a grant in the
flush cycle (misc, load, FMA and divide writers), a bank write other than a
restore and the register comparison; the same copy with the ``breq`` flush
term kept was not run.

The register-file bench does not drive the hold into its FMA writers; its
load-against-FMA test covers the fixed-priority part (the load waits while
the FMA writes its bank and is granted in the first free cycle) with FMA
bursts of up to 12 cycles.

Limitations
-----------

- With several arbitrated writers, the bound counts cycles of one bank.
- The register file bench drives the FMA writers itself and does not follow
  the hold; the wait bound is asserted only at the top level.
