Clock gating and quiesce (``cg``)
=================================

Fine-grained clock gating stops the clock of a datapath region while it has
no work, and the quiesce handshake brings the whole block to a state in
which it starts nothing, with every region gated, on a request of the SoC.
Both are built in both configurations.

Files (``rtl/top/``): ``ogv_cg.sv`` (every region's controller, the
quiesce sequencer, the scrubber pause), ``ogv_cg_region.sv`` (one region:
hold counter and clock gate), ``ogv_quiesce.sv`` (quiesce sequencer);
``rtl/issue/ogv_issue_cg.sv`` (the issue unit's registered wake and idle
terms); bound checkers ``ogv_cg_chk.sv`` (one per region) and
``ogv_quiesce_chk.sv``, bound from ``ogv_cg_bind.sv``. Clock gates are
instantiated only through ``ogv_clk_gate`` (common cells chapter, Clock
gate).

Regions
-------

A region is a set of flops and RAMs that share one gated clock, the output
``clk_o`` of one ``ogv_clk_gate`` whose input is ``clk``. Region index
``r`` is the index of its gated-cycle counter ``PERF_GATED(r)`` (registers
chapter) and of ``ogv_pkg::cg_region_e``:

=== ================== ==========================================================
r   region             gated part
=== ================== ==========================================================
0   FMA pipe 0         the whole ``ogv_fma_pipe`` instance of pipe 0
1   FMA pipe 1         the whole ``ogv_fma_pipe`` instance of pipe 1 (main
                       configuration; absent in the safety-monitor
                       configuration, whose counter reads 0)
2   divide             the whole ``ogv_divsqrt`` instance, its unit queue
                       included
3   misc and convert   the whole ``ogv_misc`` instance, its unit queue included
4   LSU load data      ``ogv_lsu_ld_data``: landing buffer, realigner, VRF
                       write stage with the tail merge
5   LSU store data     the store buffer and the element-address buffer of
                       ``ogv_lsu_st_ctl`` (the two ``ogv_ram_1wnr`` instances)
6   history buffer     the storage of every ``ogv_commit_hb_bank``: the saved
                       words (``ogv_ram_1wnr``) and the per-entry slot and tag
                       registers, written only by a save
=== ================== ==========================================================

Never gated (they run on ``clk``): the command front end, the scoreboard
and issue unit (the FMA sequencers and every unit queue kept there), the
commit unit with the completion queue and the history buffer's pointers,
live bits and reservation counts, the load control (``ogv_lsu_ld_ctl``,
``ogv_lsu_idx``), the store control and AXI side (``ogv_lsu_st_ctl`` apart
from its two buffers, ``ogv_lsu_st_axi``), the safety manager, the register
block, the register file and writeback network, the performance counters,
the region controllers themselves and the quiesce sequencer. A region's
outputs are its flops' outputs, which hold their values while it is gated;
every valid, request and report output of a region is low whenever its busy
term (below) has been low for a cycle, so a gated region drives no request.

Enable
------

Each region has a controller ``ogv_cg_region`` on ``clk``. Its terms, all
driven from flops:

- ``busy``: the region's registered idle term, inverted. It is a flop (or an
  OR of flops) of the unit that owns the state, high while the region's
  queue holds an instruction, anything is in flight in it, or a handshake
  with it is pending (the table below).
- ``wake``: registered terms that are high in every cycle in which a valid
  input may reach the region while its busy term is still low: the issue
  unit's registered wake (below) and, for the regions that take residue or
  lane-data injections, the safety manager's injection request (``inject_o``
  is a flop of the safety manager, high for one cycle).
- ``force``: gating disabled (``CG_CTRL.DIS``) and no quiesce request, or
  the core reset ``rst_n`` asserted.

The hold counter ``hold_q`` (``ogv_pkg::CG_HOLD_W`` bits, reset to
``CG_HOLD``) loads ``CG_HOLD`` = 8 in every cycle in which ``busy``,
``wake`` or ``force`` is high, and counts down to 0 otherwise. The gate's
enable is::

   en = (hold_q != 0) || wake

so the region's clock runs in every cycle in which a wake term is high, and
for ``CG_HOLD`` cycles after the last cycle with ``busy``, ``wake`` or
``force`` high. The hold covers the one-cycle lag of the registered idle
terms and the trailing report flops of a region (completion and residue
reports one or two cycles after the last stage), and saves the wake-up of a
region between closely spaced instructions. ``en`` is formed from flops of
``clk`` through an OR and reaches the gate's latch, which is transparent
while ``clk`` is low: ``en`` changes only after a rising edge, is stable
before the next one, and the gated clock has no glitch. The region's
gated flag for the counters and the quiesce sequencer is ``!en``
(the functional enable; ``test_en_i`` opens every gate without changing it).

Rules of the enable (asserted per region by ``ogv_cg_chk``):

- ``en`` is high in every cycle in which ``wake`` is high, in reset and
  while ``force`` is high.
- ``en`` falls only after ``CG_HOLD`` consecutive cycles with ``busy``,
  ``wake`` and ``force`` low; it rises only with ``wake``, ``busy`` or
  ``force`` high in the cycle before or ``wake`` high in the same cycle.
- No valid input reaches a region in a cycle with ``en`` low (the input
  valids of the table below).

Busy terms, wake terms and checked inputs per region (every term is a flop
of the unit named):

=============== ============================== ======================== ==========================
region          busy (registered idle term)    wake                     checked valid inputs
=============== ============================== ======================== ==========================
FMA pipe p      issue: pipe p's queue holds an issue: the issue         step launch
                instruction (registered);      register holds an FMA    (``fma_beat[p].valid``),
                pipe: any stage holds a step   uop; safety: injection   injection request
                (``flt_valid``)                request
divide          divide: not idle (queue,       issue: the issue         uop push
                state, read or write request,  register holds a DIV     (``div_uop`` valid and
                read event, fault or           uop, or the push         ready), injection
                completion report pending)     register offers one;     request
                                               safety: injection
misc            misc: not idle (queue,         issue: as divide, for    uop push, injection
                sequencer, converters, result  MISC; safety: injection  request
                queue, requests, reports)
LSU load data   LSU load control: load queue,  issue: the issue         landing-buffer write,
                any slot busy or held, write   register holds a LOAD    write-queue head,
                queue or auxiliary completion  uop, or the push         auxiliary completion
                pending (registered)           register offers one
LSU store data  LSU store control: the store   issue: as load, for      store-buffer write and
                table holds an entry           STORE                    read, element-address
                (registered)                                            write (its read port
                                                                        reads every cycle; the
                                                                        data is used only for
                                                                        a held entry)
history buffer  commit: any bank holds an      issue: the issue         save push
                entry, a reservation or runs a register holds a uop
                restore (registered)           of the FMA, DIV, MISC
                                               or LOAD class
=============== ============================== ======================== ==========================

Wake-up
-------

The issue unit wakes a region when it pushes work to it: ``ogv_issue_cg``
registers, every cycle, which unit classes the uop of the issue register
belongs to (and which push-register uop waits for its unit), and the
registered bit is the region's wake term in the next cycle. A uop reaches a
unit queue or an FMA pipe queue at the earliest in the cycle after it sits
in the issue register (through the unit push register, or with two FMA
pipes the FMA push register), and an FMA step launches at the earliest the
cycle after its queue push; so the region's clock already runs in the cycle
of the first valid input, and the hold counter keeps it running until the
busy term, registered from the queue and in-flight state, takes over.

The wake-up cycle is thus the issue register's cycle, which every uop
already spends there: it is charged where the scoreboard and issue decide,
before the push, and no launch, push, read or write waits for a clock. The
chaining distances of the scoreboard, the FMA launch checks and every
throughput and latency target are unchanged. Both FMA pipes wake on an FMA
uop (the pipe is chosen after the issue register); the pipe that gets no
step gates again ``CG_HOLD`` cycles later.

A region woken by a wake term whose uop does not arrive (a flush, a uop
held in the issue register) runs for the hold time and gates again.

Gating disable
--------------

``CG_CTRL.DIS`` (registers chapter) = 1 keeps every region's clock running
(``force``), except while a quiesce request is applied: the quiesce
sequence gates every region whatever ``DIS`` says. The bit is written
directly (not shadowed) and acts two ``clk`` cycles after the register
write is performed. Gating is on after reset (``DIS`` = 0).

Gated-cycle counters
--------------------

``ogv_perf`` counts, per region, the ``clk`` cycles with the region's gated
flag (``!en``) high, in 32-bit counters that reset to 0 and wrap modulo
2^32 like the other performance counters; ``PERF_GATED(r)`` reads counter
``r`` (registered: a gated cycle t is counted in t + 1). The counter of an
absent region reads 0. Cycles with ``test_en_i`` high count by the
functional enable.

Quiesce handshake
-----------------

Ports (``clk`` domain, integration guide): ``quiesce_req_i`` from the SoC,
``quiesce_ack_o`` registered. ``ogv_quiesce`` registers the request
(``req_q``) and runs:

1. Stop: while ``req_q`` is high the command front end stops its command
   port at the next command boundary: ``s_cmd_tready`` goes low when no beat
   of a frame has been accepted (the frame assembler at its first beat);
   a frame already started is accepted to its TLAST beat first.
2. Drain: every accepted command completes: the command queue, the
   front end's output register, the issue register, the unit and FMA push
   registers and every unit queue are empty, and the commit unit is idle (its
   completion queue empty, every committed store released and acknowledged
   on B, no BUS_ERROR response waiting), and the response FIFO is empty
   (every response sent on ``m_rsp``).
3. Scrubber pause: ``scrub_pause`` is high while ``req_q`` is high; the
   drain waits for ``scrub_idle``.
4. Gate: every region's gated flag is high (the hold counters have run
   out; ``CG_CTRL.DIS`` is overridden while ``req_q`` is high), the LSU
   data paths excepted while an AXI timeout is recorded (below).
5. Acknowledge: ``quiesce_ack_o`` rises in the cycle after all of the above
   hold together (``STATUS.QUIESCED`` reads the same flop).

While ``quiesce_ack_o`` is high the block accepts no command
(``s_cmd_tready`` low), starts no AXI transaction (no AR, AW or W valid:
nothing is in flight and nothing is accepted), and the register block
answers every access. The acknowledge stays high while the request is held.
A register write that makes a unit act while quiesced (an injection
request) opens the affected regions' clocks for the hold time; it starts no
command and no AXI transaction and the acknowledge stays high.

Resume: when ``quiesce_req_i`` falls, ``quiesce_ack_o`` and ``req_q``
fall in the next cycle (the acknowledge's next state takes the request
input itself), and the command port takes beats again from that cycle. The request is a four-phase handshake: the SoC raises
the request, waits for the acknowledge, drops the request and waits for the
acknowledge to fall before it raises the request again. Dropping the
request before the acknowledge ends the drain at once (no acknowledge).

Faults during the drain: a trap, a machine check (residue, ECC, watchdog,
AXI timeout) or a bus error during the drain completes as usual (TRAP,
MCHECK, FLUSHED responses, BUS_ERROR response, fault reports and the fault
level); the trap sequence and history restore finish before the commit unit
is idle. An AXI transaction that times out completes its instruction
as MCHECK but keeps its load slot or store-table entry until reset
(load-store unit chapter): while the AXI-timeout source is set in
``SAF_SYND`` the drain does not wait for the LSU load and store data paths
to gate (the one holding the lost transaction stays clocked, and starts
nothing), so the drain ends without the lost response. The drain waits for ``m_rsp`` to take every response and for the
SoC to complete a command frame it has started.

Scrubber pause contract
-----------------------

The register-file ECC scrubber takes ``scrub_pause`` (input, ``clk``
domain, from a flop of ``ogv_cg``) and drives ``scrub_idle`` (output, from a
flop of the scrubber):

- While ``scrub_pause`` is high the scrubber starts no scrub read and no
  scrub write-back; a read already granted finishes with its write-back (or
  its decision not to write) and its reports.
- ``scrub_idle`` is high when the scrubber has no read, write-back or report
  in progress and starts none in the current cycle; with ``scrub_pause``
  high it stays high until the pause ends.
- The interval count, position and counters hold while paused; the walk
  resumes where it stopped when ``scrub_pause`` falls.

In a build without the scrubber ``scrub_idle`` is constant high (``ogv_top``
ties it, with the pause unconnected); the scrubber's integration connects
both.

Timing budget
-------------

Every output of ``ogv_cg`` (the gated clocks apart) is driven from a flop:
``quiesce_ack_o``, ``scrub_pause``, the stop request to the command front
end, the gated flags (from the hold counters and the registered wake
terms, through an OR). The gate enables are the OR of flops of ``clk``
(hold counter, the issue unit's registered wakes, the safety manager's
injection request flop), through a few gates into the latch of each
``ogv_clk_gate``. No input of ``ogv_cg`` reaches an output in the same
cycle except through a gate enable into the gated clock (the wake terms);
that path ends in the clock-gate latch and is not a data feed-through.

The gated clocks are clocks for the timing constraints: the SDC's ``clk``
reaches every gated flop through its ``ogv_clk_gate``, so the flow times
every path into and out of a region against ``clk`` with the gate's
insertion delay, and the clock tree synthesis builds each gated clock from
the gate's output (synthesis section of the integration guide).

Verification
------------

Bound checkers (on in every simulation): ``ogv_cg_chk`` per region (the
rules of the enable above) and ``ogv_quiesce_chk`` (the acknowledge rises
only with the request held and the drain conditions true; while
acknowledged no command beat is accepted and no AR, AW or W is valid; the
acknowledge falls within a cycle of the request's fall). Top-level tests
(test plan chapter): the performance tests run with gating on (the reset
state); gated-cycle counts of a workload of one pipe type; quiesce under
traffic, with AXI back-pressure, with a command frame half sent, during a
trap restore, and back to back with resume.

What was run
------------

On the RTL of commit b12037b (synthesis: 8e60e08, before the drain's
timeout mask):

- ``bash lint/run_lint.sh``: pass (Verilator -Wall and slang, both
  configurations, Verible format, line length).
- Synthesis alone (``NUM_CORES=1 bash syn/run_synth.sh edge ogv_cg``): 194
  cells, 26.1 um2, seven ``ICGx1_ASAP7_75t_R`` cells (one per region: the
  ``OGV_ASAP7`` branch of ``ogv_clk_gate``), setup WS +709.8 ps, hold WS
  +50.8 ps. ``ogv_cmd_syn``: setup WS +1,202.8 ps (20,245 cells).
- Top-level tests with gating on (the reset state), ``python
  dv/tests/top/run.py --config 0 --tests ...`` and ``--config 1``: listed
  with their figures in the README (Measured results); the gated-cycle
  test ``test_cg_counts`` passes in both configurations. The quiesce tests
  were stopped by the front end's older TREADY checker, corrected after
  that build to this chapter's stop rule, and were not run again (README,
  known issues).

Not run: the layout (``make pnr``) with the gated clocks in the clock tree,
the gate-level test on a netlist with the clock-gate cells, the other
changed units' synthesis alone, ``bash lint/run_elab.sh``.
