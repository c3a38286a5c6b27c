Vector register file
====================

``ogv_vrf`` (``rtl/vrf/``) holds the 32 vector registers, corrects and checks
every read with a (72,64) SECDED code, routes the FMA operand ports to the
banks, arbitrates the shared read port of each bank, reports ECC errors to the
safety manager and applies injected ECC errors. Writes reach it already
arbitrated and encoded from the writeback network (``ogv_wb``, see the
writeback chapter) through one ``ogv_vrf_bank_if`` per bank.

Files: ``rtl/vrf/vrf.f`` lists ``ogv_vrf_pkg.sv`` (definitions),
``ogv_vrf_bank_if.sv`` (bank write interface), ``ogv_vrf_bank.sv`` (one bank
of all lanes with its decoders),
``ogv_vrf_scrub.sv`` (the scrubber, instantiated in the unit),
``ogv_vrf_ue_mark.sv`` (one bank's reported-since-written marks, one
instance per bank), ``ogv_vrf_ue_report.sv`` (the ECC_UE report: per-tag
record and report count) and ``ogv_vrf.sv`` (the unit);
``rtl/vrf/vrf_chk.f`` lists the bound checkers ``ogv_vrf_chk.sv``,
``ogv_vrf_scrub_chk.sv``, ``ogv_vrf_ue_mark_chk.sv`` and
``ogv_vrf_ue_report_chk.sv`` and their bind statement ``ogv_vrf_bind.sv``
(simulation only). The scrubber's register interface
``ogv_scrub_if`` is in ``rtl/pkg/``.

Organisation
------------

A register is ``BPR = VLEN / (64 x NLANES)`` beats; register beat (slot)
``s = reg x BPR + beat``, ``NSLOT = 32 x BPR``. Slots are interleaved over
two banks by the low slot bit: bank ``s % 2``, word address ``s / 2`` (the
slot bits above bit 0). Because BPR is even, beat ``b`` of every register is
in bank ``b % 2``; the issue logic gives the two FMA pipes opposite bank
phases, so the pipes never meet on a bank.

Each bank is, per lane, one ``ogv_ram_1wnr`` of ``NSLOT / 2`` words of 72 bits
(data in bits 63..0, check bits in 71..64, ``ogv_vrf_pkg::word_t``) with
``NREAD = nread_fma + 1 = 4`` decoded read ports and one history read port
(five RAM read ports), written together with the lane's write enable.

The history read port serves only the history buffer: the writeback network
raises ``bank_wr[b].save`` with a write that must save the old word, the
port reads the write address in that cycle (so it returns the word before
the write) and ``bank_wr[b].old_word`` carries the raw 72-bit lane words in
the next cycle, with no decode and no ECC report (an error in a saved word is
found when it is restored), and ``bank_wr[b].old_rep`` the mark of each of
those lane words (Reported-since-written marks). It costs the FMA pipes none of their operand
ports. In the edge-inference configuration it is one more read multiplexer
on the flop array; in the safety-monitor configuration one more 1R1W macro
copy per bank (five copies written together instead of four).

============================== ================== =====================
                               Edge inference     Safety monitor
============================== ================== =====================
lanes, beat width              4, 256 bits        1, 64 bits
slots (NSLOT), words per bank  64, 32             64, 32
RAMs (banks x lanes)           8                  2
RAM shape                      72 x 32, 5 read    72 x 32, 5 read
mapping                        flop array         forced macros: per
                               (2,304 bits each)  read-port copy two
                                                  ``fakeregfile_32x46``
                                                  side by side; 20 macros
storage                        18,432 bits        4,608 bits (x5 copies)
============================== ================== =====================

The RAM wrapper decides the mapping (``FORCE_MACRO = CFG.force_macro``): a
flop array with five read multiplexers, or five 1R1W macro copies written
together.

Ports
-----

============= ====================== ==========================================
port          type                   meaning
============= ====================== ==========================================
clk, rst_ni   in                     clock, synchronous active-low reset
fma_rd        ogv_vrf_rd_if.vrf      ``[nfma x 3]``; pipe p operand k at 3p+k
                                     (k: 0 vs1, 1 vs2, 2 vd old value);
                                     requested by the issue unit at the
                                     launch, read data to FMA pipe p
sh_rd         ogv_vrf_rd_if.vrf      ``[NSH = 4]``: 0 store data, 1 load merge,
                                     2 divide, 3 misc; every read port carries
                                     the reader's completion-queue ``tag`` and
                                     ``orphan`` (ECC section)
alloc         ogv_alloc_if.mon       completion-queue allocations (``valid &&
                                     ready``, ``tag``): clear the tag's ECC_UE
                                     record
bank_wr       ogv_vrf_bank_if.vrf    ``[nbank]`` bank writes from ``ogv_wb``;
                                     a save's old word and its mark back, a
                                     restore write's saved marks (``rst``,
                                     ``rst_mark_we``, ``rst_mark``) in and
                                     its old marks back
ecc_ce        ogv_fault_if.src       corrected error seen on a granted read
ecc_ue        ogv_fault_if.src       uncorrectable error: an instruction's
                                     first, a walk read's, a history
                                     restore's; one report each
hb_ue         ogv_fault_if.dst       uncorrectable word found by a history
                                     restore (from commit), merged into ecc_ue
inj_i         ogv_vrf_pkg::vrf_inj_t ECC error injection request
inj_applied_o out                    pulse: the armed injection was written
scrub_wr      ogv_vrf_wr_if.client   scrubber write-back to ``ogv_wb`` (the
                                     lowest-priority writer; Scrubber)
scrub         ogv_scrub_if.vrf       applied scrubber configuration (enable,
                                     interval) in, scrubber status out
scrub_pause_i in                     no scrub read starts (the VRF clear
                                     after reset; a quiesce request)
scrub_idle_o  out                    no scrub read requested or in flight and
                                     no scrub write-back requested
============= ====================== ==========================================

``inj_applied_o`` is an addition to the unit's published port list: the
status pulse that says an injection was applied.

Read-port budget
----------------

Per bank: three FMA ports (one per operand) for the pipe in that bank's phase
and one shared port.

- FMA port ``fma_rd[3p+k]`` goes to port ``k`` of the bank of its slot and is
  granted whenever it requests (``gnt = req``). Its request and slot come
  from the issue unit in the launch cycle of pipe ``p``'s step (issue
  chapter); the read data, ``ce`` and ``ue`` go to pipe ``p`` the cycle
  after. The request ends in this unit's read-port registers (the RAM read
  address and the registered request that qualifies ``ce`` and ``ue``), so
  the FMA read launch has the issue unit as its only feed-through. The issue logic guarantees
  that a bank's port ``k`` has at most one pipe in a cycle; the checker
  asserts exactly that condition (per bank and port index), which also
  admits a single pipe whose operands sit in different banks (a widening
  beat reads a source half-beat and a destination beat of another index).
  With one pipe there is no conflict at all.
- Shared port: per bank, an ``ogv_arb_rr`` over the shared clients whose slot
  is in that bank; the grant is in the request cycle and the pointer moves
  past every granted client, so a client that holds its request is granted
  within ``NSH`` cycles. The clients drive ``req``, ``slot``, ``tag`` and
  ``orphan`` from their own registers and hold ``req``, ``slot`` and
  ``tag`` until ``gnt`` (architecture chapter, Timing between units;
  ``orphan`` may rise while the request is held, never fall); the arbiter grants from them and its pointer in the same
  cycle, the one combinational path through the register file from a
  client's request to its grant (Timing budget). A client uses the grant
  only into its own registers (its next request, its state, its read event
  of the next cycle), so no path goes from one client through the arbiter
  into another unit's decision in the same cycle. Clients on different banks are granted in the same
  cycle. The client count ``ogv_vrf_pkg::NSH`` (4) and the client indices
  (``SH_STORE`` store data, ``SH_LOAD`` load merge, ``SH_DIV`` divide
  operands and old values, ``SH_MISC`` misc and convert pipe operands and
  tail merge) are in the package so that index-vector clients can be added
  by extending the list.
- The scrubber is not in the round robin: it reads a bank's shared port in a
  cycle in which no shared client requests that bank, and after a bounded
  wait it takes one cycle from them (Scrubber, Read). A shared client that
  holds its request is therefore granted within ``SH_WAIT_BOUND = NSH + 1``
  cycles (``ogv_vrf_pkg``; ``NSH`` without the scrubber).

Timing
------

====== ====================================================================
cycle  event
====== ====================================================================
C0     request: ``req``/``slot``/``tag``/``orphan``; ``gnt`` (FMA: always;
       shared: arbitrated); the bank port is read (RAM address, tag and
       orphan bit registered per bank port)
C1     RAM data out, SECDED decode per lane word, ``rdata`` (corrected),
       ``ce``, ``ue`` valid for the request of C0; the client registers it;
       the ECC_UE new-report flags, record and marks are set
C2     ``ecc_ce`` / ``ecc_ue`` report (registered) for errors seen in C1;
       further new ECC_UE reports of that C1 leave in C3, C4, ... (counted)
====== ====================================================================

A read in C0 returns every write of earlier cycles; a write in C0 itself is
not seen (RAM behaviour of ``ogv_ram_1wnr``). ``rdata`` holds until the port's
next read; ``ce`` and ``ue`` are qualified by the registered grant, so they
are zero the cycle after a cycle without a read. Decode is combinational on
the RAM output (one 2:1 bank select in front): the decoder's XOR tree and the
correction fit the C1 cycle together with the client's operand register.

Synthesis of the unit alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires): ``bash syn/run_synth.sh edge ogv_vrf_syn``,
through the flat-port wrapper ``syn/wrap/ogv_vrf_syn.sv`` (interfaces
instantiated inside, wires only). The banks are flop arrays in this
configuration (32 words of 72 bits per lane and bank, 2,304 bits), each
with five read multiplexers (three FMA ports, the shared port, the history
port). The SDC gives every port 20% of the period, so a path from a
register to an output or from an input to a register has 2.0 ns. On the RTL
of commit 8c37353: 262,917 cells, 30,061.6 um2, setup WS +1,068.3 ps, TNS 0,
hold WS +48.5 ps (43 min wall on the loaded machine). Worst paths, read
with OpenSTA on the same netlist:

- register to output: a read port's data register through the SECDED
  decoder and the bank select to a shared port's ``ce`` (931.7 ps arrival
  against 2,000 ps required); the corrected read data (``rdata``) arrive at
  763.8 ps;
- input to register: the bank write address (``bank_wr.addr``, input at
  500 ps) to the history port's read register (1,004.9 ps arrival, slack
  +1,471.7 ps); the write data and enables into the arrays are below that;
- input to output: a shared client's request through the bank's
  round-robin arbiter to its ``gnt`` (817.3 ps arrival, slack +1,182.7 ps);
- register to register: the read ports' ``ce`` through the lowest-lane pick
  into the fault report's lane register (1,029.0 ps arrival, slack
  +1,463.9 ps).

No path fails. The bank write from the writeback network's inputs into
the arrays is timed with both units together (``bash syn/run_synth.sh edge
ogv_vrf_wb_syn``; writeback network chapter, Timing: slack +1,146.0 ps into
a bank word). The FMA operand stage behind the read data is timed in no
unit run with the register file. The macro-backed banks of the
safety-monitor configuration are not part of this run.

Timing budget
~~~~~~~~~~~~~

Outputs of ``ogv_vrf`` (ports as named at the unit's flat-port netlist
boundary), with their latest arrival after the clock edge in the unit run
above (RTL of commit 8c37353; see the note below the tables):

========================= ===================================================
output                    timing
========================= ===================================================
``fma_rd[*].gnt``         feed-through of ``fma_rd[*].req`` (below)
``fma_rd[*].rdata``       at most 763.8 ps (the worst corrected data of any
                          port): RAM read register, bank select, SECDED
                          correction
``fma_rd[*].ce``,         at most 931.7 ps (the worst of any port): the same
``fma_rd[*].ue``          path into the syndrome decode, qualified by the
                          registered grant
``sh_rd[*].gnt``          feed-through of ``sh_rd[*].req`` and
                          ``sh_rd[*].slot`` (below)
``sh_rd[*].rdata``        763.8 ps, as ``fma_rd[*].rdata``
``sh_rd[*].ce``,          931.7 ps (the worst output of the unit)
``sh_rd[*].ue``
``bank_wr[*].old_word``   the history port's RAM read register through its
                          read multiplexer, without a decoder (not measured
                          on its own; a part of the ``rdata`` path)
``bank_wr[*].old_rep``    a flop per lane ORed with the read ports' ``ue``
                          of that cycle, each gated by a compare of two
                          registered word addresses: the ``ue`` path plus
                          an AND and a five-input OR (by the RTL, not
                          measured on a netlist)
``ecc_ce.valid``,         driven from a flop
``ecc_ue.valid``
``ecc_ce.info``,          driven from flops (the lane and ``sub``; the other
``ecc_ue.info``           fields are constants)
``inj_applied_o``         driven from a flop
``scrub_wr.*``            driven from the scrubber's flops (request, slot,
                          data, lane enables; ``par`` and ``tag`` constant)
``scrub.status``          driven from the scrubber's flops
``scrub_idle_o``          the scrubber's state register (one compare)
========================= ===================================================

The feed-throughs (every combinational path from an input to an output, by
the RTL; the shared port's delay as OpenSTA reported it):

.. feed-throughs: ogv_vrf

============= ============= ====== ===========================================
input         output        budget reason
============= ============= ====== ===========================================
fma_rd[*].req fma_rd[*].gnt 100    an FMA port is granted whenever it requests
                                   (gnt = req, a wire); the issue bank phase
                                   keeps pipes apart, and the requester (the
                                   issue unit) uses the grant in no logic
sh_rd[*].req  sh_rd[*].gnt  600    shared-port arbiter grants in the cycle of
                                   the client's registered request (round
                                   robin per bank)
sh_rd[*].slot sh_rd[*].gnt  600    the slot's bank bit selects the bank whose
                                   arbiter sees the registered request
============= ============= ====== ===========================================

Measured on the netlist of commit 8c37353: a shared client's request to its
grant 317.3 ps (817.3 ps arrival with the input at 500 ps); the slot's bank
bit takes the same arbiter path; the FMA grant is a wire. A client's
registered request (a flop of the client) goes through this feed-through and
back into the client's own registers only (Read-port budget; the misc and
divide chapters, and the load-store unit's chapter for its readers), so no
flop-to-flop path holds a second feed-through on it.

The figures above are those of the RTL of commit 8c37353. The register
file has since gained the scrubber (Scrubber timing), the read tags and
orphan bits, the ECC_UE report of ``ogv_vrf_ue_report`` and the restore
marks (ECC, Report timing; Reported-since-written marks); no unit run has
timed them. The new inputs add no feed-through: ``tag`` and ``orphan`` end
in the bank ports' registers, ``alloc`` in the reported bits, ``rst``,
``rst_mark_we`` and ``rst_mark`` in the marks. A run,
``TMPDIR=/tmp nice -n 10 env NUM_CORES=1 bash syn/run_synth.sh edge
ogv_vrf_syn`` on the RTL of commit 28ae3e1 (the design of 8c37353), was
stopped unfinished after 52 minutes in ABC's mapping on the loaded machine,
to leave the cores to the divide unit's and the misc pipe's runs; it gave no
figure. ``syn/feedthrough.sh`` has not been
run on the unit's netlist here (it lands separately); the table is written
from the RTL and the figure above.

ECC
---

The code is the common cells' (72,64) odd-weight-column (Hsiao) SECDED code
(``ogv_secded_enc`` in the writeback network, ``ogv_secded_dec`` here, one per
bank read port and lane: 32 decoders in the edge-inference configuration, 8
in the safety-monitor one). A single-bit error, in a data or a check bit, is
corrected in ``rdata`` and flagged in ``ce`` for that lane; a double-bit error
is flagged in ``ue`` and the data passes uncorrected. With the scrubber
disabled the stored word is not rewritten: every read of it reports again
until it is written. With the scrubber enabled, a corrected word is written
back (Scrubber below).

Fault reports, corrected errors (``ecc_ce``, ``FSRC_ECC_CE``): one per
cycle, registered (C2), when any bank read port that was read in C0
returned a corrected lane word (except one of a pending slot, Scrubber);
``info.lane`` is the lowest such lane among all ports that cycle, ``sub`` is
1 when the walk read is the only contributor, ``pipe`` and ``block`` are
zero. Only reads that were granted are reported; lanes past VL of a tail
beat are reported like any other (the word is read whole).

Fault reports, uncorrectable errors (``ecc_ue``, ``FSRC_ECC_UE``): every
machine check is reported once (programming model, Machine checks).

- One report per reading instruction. A read belongs to the instruction
  whose completion-queue tag its client drives on ``ogv_vrf_rd_if.tag``
  with the request. Per completion-queue index (``CFG.cq_depth`` entries,
  index ``tag.idx`` modulo the depth) the unit keeps a *reported* bit:
  cleared at the end of a cycle that allocates that index (``alloc.valid &&
  alloc.ready``, ``alloc.tag``), set at the end of the data cycle (C1) of a
  read of that tag that is not orphaned and returns an uncorrectable lane
  word; an allocation and a set of one index in one cycle leave it clear.
  The reads of a tag whose bit is clear in their C1 make one new report
  together, whatever their ports, lanes and words; every later read of the
  tag (the same word again, another word or beat, another port, a merge or
  old-value read, a second pass) makes none until the index is allocated
  again. Another instruction that reads the damaged word later is a machine
  check of its own and is reported.
- Orphaned reads report nothing. A shared-port request that its client
  still holds after its instruction was flushed carries ``orphan = 1``
  from the cycle after the flush until its grant: its errors make no
  report, set no reported bit and no mark. A read granted in the flush
  cycle is not orphaned. FMA ports drive ``orphan = 0``.
- A scrubber walk read that returns an uncorrectable lane word is one
  report (Scrubber, Reporting), and so is a history restore's report
  (``hb_ue``, commit chapter, History buffer: restore).
- Reports are counted. A C1 with ``n`` new reports raises ``ecc_ue.valid``
  in C2 and adds ``n - 1`` to a pending count; a cycle without a new report
  and with a pending report raises it and takes one off. New reports never
  wait behind pending ones, so an instruction's first report always leaves
  in C2. ``info.lane`` is the lowest uncorrectable lane among the sources of
  that C1's new reports (the reads of the reporting tags, the walk read, the
  restore's lane), ``info.sub`` is 1 when the walk read is the only source,
  ``pipe`` and ``block`` are zero; a pending report repeats the info of the
  last cycle that had new reports.
- The count has ``PEND_W = clog2(cq_depth + NSRC + 1)`` bits, with ``NSRC
  = NBANK x NREAD + 2 = 10`` sources (the eight bank read ports, the walk
  read, the restore): 5 bits (up to 31) in the edge-inference configuration,
  4 (up to 15) in the safety-monitor one. It holds one report per
  completion-queue entry (each instruction reports once between two
  allocations of its tag) plus one cycle in which every source reports
  (the ports of one FMA pipe read for one instruction and a bank's shared
  port serves one client or the scrubber, so a cycle brings at most
  ``nfma + NBANK + 1`` in practice). It saturates at its maximum;
  ``ogv_vrf_ue_report_chk`` asserts that it never reaches it.

Report timing: the tag index and the orphan bit are registered per bank
read port with the read address (those of the shared port follow the
client granted on it), so C1 starts with the early terms ready: per port
*live* (an instruction read, not orphaned) and *eligible* (live, and the
reported bit selected by the registered index clear), and per pair of
ports "the lower one is eligible with the same tag". After the decoders'
late ``ue``: the OR of a port's lanes, an AND with the early terms and an
OR over the eight ports into the ``valid`` flop; the new-report flag per
port (one more AND-OR over the lower ports); the reported bits' sets (the
port's decoded index ANDed, ORed over the ports); the lanes of the eligible
ports, ORed, through a priority chain of ``NLANES`` into the lane flop. The
count (a 10-input population count, an add and the saturation) runs in C2
from the flags' flops, away from the decode path; ``valid`` for C2 is
registered in C1 from "a new report now" OR "the count after this cycle's
update is non-zero" (the latter from flops). The ECC_UE report lanes and
the marks' sets come from one per-port lane vector (``ue_rep``: the
decoder's ``ue`` of a live read or a walk read). Not timed on a netlist.

Cost of the ECC_UE report (flops; the valid, lane and ``sub`` flops were
there before):

================================ ============== ===============
                                 Edge inference Safety monitor
================================ ============== ===============
tag index and orphan bit per     8 x (4 + 1)    8 x (2 + 1)
bank read port                   = 40           = 24
reported bits (``cq_depth``)     16             4
new-report flags                 10             10
pending count                    5              4
added                            71             42
valid, lane, ``sub``             1 + 2 + 1 = 4  1 + 1 + 1 = 3
total                            75             45
================================ ============== ===============

Reported-since-written marks
----------------------------

Every bank keeps one mark per word and lane (``ogv_vrf_ue_mark``): the lane
word's error has been reported (``ecc_ue``) since the word was last
written. The history buffer takes the mark of a saved word with it
(``bank_wr[b].old_rep`` after the save, ``hb.push_rep``) and the mark of
the word a restore write writes back (``old_rep`` after the restore write,
``hb.rst_rep``), so that a restore does not report that upset a second time
(commit chapter, History buffer: restore). The reads that set a mark are
every instruction read that is not orphaned (granted shared-port reads and
FMA port reads, whether or not the reader uses the data, whether or not its
own report was made: its instruction may have reported earlier) and the
scrubber's walk reads; orphaned reads, the scrubber's re-read of a queued
slot and the history port set nothing. Per lane word ``(w, l)`` of a bank,
with a read addressed in cycle ``t`` and its ``ue`` in ``t + 1``:

- set at the end of ``t + 1`` when that read of word ``w`` returned lane
  ``l`` uncorrectable, unless ``(w, l)`` was written in ``t`` (the read
  returned the word before that write) or is written in ``t + 1``; a
  restore write counts as a write here only on its ``rst_mark_we`` lanes;
- cleared at the end of every cycle that writes ``(w, l)`` (its lane enable
  set): instruction writes, the scrubber's write-back and the clear after
  reset; the clear wins over a set in the same cycle;
- a history restore write (``bank_wr[b].rst``, which writes every lane of
  the beat) puts back the marks of the save: on the lanes of
  ``bank_wr[b].rst_mark_we`` (those the saving write wrote) the mark
  becomes ``bank_wr[b].rst_mark`` (the lane word's mark at the save), which
  wins over a set in the same cycle; a lane outside ``rst_mark_we`` keeps
  its mark and takes the sets of its reads as if it were not written: that
  lane word was never overwritten (younger saves of it are restored first),
  so its mark covers every read of it since its last instruction write, and
  an uncorrectable one is the same upset in the VRF and in the saved copy
  (the scrubber writes no uncorrectable lane word back). A restore's report
  sets no mark: a damaged word that only a restore reported stays unmarked,
  so a later restore of it, a machine check of its own, reports it again; a
  word that a read reported stays marked;
- reset: all marks clear (control state).

``old_rep`` of a save or of a restore write of word ``w`` in cycle ``t``
(valid in ``t + 1``, with ``old_word`` after a save), per lane, lane enable
set or not (every lane word of the beat is saved and restored): the mark of
``w`` held in ``t``, OR a set of ``w`` formed in ``t`` (a read addressed in
``t - 1``, not suppressed by a write in ``t - 1``), OR a ``ue`` in ``t + 1``
of a read of ``w`` addressed in ``t`` (that read returned exactly the word
before the write; it sets no mark on a lane that the write of ``t`` clears
or puts back, and sets the mark of a lane that a restore write keeps).

Timing: the set decodes the registered word addresses of the bank's four
read ports (``raddr_q``) against every word and suppresses a port whose
address equals the registered address of the previous cycle's write; the
clear decodes the bank write's address and lane enables, as the RAM does.
A restore write decodes the same way with its lane enables ANDed with
``rst_mark_we`` and ``rst_mark`` as the written value; those lanes are also
the previous write's lane enables that suppress a set. ``rst_mark_we`` and
``rst_mark`` come from the history buffer's entry registers through the
writeback network's feed-through (no decode on the way).
In the save or restore cycle one flop per lane takes the mark selected by
the write address ORed with that cycle's sets of the same word; in the next
cycle
``old_rep`` is that flop ORed with the ports' ``ue`` gated by a compare of
their registered address with the registered save address. No path goes
from an input of the unit to ``old_rep``.

Cost per bank: ``DEPTH x NLANES`` mark flops, the previous write's lane
enables and address, and the save's flop per lane and address (``AW =
log2(DEPTH) = 5``):

================================ ============== ===============
                                 Edge inference Safety monitor
================================ ============== ===============
mark flops (2 banks)             2 x 32 x 4     2 x 32 x 1
                                 = 256          = 64
write and save registers         2 x (4 + 5 +   2 x (1 + 5 +
(2 banks)                        4 + 5) = 36    1 + 5) = 24
total flops                      292            88
================================ ============== ===============

``ogv_vrf_ue_mark_chk`` (bound into every ``ogv_vrf_ue_mark``) keeps its
own record per word and lane: the cycle of the last mark write (a write of
the lane; of a restore write only the lanes of ``rst_mark_we``), the value
that write set (``rst_mark`` of a restore write, else 0) and the latest
read cycle of a read that reported the lane word uncorrectable. It checks
that a mark rises only in the cycle after such a report of that word or
after a restore write setting it, that in the cycle after a mark write the
mark is the value set (``rst_mark`` on the ``rst_mark_we`` lanes of a
restore write), that a restore write clears no mark of its other lanes,
that every mark equals "set by the last mark write, or a reporting read
after it", and that in the cycle after every save and every restore write
``old_rep`` equals, per lane, "set by the word's last mark write, or a
reporting read of the word after that write and no later than the save or
restore cycle". ``ogv_vrf_chk``
checks that, per bank word, the lanes the bank ports set are the
uncorrectable lanes of that word's live client reads and walk read
(orphaned reads set none).

Error injection
---------------

``ogv_vrf_pkg::vrf_inj_t``: ``valid`` (one-cycle request), ``lane`` (3 bits),
``flip`` (72-bit mask). A request with a lane below ``nlanes`` arms the
injection (a new request replaces a pending one; a lane at or above
``nlanes`` is ignored). The armed mask is XORed into the 72 stored bits of the
next word written in that lane, in either bank (bank 0 first when both banks
write the lane in one cycle), including a write of the clear after reset, and
is then consumed; ``inj_applied_o`` pulses in the next cycle. A write whose
lane enable for that lane is low does not consume it. One bit set in the
mask makes a single-bit error, two bits a double-bit error.
``ogv_vrf_pkg::ecc_inj()`` builds a request for data bit 0 (single) or data
bits 0 and 1 (double).

Scrubber
--------

``ogv_vrf_scrub`` (inside ``ogv_vrf``) walks every register beat (slot) of
the register file in order, reads it through a free bank read port, and
writes a corrected word back through the writeback network as its
lowest-priority writer. It also writes back the words that instruction reads
corrected, so that one upset is reported once (a word that finds the queue
full is reported again at its next read, Read-correct write-back queue). It
never machine-checks an instruction and never writes a word that any writer
has written since the scrub read of it.

The *scrub word* is one slot: the ``NLANES`` lane words of one register beat,
read together on one bank read port. There are ``NSLOT`` scrub words (64 in
both shipped configurations). ECC and the write-back work per lane word.

Configuration (register chapter): ``SCRUB_CTRL.EN`` and
``SCRUB_INTERVAL.CYCLES``, both shadowed: the scrubber sees the applied set
(``scrub.cfg``), which changes only at a shadow apply with the core idle.
Constants (``ogv_vrf_pkg``):

====================== ===== ================================================
constant               value meaning
====================== ===== ================================================
``SCRUB_MIN_INTERVAL`` 16    shortest interval in cycles; a programmed
                             ``CYCLES`` below 16 (0 included) acts as 16
``SCRUB_WAIT_LIMIT``   8     wait bound of a scrub read: refused at most 8
                             cycles in a row, then it takes the port
``SCRUB_QDEPTH``       4     entries of the read-correct write-back queue
====================== ===== ================================================

Walk order and interval
~~~~~~~~~~~~~~~~~~~~~~~

- The walk reads slot 0, 1, ..., ``NSLOT - 1``, then slot 0 again (both
  banks alternate, as slot ``s`` is in bank ``s % 2``). ``SCRUB_STATUS.POS``
  is the slot the walk reads next; it advances when that slot's read is
  granted. When the read of slot ``NSLOT - 1`` is granted, ``POS`` returns to
  0 and ``SCRUB_STATUS.PASSES`` counts one completed pass (saturating at
  65,535).
- The interval ``I = max(CYCLES, SCRUB_MIN_INTERVAL)``. While the scrubber is
  enabled, an interval counter ticks every ``I`` cycles, counted from the
  cycle the applied enable rose; each tick makes one walk read due. The
  counter runs independently of the reads, so a read's wait does not add up
  over a pass. A due read that has not started when the next tick comes
  stays one due read (ticks do not accumulate); that happens only while a
  write-back or the read-correct queue keeps the scrubber busy.
- Shortest interval: 16 cycles, longer than a read's wait bound plus its two
  cycles (request, data), so with no error to write back the word of one
  tick is done before the next tick, and the scrubber takes at most one
  shared-port cycle from the instructions in 16 cycles.
- Full pass: with no error to write back, the read of every slot is granted
  at most ``SCRUB_WAIT_LIMIT`` cycles after its tick, so a pass (from the
  grant of slot 0's read to the grant of slot ``NSLOT - 1``'s, or from the
  enable to the first completed pass) takes at most ``NSLOT x I +
  SCRUB_WAIT_LIMIT`` cycles: 1,032 cycles at the shortest interval. A
  write-back (a corrected error) delays the next read by its write wait.

Read: the free-read-port rule and the wait bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The scrubber drives a read request and its slot from its own registers
  and holds them until granted. It reads on the shared port of the slot's
  bank. It is granted in a cycle in which no shared client (store data, load
  merge, divide, misc) requests that bank: a cycle no instruction uses. The
  FMA ports are never used by the scrubber, so an FMA launch never waits for
  it and the FMA launch path is not touched.
- Wait bound: the scrubber counts the cycles its request is refused. After
  ``SCRUB_WAIT_LIMIT`` refused cycles it raises a registered force bit; in
  the next cycle the shared port of that bank is granted to the scrubber and
  to no shared client (the round-robin pointer does not move). A scrub read
  requested in cycle ``r`` is granted by cycle ``r + SCRUB_WAIT_LIMIT``.
  Because a scrub read is due at most once per ``I >= 16`` cycles, a shared
  client loses at most one cycle to it per wait: ``SH_WAIT_BOUND`` above.
- The scrub read follows the unit's read timing: request and grant in C0,
  corrected data and per-lane ``ce``/``ue`` in C1, which the scrubber
  registers. The scrubber starts no read while ``scrub_pause_i`` is high (the
  VRF clear after reset; a quiesce request) or while it is disabled; a read
  already requested is completed.

Write-back: the no-newer-writer rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The lane words of a scrub read with ``ce`` set and ``ue`` clear are the
  words to write back; the data is the read's corrected data.
- From the scrub read's grant cycle (C0) on, the scrubber watches both banks'
  write ports (``bank_wr``: every write, by any writer, including history
  restores and injections); a bank write of the slot's bank and word address
  removes the lanes it enables from the write-back (a write in C0 counts:
  the read returned the word before it). The write-back request is raised
  from C2 (the cycle after the data) with lane enables ``ce & ~ue &
  ~written``; every later write of the slot removes its lanes in the next
  cycle's request; when no lane is left the request is withdrawn and nothing
  is written. So the scrubber writes a lane word only when no writer has
  written it since the scrub read, and never overwrites newer data.
- The write-back (``scrub_wr``) is the lowest-priority writer of the
  writeback network (writeback chapter): it is granted in a cycle in which no
  other writer (and no restore, clear or flush) uses the bank's write port,
  so in its grant cycle no other write of the slot is possible and the lane
  enables computed from the previous cycles are exact. It creates no write
  event (the scoreboard is not involved: the value does not change) and
  saves nothing in the history buffer. Its wait counts toward the bank's
  hold like an arbitrated writer's, so a stream of FMA writes cannot starve
  it; an arbitrated writer that requests the bank is always granted before
  it.
- The scrubber handles one word at a time: while a write-back is requested
  no scrub read starts. A write-back happens only when an error was found,
  so an error-free pass costs no write cycle.

Read-correct write-back queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- When an instruction read (any FMA port, or a shared port granted to a
  shared client) returns a lane word with ``ce`` set in C1, and the scrubber
  is enabled, the slot is pushed into the read-correct queue
  (``SCRUB_QDEPTH`` entries) at the end of C1, unless the slot is already
  *pending*: in the queue, the slot of the scrubber's word being written
  back, or the slot whose write-back ended (written or withdrawn) in the
  previous cycle (a read in that cycle returned the word before the
  write-back, and its C1 is one cycle later). At most one slot is pushed per cycle: the first of the reads of that
  cycle in the order bank 0 then bank 1, port 0 to 3. A corrected word that
  is not pushed (queue full, or another read's slot pushed in that cycle) is
  reported like any other and is corrected by the walk or queued by a later
  read.
- The queue is served before the walk (a due walk read waits): the scrubber
  reads the queue's oldest slot again through the same read path (free
  port, wait bound), then writes the corrected lane words back under the
  same no-newer-writer rule. A slot stays in the queue until its write-back
  is written or withdrawn. A write of the slot between the instruction read
  and the scrubber's re-read needs no care: the re-read then finds the new
  word.
- Reporting once: a corrected lane word that an instruction read finds in a
  pending slot is not reported (it is the same upset, already reported by
  the read that queued it or by the scrub read that found it); an
  uncorrectable one is reported by the ECC_UE rules (once per reading
  instruction, ECC section). The same holds for a walk read of
  a pending slot (its corrected lane words are not reported and not
  counted). The scrubber's re-read of a queued slot reports nothing and
  counts nothing.

Reporting
~~~~~~~~~

- A walk read reports through the unit's ECC fault reports (``ecc_ce``,
  ``ecc_ue``, ECC section), two cycles after its request (C2), like any read:
  a corrected lane word gives ``FSRC_ECC_CE`` (fault level 1), an
  uncorrectable one ``FSRC_ECC_UE`` (fault level 2), ``info.lane`` the lowest
  erroneous lane. ``info.sub = 1`` marks a report of the scrubber: on
  ``ecc_ce`` it is 1 when the scrub read is the only read that contributes
  to that cycle's report, 0 when an instruction read does (the corrected
  reports of one cycle merge); on ``ecc_ue`` the walk read is a report of
  its own, counted with the instructions' and a restore's new reports of
  that cycle, and ``sub`` is 1 when it is the only new report of the cycle
  (ECC section). The safety manager records it as usual
  (``SAF_FIRST.SUB``).
- Counters (``scrub.status``, registered): ``SCRUB_CE`` counts walk reads
  with at least one corrected lane word, ``SCRUB_UE`` walk reads with at
  least one uncorrectable lane word; both saturate at 2^32 - 1.
  ``SCRUB_UE_SLOT`` holds the slot of the last walk read with an
  uncorrectable lane word, with VALID.
- A double-bit error is left in place: it is not written back, it is found
  again by every pass (one report and one count per pass), and it
  machine-checks only an instruction that reads it (ECC section). The
  scrubber itself never makes an instruction complete with MCHECK.

Disable, reset and flush
~~~~~~~~~~~~~~~~~~~~~~~~

- Disabled (``SCRUB_CTRL.EN`` applied 0, the reset value): no read starts,
  nothing is pushed, the queue is emptied, the unit reports and behaves as
  without a scrubber. A read or write-back already under way when the
  applied enable falls is completed. ``POS``, ``PASSES`` and the counters
  keep their values; enabling again continues the walk at ``POS``.
- Reset: the scrubber's state is reset (position 0, passes and counters 0,
  UE slot not valid, queue empty, no read or write-back), and the register
  block's enable is 0. A read or write-back under way at the reset is
  dropped (the clear rewrites every word). The scrubber starts no read while
  the clear after reset runs (``scrub_pause_i``).
- Flush (a trap or machine check restoring the history): the scrubber is not
  flushed; it keeps its position and queue. No write is granted in a flush
  cycle, and the history restores are bank writes, so they remove the lanes
  they write from a pending write-back by the rule above. Scrub reads may be
  granted during the restore sequence.

Scrubber timing
~~~~~~~~~~~~~~~

====== =====================================================================
cycle  scrub word
====== =====================================================================
T      tick (or a queue entry); the request register is set for T + 1
C0     request held; granted when the bank's shared port is free, or by
       force after ``SCRUB_WAIT_LIMIT`` refused cycles; the watch starts
C1     corrected data, ``ce``, ``ue`` registered; queue push of instruction
       reads of this cycle
C2     ECC report (walk read); write-back request (lane enables from the
       watch) when a corrected lane is left
C2+k   write-back granted (no other writer on the bank) or withdrawn
====== =====================================================================

The scrubber's outputs (the write-back request and payload, the status) are
driven from its flops; its grant comes from the bank's shared-port arbiter
in the request cycle and ends in its own registers. The watch compares the
bank write ports (inputs of the unit, from the writeback network's
feed-through) with the registered slot into the scrubber's lane mask
register. The report suppression compares the registered read slots of the
bank ports with the pending slots (flops) in parallel with the decoders.

Synthesis of the scrubber alone (main configuration, ASAP7 slow corner,
post-synthesis, no wires; its ports are flat, so it is its own top):
``TMPDIR=/tmp NUM_CORES=1 nice -n 10 bash syn/run_synth.sh edge
ogv_vrf_scrub`` on the RTL of commit 9d4e9a0: 1,874 cells, 295.1 um2, setup
WS +1,504.0 ps, TNS 0, hold WS +49.7 ps. The worst path runs from a bank
write address (``bank_addr_i``, input at 500 ps) through the watch compare
and the write-back decision to the queue's valid register. No path fails.
The register file with the scrubber inside (``ogv_vrf_syn``) was started on
the RTL of commit 6769fe7 and stopped unfinished after 23 minutes in Yosys
on the loaded machine (its earlier run took 43 minutes unloaded), so the
unit's figures above (Timing) are those of commit 8c37353 without the
scrubber; the added paths (the scrubber's address into the shared port's
read multiplexer, the pending-slot compare on the ``ce`` path, the push
selection into the queue) are not timed in a unit run yet.

Scrubber checker
~~~~~~~~~~~~~~~~

``ogv_vrf_scrub_chk`` (bound into every ``ogv_vrf_scrub``): the read request
and slot are held until granted, a read is granted within
``SCRUB_WAIT_LIMIT`` cycles, a forced grant only after the limit, the queue
never overflows or underflows and holds no slot twice, the write-back
request holds its slot and data and only narrows its lane enables until it
is granted or withdrawn, its lanes are a subset of the read's corrected
lanes, and (from an independent record of the bank writes) no granted
write-back lane was written by any writer since its scrub read.

Checker
-------

``ogv_vrf_chk`` (bound into every ``ogv_vrf``): one pipe per bank FMA port,
slots below NSLOT, FMA requests with ``orphan`` low, shared grants one-hot
per bank (the scrubber's read included) and only to requesters, a waiting
shared client holds ``req``, ``slot`` and ``tag`` and never lowers
``orphan``, and waits fewer than ``SH_WAIT_BOUND`` cycles; the marks' sets
(Reported-since-written marks, with the marks' own checker). ECC_UE, from
the client ports alone (each read registered at its request or grant, its
``ue`` output of the next cycle) with the checker's own reported bit per
completion-queue index and its own unbounded pending count: in every cycle
``ecc_ue.valid`` and ``info`` equal what the report rules above give (the
tags that first read an uncorrectable word, the walk read, the restore
report; one report a cycle, new ones first; the lowest lane and ``sub``).
``ogv_vrf_ue_report_chk`` (bound into every ``ogv_vrf_ue_report``), with
its own record of the tags that have reported since their allocation: a
port's new report is a live uncorrectable read, a tag is reported at most
once between two of its allocations and exactly in the cycle in which a
live read of it first returns an uncorrectable word, the pending count
never reaches its saturation value, and ``valid`` is high exactly when a
registered new report or the count is non-zero. Checks are off while ``rst_ni`` is low and in the first cycle after
its release (the reset input of the previous edge gates them); the checker
has no state that relies on an initial value.

Verification
------------

``dv/tests/vrf/run.py`` builds ``ogv_vrf_tb_top`` (``ogv_vrf`` and
``ogv_wb`` with flat ports) in both configurations (the safety-monitor one
with its forced macros and the macro simulation models) with assertions on
and random initial state, and runs eleven cocotb tests on fixed seeds against a
Python model of the register contents and save marks (``vrf_model.py``); the
harness (``vrf_harness.py``) checks every cycle every grant, write event, read
data word, ``ce``/``ue`` bit, fault report and injection pulse, and every
history push (slot, tag, raw old word, ``bank_wr.old_rep`` and
``hb.push_rep``) of the writes whose tag has its save bit; it drives the save
bits, restore writes (with the marks they put back), restore reports and
completion-queue allocations in place of the history buffer and commit, and a
tag and an orphan bit with every read. Unless a test says otherwise it
allocates one tag per cycle and gives the reads requested in a cycle the tag
allocated in the cycle before (one instruction per cycle); it checks
``ecc_ue`` against the report rules (per-tag reported bits, counted reports).
The wrapper drives the VRF's ``bank_wr.rst``, ``rst_mark_we`` and
``rst_mark`` from the restore write (``hb.rst_valid`` outside the clear,
``hb.rst_mark_we``, ``hb.rst_mark``), as the writeback network drives
them. The five ``test_vrf_ue_*`` tests after
``test_vrf_ue_mark`` name every read's tag, orphan bit and every allocation
handshake (also without valid or ready) themselves and run on a harness of
their own (``vrf_report_harness.py``, on top of ``vrf_harness.py``), which
checks every cycle the whole ``ecc_ue`` info, and ``old_rep`` after every save
and restore write, against a second model of the reports and marks written
from Fault reports and Reported-since-written marks (``vrf_report_model.py``:
reported bit per tag index, pending report count, marks).

========================= =====================================================
test                      content
========================= =====================================================
test_vrf_clear            clear after reset from random RAM contents: length
                          NSLOT/2 cycles, a load write held off during it, then
                          every slot read through every port: zero, no error,
                          no report
test_vrf_random           3,000 cycles of random reads and writes on every
                          port, tail lane enables, shared-port and write-port
                          contention, then 1,500 more with random single- and
                          double-bit injections (both banks writing the
                          injected lane included)
test_vrf_tail             lane write enables, read in the write cycle (old
                          data) and in the next cycle (merged data)
test_vrf_arb              round-robin fairness with every shared client on one
                          bank, parallel grants on two banks, a load held off
                          by FMA writes
test_vrf_ecc              60 injections (single, double, check-bit), correction
                          and reports with the right lane, injection held until
                          a write enables its lane, lowest lane of two
                          erroneous lanes read in one cycle, rewrite clears the
                          error, no report on clean data
test_vrf_ue_mark          save marks on double-bit errors in random lanes of
                          both banks: read then saved (marked), read then
                          written (the written lanes unmarked), read in the
                          saving write's cycle and the cycle before it
                          (marked), a write of the word in the read's report
                          cycle or address cycle (unmarked), a word never read
                          (unmarked), a restore write of the word with the
                          errors of some of its lanes and random marks to put
                          back (``rst_mark`` on the lanes ``rst_mark_we``, the
                          read's marks on the others; a read after it), the
                          scrubber's walk read (marks); then 2,000 cycles of
                          random traffic with saves and injections
test_vrf_ue_once          one report per reading instruction (tag), directed on
                          double-bit errors in random lanes of both banks: the
                          same word twice on one shared port (consecutive
                          cycles), on one FMA port, on two FMA ports in one
                          cycle, on an FMA and a shared port (one cycle and
                          consecutive cycles), two damaged words (consecutive
                          cycles and one cycle): one report in C2 of the first
                          read, the lowest lane of that cycle; later reads,
                          also of the word written and damaged again, and after
                          an allocation of another index or a handshake without
                          valid or ready: none; after an allocation of the
                          index: one again; an allocation in the first read's
                          C1 wins over its set; a clean read first; another tag
                          reading the same word reports
test_vrf_ue_count         reports counted: two tags' first damaged reads in one
                          cycle (two reports, C2 and C2 + 1, the cycle's lowest
                          lane), the most first reads one cycle holds (one per
                          FMA pipe and per bank's shared port), such a burst
                          and another tag's first read in the next cycle (its
                          report in its C2, the pending ones after it with its
                          info), a tag that has reported beside another's first
                          read (one); a scrubber walk read of a damaged word in
                          the cycle of an FMA read of another (two, ``sub`` 0)
                          and alone (one, ``sub`` 1); a restore report
                          (``hb_ue``) in a first read's C1 (two) and alone
                          (one)
test_vrf_ue_orphan        orphaned reads (a shared request held under
                          contention, its orphan bit raised while held): no
                          report, no reported bit (the tag's next damaged read
                          reports), no mark (a later save, a save in the grant
                          cycle and in the cycle after: ``old_rep`` 0); beside
                          another tag's first read on the other bank (one
                          report, that read's lane) and beside an FMA read of
                          the same word (one report, the word marked)
test_vrf_ue_restore_mark  restore writes put back the marks of the save
                          (``rst_mark`` on the lanes ``rst_mark_we``, random
                          pairs; the other lanes keep theirs, whatever the
                          restored word's errors): ``old_rep`` the cycle after
                          a restore write is the marks before it (unmarked,
                          marked by a read, a read's set formed in the restore
                          cycle, a read in the restore cycle, a second restore
                          with no read between); a save after a restore with
                          no read between (the next cycle or later) has
                          ``rst_mark`` on ``rst_mark_we``; ``rst_mark`` wins
                          over a read's set in its cycle on those lanes, the
                          set stays on the others; an uncorrectable word
                          restored twice with ``rst_mark`` 0 stays unmarked,
                          with ``rst_mark`` set on its damaged lanes marked;
                          an instruction write clears the lanes it writes; a
                          read of the restored word by a tag that has not
                          reported reports and marks it
test_vrf_ue_report_random 6,000 cycles of random tagged reads on every port
                          (one tag per FMA pipe and cycle), allocations in
                          queue order, held shared requests turning orphan,
                          writes with double-bit injections, saves, restore
                          writes of random words with uncorrectable lanes and
                          random marks to put back, restore reports, every
                          cycle against the report model
========================= =====================================================

Not covered here: the read ports of several pipes under real issue timing
(top-level tests), and the flop/macro RAM mappings themselves (common-cell
tests).
