Registers
=========

The register block is an AXI4-Lite subordinate (32-bit data, 12-bit byte
address) on ``pclk``. Every register is 32 bits wide at a word-aligned
address; address bits 1:0 are ignored (an access goes to the word that
holds its address, with the strobes as sent); byte strobes are honoured
for the read/write fields. Every access
responds OKAY: unmapped addresses read 0 and ignore writes, and writes to
read-only registers or fields are ignored. One read and one write may be
outstanding; the register block performs them one at a time.

Access types: RO read-only; RW read/write; W1C write 1 to clear; W1S write 1
to trigger (reads 0); WC any write clears. *Shadowed* registers are written
into a shadow set and read back from it; the core uses the applied set, which
takes the whole shadow set at once when ``CTRL.SHADOW_APPLY`` has been written
and the core reports idle (no command in flight). ``STATUS.SHADOW_PEND`` reads
1 from the apply request until that moment.

Timing: the registers live in the ``clk`` domain behind a request/acknowledge
crossing; an access takes about four ``clk`` plus four ``pclk`` cycles, and
its effect is in place when its AXI response is returned. Status and counters
read the value at the time of the access in the ``clk`` domain.

Register map
------------

========= ================= ====== ======== ======================================
offset    name              access shadowed reset
========= ================= ====== ======== ======================================
0x000     ID                RO     no       0x4F475646 ("OGVF")
0x004     VERSION           RO     no       0x00020000 (release 2.0)
0x008     CFG0              RO     no       configuration (below)
0x00C     CFG1              RO     no       configuration (below)
0x010     CTRL              W1S    no       0
0x014     STATUS            RO     no       core state
0x018     IRQ_EN            RW     no       0
0x01C     IRQ_STATUS        W1C    no       0
0x020     WDOG_LIMIT        RW     yes      0 (watchdog disabled)
0x024     AXI_TIMEOUT       RW     yes      0 (timeout disabled)
0x028     AXI_ATTR          RW     yes      0x00000033
0x030     SCRUB_CTRL        RW     yes      0 (scrubber disabled)
0x034     SCRUB_INTERVAL    RW     yes      0x00000100 (256 cycles)
0x038     CG_CTRL           RW     no       0 (clock gating on)
0x040     PERF_CYCLES       RO     no       core counter
0x044     PERF_CMDS         RO     no       core counter
0x048     PERF_FMA          RO     no       core counter
0x04C     PERF_RBEATS       RO     no       core counter
0x050     PERF_STALL        RO     no       core counter
0x060     SCRUB_STATUS      RO     no       0
0x064     SCRUB_CE          RO     no       0
0x068     SCRUB_UE          RO     no       0
0x06C     SCRUB_UE_SLOT     RO     no       0
0x080+4r  PERF_GATED(r)     RO     no       core counter
0x100+16i MPU_BASE(i)       RW     yes      0
0x104+16i MPU_LIMIT(i)      RW     yes      0
0x108+16i MPU_ATTR(i)       RW     yes      0 (region disabled)
0x200     SAF_SYND          W1C    no       0
0x204     SAF_FIRST         RO     no       0
0x208     SAF_LEVEL         RO     no       0
0x20C     SAF_INJECT        RW     no       0
0x240+4s  SAF_CNT(s)        RO, WC no       0
0x2C0+4b  SAF_RCNT(b)       RO, WC no       0
0x280     LC_CTRL           W1S    no       0
0x284     LC_STATUS         RO     no       0
0x288     LC_PASSCNT        RO, WC no       0
0x28C     LC_RESULT         RO     no       0
========= ================= ====== ======== ======================================

Region index i runs from 0 to NMPU-1 (8 in the edge-inference
configuration, 2 in the safety-monitor configuration); regions past NMPU and
the fourth word of each region are unmapped. Source index s runs from 0 to 5
(table of fault sources below); residue block index b from 0 to 11 (residue
block codes below). Clock-gating region index r runs from 0 to 6 (clock
gating chapter): 0 FMA pipe 0, 1 FMA pipe 1 (reads 0 in the
safety-monitor configuration, which has one pipe), 2 divide, 3 misc and
convert, 4 LSU load data path, 5 LSU store data path, 6 history-buffer
banks; 0x09C to 0x0BC are unmapped.

Fields
------

ID, VERSION: constants of this release. VERSION reads 0x00020000 in
release 2.0: MAJOR 2, MINOR 0, PATCH 0 (fields below); release 1.0 read
0x00010000. The driver of ``sw/`` accepts a VERSION whose MAJOR equals its
header's.

CFG0: [7:0] NLANES, [15:8] NFMA, [23:16] VLEN/64, [31:24] NMPU.

CFG1: [7:0] command queue depth, [15:8] completion queue depth, [23:16]
outstanding AXI read bursts, [31:24] outstanding AXI write bursts.

============= ============ ====== =========================================
register      bits         access meaning
============= ============ ====== =========================================
VERSION       [31:16]      RO     MAJOR: major release number (2)
VERSION       [15:8]       RO     MINOR: minor release number (0)
VERSION       [7:0]        RO     PATCH: patch number (0)
CTRL          [0]          W1S    SHADOW_APPLY: apply the shadow set at the
                                  next idle point (reads 0)
STATUS        [0]          RO     IDLE: no command in flight
STATUS        [1]          RO     TRAPPED: the unit is trapped until a
                                  clear-trap command
STATUS        [2]          RO     SHADOW_PEND: an apply is pending
STATUS        [3]          RO     WATCHDOG: the command watchdog expired
STATUS        [4]          RO     AXI_TIMEOUT: an AXI transaction timed out
STATUS        [5]          RO     ECC_CE: a corrected VRF error was seen
STATUS        [6]          RO     ECC_UE: an uncorrectable VRF error was seen
                                  (bits 3 to 6: each reads the safety
                                  manager's syndrome bit of its source, held
                                  until software clears it in SAF_SYND)
STATUS        [7]          RO     QUIESCED: ``quiesce_ack_o`` is high (the
                                  block is quiesced; clock gating chapter)
IRQ_EN        [0]          RW     DONE enable
IRQ_EN        [1]          RW     FAULT enable
IRQ_STATUS    [0]          W1C    DONE: a command with the IRQ flag committed
IRQ_STATUS    [1]          W1C    FAULT: the safety manager received a fault
                                  report
WDOG_LIMIT    [31:0]       RW     watchdog limit in ``clk`` cycles; 0
                                  disables the watchdog; must exceed the
                                  longest run of one command plus the
                                  memory latency (programming model,
                                  Machine checks)
AXI_TIMEOUT   [31:0]       RW     AXI transaction timeout in ``clk`` cycles;
                                  0 disables it
AXI_ATTR      [3:0]        RW     ARCACHE (reset 0011: normal, bufferable)
AXI_ATTR      [7:4]        RW     AWCACHE (reset 0011)
AXI_ATTR      [10:8]       RW     ARPROT (reset 0)
AXI_ATTR      [14:12]      RW     AWPROT (reset 0)
PERF_CYCLES   [31:0]       RO     ``clk`` cycles counted by the core
PERF_CMDS     [31:0]       RO     commands retired, whatever the status
                                  (OK, TRAP, MCHECK, FLUSHED)
PERF_FMA      [31:0]       RO     FMA beats executed
PERF_RBEATS   [31:0]       RO     AXI read data beats received
PERF_STALL    [31:0]       RO     issue stall cycles
CG_CTRL       [0]          RW     DIS: 1 keeps the clock of every gated
                                  region running (gating off), except
                                  during a quiesce request; acts about two
                                  ``clk`` cycles after the write
PERF_GATED(r) [31:0]       RO     ``clk`` cycles with region r's clock
                                  gated (functional enable low), wraps
                                  modulo 2^32
MPU_BASE(i)   [31:0]       RW     first byte address of region i
MPU_LIMIT(i)  [31:0]       RW     last byte address of region i (inclusive)
MPU_ATTR(i)   [0]          RW     EN: region enabled
MPU_ATTR(i)   [1]          RW     RD: reads permitted
MPU_ATTR(i)   [2]          RW     WR: writes permitted
SAF_SYND      [5:0]        W1C    sticky bit per fault source (bit s =
                                  source s)
SAF_FIRST     [2:0]        RO     SRC: source of the first error
SAF_FIRST     [5:4]        RO     PIPE: FMA pipe, 3 for divide/convert
SAF_FIRST     [10:8]       RO     LANE
SAF_FIRST     [15:12]      RO     BLOCK (residue block, below)
SAF_FIRST     [16]         RO     SUB: 32-bit sub-datapath
SAF_FIRST     [31]         RO     VALID: a first error is recorded
SAF_LEVEL     [1:0]        RO     current fault level (= ``fault_level_o``)
SAF_INJECT    [0]          W1S    ARM: inject once with the fields below
                                  (reads 0)
SAF_INJECT    [2:1]        RW     TARGET: 0 residue, 1 VRF ECC single bit, 2
                                  VRF ECC double bit, 3 lane data (a result
                                  bit of a lane-compare diagnosed pass)
SAF_INJECT    [5:4]        RW     PIPE: FMA pipe, 3 for divide/convert
SAF_INJECT    [10:8]       RW     LANE
SAF_INJECT    [15:12]      RW     BLOCK (residue target, block codes below)
SAF_INJECT    [16]         RW     SUB: 32-bit sub-datapath (residue target)
SAF_CNT(s)    [7:0]        RO, WC reports of source s (what one report is:
                                  Fault sources and levels), saturating at
                                  255; any write clears it
SAF_RCNT(b)   [7:0]        RO, WC residue reports of block code b (any pipe,
                                  lane, sub-datapath), saturating at 255;
                                  any write clears it
LC_CTRL       [0]          W1S    ARM: run the lane-compare diagnostic on
                                  the next FMA-pipe instruction (reads 0;
                                  ignored while BUSY)
LC_STATUS     [0]          RO     BUSY: armed or running
LC_STATUS     [1]          RO     DONE: the last diagnostic finished (its
                                  instruction completed, or was taken and
                                  not diagnosed); 0 after a flush of the
                                  diagnosed instruction before it completed
LC_STATUS     [2]          RO     MISMATCH: the last diagnostic mismatched
LC_STATUS     [3]          RO     NOT_DIAG: the last instruction taken could
                                  not be diagnosed (FP64 with one lane)
LC_PASSCNT    [15:0]       RO, WC diagnosed instructions that completed
                                  with no mismatch, saturating at 65,535;
                                  any write clears it
LC_RESULT     [7:0]        RO     PASSES: passes the last diagnostic
                                  compared (all passes of all beats of its
                                  instruction), saturating at 255
LC_RESULT     [11:8]       RO     BEAT: destination beat index (mod 16) of
                                  the first mismatching pass
LC_RESULT     [14:12]      RO     PAIR: even lane of the lowest mismatching
                                  pair in that pass (0 with one lane)
LC_RESULT     [17:16]      RO     PASS: that pass's number within its beat
                                  (0 to 3)
LC_RESULT     [18]         RO     RES: the pair's results differed in that
                                  pass
LC_RESULT     [19]         RO     FLAGS: the pair's flags differed in that
                                  pass
LC_RESULT     [22:20]      RO     PPB: passes per beat of the diagnosed
                                  instruction (2, or 4 for FP16 and BF16)
LC_RESULT     [31]         RO     VALID: the fields describe the last
                                  diagnostic, which completed
============= ============ ====== =========================================

All other bits are reserved: they read 0 and ignore writes.

Fault sources and levels
------------------------

= ============= ============================== =====
s source        reported by                    level
= ============= ============================== =====
0 RESIDUE       residue checkers (any port)    2
1 ECC_CE        VRF, corrected single error    1
2 ECC_UE        VRF, uncorrectable error       2
3 WATCHDOG      command front end watchdog     3
4 AXI_TMO       load-store unit AXI timeout    3
5 LANE_CMP      lane-compare diagnostic        2
= ============= ============================== =====

``SAF_LEVEL`` and ``fault_level_o`` are the highest level among the sources
whose ``SAF_SYND`` bit is set (0 when none): they hold until software clears
those bits. ``SAF_FIRST`` records the first report after ``SAF_SYND`` was last
all clear (the lowest source index when several report in the same cycle, and
the lowest residue port among residue reports); it keeps its value until a
``SAF_SYND`` write leaves no bit set, which clears VALID. A report in the same
cycle as the clear of its source wins (the bit stays set). Each reporting
cycle counts once per source, also when several residue ports report in that
cycle.

For the ECC sources (1 and 2), ``SAF_FIRST.SUB`` is 1 when the report
came from the register-file scrubber's walk alone, 0 when an instruction
read or a history restore found the error (register file chapter, Scrubber,
Reporting); ``SAF_FIRST.PIPE`` and ``BLOCK`` are 0.

ECC_UE (source 2) makes one report per instruction whose register-file
reads return an uncorrectable lane word, however many such reads it makes
(a read request held after its instruction's flush reports nothing), one
per scrubber walk read that finds one (once per pass), and one per history
restore that writes back an uncorrectable word not yet reported
(programming model, Instruction semantics, exceptions and traps, and
Machine checks). Reports formed in one cycle are each counted: the register
file presents the first in that cycle, with the fault latency of
Interrupts, and the others in the following cycles, one per cycle;
SAF_CNT(2) counts every one.

Residue block codes (BLOCK): 0 formatter, 1 aligner (first stage), 2
multiplier, 3 adder, 4 normalizer, 5 rounder, 6 divide, 7 convert rounder, 8
aligner (second stage, with the bits shifted below the field), 9 leading-zero
anticipator, 10 convert integer-to-FP normalizer, 11 convert FP-to-integer
path (alignment shift, increment and sign). Codes 0 to 5, 8 and 9 are FMA
lane blocks (PIPE an FMA pipe), 6, 7, 10 and 11 report with PIPE 3. SUB names
the 32-bit sub-datapath of an FMA lane: 0 the wide path (FP64, or the low
32-bit element), 1 the narrow path (the high element); for the divide unit the
lane's half, for the convert blocks the converter slot (0: the 64-bit slot,
also the low element of a 16- or 32-bit pair; 1: the high element). Each
cycle in which at least one residue checker of block b reports counts once in
SAF_RCNT(b) (and once in SAF_CNT(0)); several blocks reporting in one cycle
each count.

Error injection
---------------

A write of ``SAF_INJECT`` with ARM set stores the fields and sends one
one-cycle injection request (``ogv_safety_pkg::inject_t``) to the units; the
unit selected by TARGET, PIPE and LANE acts on it once, at its next
operation. A write without ARM only updates the fields.

TARGET 0 (residue) with an FMA pipe (PIPE below NFMA), a LANE below NLANES,
an FMA block code (0 to 5, 8, 9) and SUB arms a flip of one bit of that
checker's output-side residue in that lane; the checker applies it once, at
the next valid beat it checks (for a narrow-path checker: the next beat of a
32-bit or 16-bit format), and reports one residue error: SAF_SYND bit 0,
SAF_FIRST with PIPE, LANE, BLOCK and SUB as written, SAF_CNT(0) and
SAF_RCNT(BLOCK) + 1, and the instruction of that beat completes MCHECK with
cause RESIDUE (unless it is flushed). A later arming write naming the same
FMA pipe and lane replaces that lane's flip not yet applied; with a BLOCK
that is no FMA checker it then arms nothing.

TARGET 0 with PIPE 3, a LANE below NLANES and BLOCK 6 (divide) arms both
residue checks of that divide lane's half SUB (divide and square root
chapter, Faults and injection). With BLOCK 7, 10 or 11 (convert) it arms a
flip of one bit of that checker's observed residue in the converter of that
lane, slot SUB: the checker applies it once, at the next conversion it
checks (7: an FP destination, 10: an integer source, 11: an integer
destination, in that slot; slot 1 only for pairs of 16- and 32-bit types),
and reports one residue error: SAF_SYND bit 0, SAF_FIRST with PIPE 3, LANE,
BLOCK and SUB as written, SAF_CNT(0) and SAF_RCNT(BLOCK) + 1, and the
instruction of that conversion completes MCHECK with cause RESIDUE (unless
it is flushed, or an uncorrectable VRF error of the instruction makes it
MCHECK with cause ECC_UE). A later arming write naming the converter of
that lane with BLOCK 7, 10 or 11 replaces that converter's flip not yet
applied (misc and convert pipe chapter, Residue checking); a divide half is
armed by a write naming it. Any other arming write (another PIPE, a LANE at
or above NLANES, PIPE 3 with another BLOCK) injects nothing and leaves every
armed flip as it was.

TARGET 3 (lane data) with an FMA pipe, a LANE below NLANES and SUB arms a
flip of result bit ``32 x SUB`` of that lane at the pipe's writeback stage,
applied once, at the next pass of a lane-compare diagnosed instruction in
that pipe (BLOCK is ignored). The pair's copies then differ: one lane-compare
report (SAF_SYND bit 5, SAF_CNT(5) + 1) and the instruction completes MCHECK
with cause LANE_CMP. Any new arming write to that pipe replaces a flip not
yet applied (a write with another TARGET disarms it).

Lane-compare diagnostic
-----------------------

A write of LC_CTRL with ARM while LC_STATUS.BUSY is 0 arms the diagnostic
for the next FMA-pipe instruction and clears LC_STATUS (apart from BUSY,
which it sets) and LC_RESULT; LC_PASSCNT keeps counting across diagnostics.
What the registers read once BUSY is 0 again:

=============== ======================= ============ ===============================
outcome         LC_STATUS               LC_PASSCNT   LC_RESULT
=============== ======================= ============ ===============================
equal           DONE                    +1           VALID, PASSES, PPB; BEAT, PAIR,
                                        (saturating) PASS, RES and FLAGS 0
mismatch        DONE, MISMATCH          unchanged    VALID, PASSES, PPB, and BEAT,
                                                     PAIR, PASS, RES, FLAGS of the
                                                     first mismatching pass
flushed         0                       unchanged    0
not diagnosed   DONE, NOT_DIAG          unchanged    0
=============== ======================= ============ ===============================

Outcomes: *equal*, the diagnosed instruction completed and the copies
matched on every pass; *mismatch*, it completed and at least one pass
mismatched; *flushed*, it was flushed before it completed; *not diagnosed*,
the instruction taken is FP64 with one lane.

PASSES counts every pass of every beat step of the instruction, whatever the
elements' activity: ``npass x steps``, with steps the destination beats (a
widening instruction: twice its source beats, as the sequencer steps it) and
``npass`` 2, or 4 for FP16 and BF16 (a VL of 0 is one step). The instruction
of a mismatch completes MCHECK (cause LANE_CMP); a mismatch is also a fault
report (SAF_SYND bit 5, SAF_FIRST, SAF_CNT(5)), SAF_FIRST.SUB holding bit 0
of the pass (LC_RESULT.PASS has both bits). A write of LC_PASSCNT in the
cycle a diagnostic completes with no mismatch leaves it at 1.

Interrupts
----------

``irq_done_o`` = IRQ_STATUS.DONE and IRQ_EN.DONE; ``irq_fault_o`` =
IRQ_STATUS.FAULT and IRQ_EN.FAULT; both registered in the ``clk`` domain. A
fault report reaches ``fault_level_o`` one ``clk`` cycle after the checker's
report and ``irq_fault_o`` three cycles after it (the specification's limit
is 8); both figures are measured by the register-block test.

Scrubber
--------

The register-file scrubber (register file chapter, Scrubber) reads one
register beat (slot, ``reg x BPR + beat``; 64 slots in both shipped
configurations) every ``max(CYCLES, 16)`` cycles while ``SCRUB_CTRL.EN`` is
applied, writes corrected lane words back, and reports its errors as ECC
faults (above). Writing ``SCRUB_CTRL`` or ``SCRUB_INTERVAL`` changes the
shadow set only; ``CTRL.SHADOW_APPLY`` makes it take effect at the next idle
point. The status registers read the scrubber's state at the time of the
access; only a reset clears them. A full pass takes at most
``64 x max(CYCLES, 16) + 8`` cycles when it writes nothing back.

================ ======= ====== ==============================================
register         bits    access meaning
================ ======= ====== ==============================================
SCRUB_CTRL       [0]     RW     EN: the scrubber runs (applied with the shadow
                                set)
SCRUB_INTERVAL   [15:0]  RW     CYCLES: cycles between walk reads; a value
                                below 16 (the shortest interval, 0 included)
                                acts as 16
SCRUB_STATUS     [15:0]  RO     POS: slot the walk reads next
SCRUB_STATUS     [31:16] RO     PASSES: walk passes completed, saturating at
                                65,535
SCRUB_CE         [31:0]  RO     walk reads that found a corrected lane word
                                and reported it, saturating at 2^32 - 1
SCRUB_UE         [31:0]  RO     walk reads that found an uncorrectable lane
                                word, saturating at 2^32 - 1
SCRUB_UE_SLOT    [15:0]  RO     SLOT: slot of the last walk read with an
                                uncorrectable lane word
SCRUB_UE_SLOT    [31]    RO     VALID: SLOT holds a slot (set by the first
                                such read after reset)
================ ======= ====== ==============================================

All other bits of these registers are reserved (read 0, writes ignored).

Software view
-------------

``sw/ogv_regs.h`` gives these addresses and fields as C macros;
``sw/ogv_driver.h`` and ``sw/ogv_driver.c`` are a small driver (init, shadow
apply, status, fault clear, residue injection and the per-block residue
counters, lane-data injection, lane-compare arm and result, a lane-compare
run that arms, waits and returns LC_STATUS, LC_RESULT and LC_PASSCNT,
command push).
