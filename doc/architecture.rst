Architecture
============

Ogive-VFU is a vector floating-point unit driven by a host core over a
command stream. This chapter fixes the units, what passes between them, the
pipelines, the clock domains, the memories, and how ordering, flow control
and errors work. The unit chapters give the microarchitecture; the
programming model chapter gives the command and response formats.

Configurations
--------------

Both shipped configurations are parameter sets of one top level, ``ogv_top``
with ``CONFIG = 0`` (edge inference) or ``CONFIG = 1`` (safety monitor); the
records are ``CFG_EDGE`` and ``CFG_SAFETY`` in ``rtl/pkg/ogv_pkg.sv``, and
``cfg_legal()`` rejects any other combination at elaboration.

=============================== =============== ===============
Parameter                       Edge inference  Safety monitor
=============================== =============== ===============
64-bit lanes (``nlanes``)       4               1
FMA pipes (``nfma``)            2               1
VLEN (bits per register)        512             128
beat = AXI data width           256             64
beats per register              2               2
command / completion queue      16 / 16         4 / 4
outstanding AXI reads / writes  16 / 8          4 / 2
MPU regions                     8               2
history buffer (``hb_depth``)   256 (128 per    64 (32 per
                                bank)           bank)
VRF, history, load/store        flops (arrays   ASAP7 macros
buffers                         up to 4 Kbit)   (forced)
=============================== =============== ===============

History-buffer size: an instruction reserves one entry per destination beat
in each bank it writes, at most ``LMUL x BPR / 2 = 8`` per bank. In the
edge-inference configuration 128 entries per bank hold the whole reservations
of all 16 instructions the completion queue can hold, which is what the FP32
axpy with LMUL-8 strips needs: its completion queue is full of loads (every
load may trap, so every load and every younger FMA saves), and a smaller
buffer would stall issue before the completion queue does. The bound is not
absolute: an entry freed at commit leaves the buffer only when the head has
passed it, and an older instruction's entries pushed after a younger
instruction's still-live entries wait for that instruction to commit, so a
stream whose younger instructions write before older ones can still stall
issue on the buffer (back-pressure, never overflow; the axpy figure is
measured by ``test_perf_axpy``). 36,864 bits per bank are above the
4,096-bit flop limit, so both configurations keep the buffer in macros. In the
safety-monitor configuration 32 entries per bank likewise hold the whole
reservations of the 4 instructions its completion queue can hold (the
smallest legal depth is 8 per bank, one LMUL-8 instruction). The words are
72 bits wide there (one lane), and the smallest register-file macro is 32
words deep (``fakeregfile_32x46``, two side by side per bank), so a shallower
buffer would save no macro area, only the per-entry flops.

Units
-----

========== ===================== ================================================
Folder     Top module            Function
========== ===================== ================================================
cmd        ogv_cmd               AXI4-Stream command subordinate, frame
                                 assembly, command queue, decode, vector
                                 configuration, watchdog
issue      ogv_issue             in-order issue, completion-queue tag
                                 allocation, per-beat scoreboard, FMA
                                 sequencers, pipe choice
fma        ogv_fma_pipe          operand stage (ECC-corrected VRF data,
                                 forwarding, scalar broadcast, tail merge)
                                 and NLANES lanes ``ogv_fma_lane``
fpu_common ogv_fp_round          single-rounding rounder shared by all pipes
divsqrt    ogv_divsqrt           divide and square root: unit queue, beat
                                 sequencing through the shared VRF read port,
                                 NLANES radix-4 digit-recurrence lane cores
                                 ``ogv_div_lane`` (variable latency, early exit
                                 on special operands, abort on flush)
vrf        ogv_vrf               banked register file, SECDED decode, read ports
wb         ogv_wb                writeback arbitration, ECC encode, VRF clear
misc       ogv_misc              misc and convert pipe: compare, min/max,
                                 classify, sign injection, moves, MVFS,
                                 conversions among FP formats and integers
                                 through the shared rounder
lsu        ogv_lsu               unit-stride and strided loads and stores,
                                 memory protection per element, AXI4
                                 manager, landing and store buffers
commit     ogv_commit            completion queue, in-order commit, responses,
                                 traps and flush
regs       ogv_regs              AXI4-Lite register block on pclk, shadowed
                                 configuration, clock-domain crossing
safety     ogv_safety            fault collection, syndrome, counters, fault
                                 level and interrupt, error injection
common     ogv_*                 FIFOs, arbiters, credits, synchronizers, RAM
                                 and clock-gate wrappers, SECDED, residue, LZC
========== ===================== ================================================

The units talk through SystemVerilog interfaces with modports, defined in
``rtl/pkg``: ``ogv_uop_if`` (micro-instructions), ``ogv_alloc_if``
(completion-queue allocation, observed by the register file),
``ogv_cpl_if`` (completion reports), ``ogv_ctl_if`` (commit broadcast:
commit events, flush, trapped state, committed configuration),
``ogv_vrf_rd_if`` and ``ogv_vrf_wr_if`` (register file ports; a read names
its beat and the reading instruction's completion-queue tag), ``ogv_hb_if``
(history buffer), ``ogv_fwd_if`` (result buses), ``ogv_sb_if`` and
``ogv_wr_evt_if`` (scoreboard), ``ogv_axi_if``, ``ogv_axil_if``,
``ogv_axis_if`` (ports), ``ogv_regs_if`` (register block), ``ogv_fault_if``
(fault reports) and ``ogv_buserr_if`` (asynchronous bus errors).

Clocks and resets
-----------------

``clk`` (400 MHz target) runs everything except the AXI4-Lite side of the
register block, which runs on ``pclk`` (100 MHz). The only crossings are in
the register block, through the common synchronizer cells. ``rst_ni`` and
``prst_ni`` each pass through a reset synchronizer (``ogv_rst_sync``) in their
domain; every flip-flop uses the synchronized reset synchronously. Control
state is reset; datapath registers have enables and no reset.

Instruction flow
----------------

1. The front end assembles a command frame, queues it, decodes it into a
   micro-instruction stamped with VL, SEW, LMUL, the resolved rounding mode
   and the trap enables. Configuration commands execute here, in order.
2. Issue allocates a completion-queue tag, captures the scoreboard
   generation of every source and destination beat, and pushes the
   instruction into the queue of its unit (one instruction per cycle).
3. Unit sequencers launch beats when their operands are written (or on a
   forwarding bus in the operand cycle) and their write is allowed (WAW and
   WAR resolved per beat by the scoreboard generations). Fixed-latency pipes
   never stall once a beat has entered.
4. Every unit reports completion (flags, trap, cause, lowest faulting element,
   result) to commit, which commits in order, sends one response per command,
   releases committed stores to AXI, and takes traps and machine checks.

Per-beat scoreboard
-------------------

Every register beat (slot) has a generation parity and, per generation, a
written flag and a pending-reader count. A reader of a generation waits for
its written flag; a writer of the next generation waits until the previous
generation is written and has no pending reader. This gives RAW chaining at
beat granularity (load to FMA to store), keeps per-beat write order, and
keeps a younger write behind every older read without a per-register stall at
issue. The issue chapter gives the details.

Ordering and flow control
-------------------------

Commands are accepted in order, issued in order, executed out of order across
units and committed in order. Back-pressure is end to end: ``s_cmd_tready``
falls when the command queue is full; issue stalls on a full unit queue or
completion queue; commit stalls when the response FIFO is full; the LSU always
accepts R and B into space reserved when it issued the request.

Exceptions and faults
---------------------

Traps are precise and taken at commit; machine checks complete the affected
instruction as MCHECK; both flush all uncommitted work and leave the unit
trapped until a CLRTRAP command. Fault reports (ECC, watchdog, AXI timeout,
residue, lane compare) go to the safety manager, which keeps syndrome,
first-error and counter registers and drives ``fault_level_o`` and
``irq_fault_o``. Each machine check is reported once, by the unit that
finds it: the register file reports uncorrectable reads once per reading
instruction (by the tag each read carries), nothing for a read request held
after its instruction's flush (``orphan``), and a restored word only when no
read has reported it. The programming model chapter gives the software view.

Timing between units
--------------------

Every unit meets 400 MHz alone, against the SDC's budget of 20% of the
period on each port; the whole design meets it only when no path between
units adds up to more than a cycle. The rule that keeps it so:

- A unit output is driven from a flop of that unit, or its latest arrival is
  written in the unit chapter's timing budget (section Timing budget).
- A combinational path from a unit input to a unit output (a feed-through)
  exists only where the chapter's feed-through table lists it, with its
  budget and its reason. No flop-to-flop path passes through more than one
  feed-through. ``syn/feedthrough.sh`` lists every input-to-output path of
  each unit's synthesized netlist, in both configurations, and fails on one
  that the chapter does not list; it lists the top level's port-to-port
  paths of the linked whole design the same way (integration guide).
- A valid/ready boundary whose ready would depend on the receiver's decision
  in the same cycle gets a registered ready instead (a two-entry skid
  register or an equivalent).
- Every unit alone keeps at least 10% of the period (250 ps) of setup slack
  after synthesis at the slow corner, so that placement and wires do not use
  it up.

The cuts this takes, each charged in the chapter of the unit that pays the
cycle:

- Front end to issue: the issue register is a two-entry skid register;
  ``uop_i.ready`` is high while it holds fewer than two uops, a flop of the
  issue unit, never this cycle's issue decision.
- Write events into the scoreboard: the issue unit registers every bank's
  write event at its input; the scoreboard state, the generation-reuse
  check and the issue decision use only the registered event (issue
  chapter, Chaining).
- Shared VRF read ports (misc pipe, divide unit, LSU store-data and index
  readers): the client drives ``req``, ``slot``, ``tag`` and ``orphan``
  from flops; the VRF's arbiter grants from them and its own state in the
  same cycle (a listed feed-through of the register file); the client's
  take goes into its own flops only, and its scoreboard read event comes
  from a flop, one cycle after the take.
- The allocation handshake and the pushes into the unit queues are arranged
  so that no path from the issue register through the commit unit's fit
  check comes back through the issue unit into a third unit (issue and
  commit chapters).
