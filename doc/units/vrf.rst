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
of all lanes with its decoders) and ``ogv_vrf.sv`` (the unit);
``rtl/vrf/vrf_chk.f`` lists the bound checker ``ogv_vrf_chk.sv`` and its bind
statement ``ogv_vrf_bind.sv`` (simulation only).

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
found when it is restored). It costs the FMA pipes none of their operand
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
                                     2 divide, 3 misc
bank_wr       ogv_vrf_bank_if.vrf    ``[nbank]`` bank writes from ``ogv_wb``
ecc_ce        ogv_fault_if.src       corrected error seen on a granted read
ecc_ue        ogv_fault_if.src       uncorrectable error seen on a granted read,
                                     or found by a history restore
hb_ue         ogv_fault_if.dst       uncorrectable word found by a history
                                     restore (from commit), merged into ecc_ue
inj_i         ogv_vrf_pkg::vrf_inj_t ECC error injection request
inj_applied_o out                    pulse: the armed injection was written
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
  within ``NSH`` cycles. The clients drive ``req`` and ``slot`` from their
  own registers and hold them until ``gnt`` (architecture chapter, Timing
  between units); the arbiter grants from them and its pointer in the same
  cycle, the one combinational path through the register file from a
  client's request to its grant (Timing budget). A client uses the grant
  only into its own registers (its next request, its state, its read event
  of the next cycle), so no path goes from one client through the arbiter
  into another unit's decision in the same cycle. Clients on different banks are granted in the same
  cycle. The client count ``ogv_vrf_pkg::NSH`` (4) and the client indices
  (``SH_STORE`` store data, ``SH_LOAD`` load merge, ``SH_DIV`` divide
  operands and old values, ``SH_MISC`` misc and convert pipe operands and
  tail merge) are in the package so that index-vector and scrubber clients
  can be added by extending the list.

Timing
------

====== ====================================================================
cycle  event
====== ====================================================================
C0     request: ``req``/``slot``; ``gnt`` (FMA: always; shared: arbitrated);
       the bank port is read (RAM address registered)
C1     RAM data out, SECDED decode per lane word, ``rdata`` (corrected),
       ``ce``, ``ue`` valid for the request of C0; the client registers it
C2     ``ecc_ce`` / ``ecc_ue`` report (registered) for errors seen in C1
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
``ecc_ce.valid``,         driven from a flop
``ecc_ue.valid``
``ecc_ce.info``,          driven from a flop (the lane; the other fields are
``ecc_ue.info``           constants)
``inj_applied_o``         driven from a flop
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

The register file's RTL of this change is that of commit 8c37353 except
comments (the interface's and the unit's handshake notes on the registered
requests; the common cells it uses are unchanged in function), so the
figures above stand for it. A new run, ``TMPDIR=/tmp nice -n 10 env
NUM_CORES=1 bash syn/run_synth.sh edge ogv_vrf_syn`` on the RTL of commit
28ae3e1 (the same design), was stopped unfinished after 52 minutes in ABC's
mapping on the loaded machine, to leave the cores to the divide unit's and
the misc pipe's runs; it gave no figure. ``syn/feedthrough.sh`` has not been
run on the unit's netlist here (it lands separately); the table is written
from the RTL and the figure above.

ECC
---

The code is the common cells' (72,64) odd-weight-column (Hsiao) SECDED code
(``ogv_secded_enc`` in the writeback network, ``ogv_secded_dec`` here, one per
bank read port and lane: 32 decoders in the edge-inference configuration, 8
in the safety-monitor one). A single-bit error, in a data or a check bit, is
corrected in ``rdata`` and flagged in ``ce`` for that lane; a double-bit error
is flagged in ``ue`` and the data passes uncorrected. The stored word is not
rewritten: every read of it reports again until it is written (a background
scrubber is a later feature).

Fault reports: one per interface per cycle, registered (C2), when any bank
read port that was read in C0 returned an erroneous lane word. ``info.src``
is ``FSRC_ECC_CE`` or ``FSRC_ECC_UE``, ``info.lane`` the lowest erroneous lane
among all ports that cycle; ``pipe``, ``block`` and ``sub`` are zero. A CE and
a UE in the same cycle give one report on each interface. Only reads that were
granted are reported; lanes past VL of a tail beat are reported like any
other (the word is read whole).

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

Checker
-------

``ogv_vrf_chk`` (bound into every ``ogv_vrf``): one pipe per bank FMA port,
slots below NSLOT, shared grants one-hot per bank and only to requesters, a
waiting shared client holds ``req`` and ``slot``, and waits fewer than ``NSH``
cycles. Checks are off while ``rst_ni`` is low and in the first cycle after
its release (the reset input of the previous edge gates them); the checker
has no state that relies on an initial value.

Verification
------------

``dv/tests/vrf/run.py`` builds ``ogv_vrf_tb_top`` (``ogv_vrf`` and
``ogv_wb`` with flat ports) in both configurations (the safety-monitor one
with its forced macros and the macro simulation models) with assertions on
and random initial state, and runs five cocotb tests on fixed seeds against a
Python model of the register contents (``vrf_model.py``); the harness
(``vrf_harness.py``) checks every cycle every grant, write event, read data
word, ``ce``/``ue`` bit, fault report and injection pulse.

=============== ===========================================================
test            content
=============== ===========================================================
test_vrf_clear  clear after reset from random RAM contents: length NSLOT/2
                cycles, a load write held off during it, then every slot
                read through every port: zero, no error, no report
test_vrf_random 3,000 cycles of random reads and writes on every port,
                tail lane enables, shared-port and write-port contention,
                then 1,500 more with random single- and double-bit
                injections (both banks writing the injected lane included)
test_vrf_tail   lane write enables, read in the write cycle (old data) and
                in the next cycle (merged data)
test_vrf_arb    round-robin fairness with every shared client on one bank,
                parallel grants on two banks, a load held off by FMA writes
test_vrf_ecc    60 injections (single, double, check-bit), correction and
                reports with the right lane, injection held until a write
                enables its lane, lowest lane of two erroneous lanes read in
                one cycle, rewrite clears the error, no report on clean data
=============== ===========================================================

Not covered here: the read ports of several pipes under real issue timing
(top-level tests), and the flop/macro RAM mappings themselves (common-cell
tests).
