Common cells
============

The common cells are the technology and protocol building blocks that every
unit uses: FIFOs, arbiters, a credit counter, the clock- and reset-crossing
cells, RAM wrappers with their macro mapping, the clock-gate wrapper, the
SECDED code, the mod-15 residue generator and the leading-zero counter. They
live in ``rtl/common/``; ``rtl/common/common.f`` lists them (package first),
``rtl/common/macro_models.f`` the simulation models of the ASAP7 memory
macros, and ``rtl/common/chk/chk.f`` the bound checkers. All paths in the
lists are from the repository root.

Conventions: one clock per cell (except the crossing cells), active-low
synchronous reset ``rst_ni`` on control state, datapath storage with enables
and no reset. Parameters are checked at elaboration.

FIFOs
-----

``ogv_fifo #(WIDTH=8, DEPTH=4)``

========== ========= ===================================================
port       direction meaning
========== ========= ===================================================
clk        in        clock
rst_ni     in        synchronous reset, active low
flush_i    in        empty the queue (overrides push and pop that cycle)
push_i     in        write ``wdata_i``; illegal while ``full_o``
wdata_i    in        [WIDTH] data to push
full_o     out       DEPTH entries held
pop_i      in        remove the head; illegal while ``empty_o``
rdata_o    out       [WIDTH] head entry (show-ahead), valid while ``!empty_o``
empty_o    out       no entry
count_o    out       [$clog2(DEPTH+1)] entries held
========== ========= ===================================================

Flop storage, any DEPTH from 1 (pointers wrap by compare, not by modulo). A
push is visible at ``rdata_o`` the next cycle; push and pop may happen in the
same cycle (also when full: the push is illegal then, see below). Flags and
count depend on state only. Illegal requests are dropped by the logic and
flagged by the checker.

``ogv_fifo_ram #(WIDTH, DEPTH, FORCE_MACRO=0)`` has the same ports and the
same cycle behaviour. Entries are stored in an ``ogv_ram_1wnr`` (one read
port, so above 4,096 bits or when forced it is a macro); a 3-entry flop output
queue with two write slots per cycle holds the head. A push bypasses the RAM
when the RAM holds nothing older and the output queue has room; otherwise it
goes to the RAM, which is read ahead (one cycle) whenever the output queue
will have room for the data. Three output entries cover the write, read and
load delay, so ``empty_o`` is low whenever ``count_o`` is nonzero and one push
and one pop per cycle are sustained. A flush drops an in-flight RAM read.

Arbiters
--------

``ogv_arb_fixed #(N)``: ``req_i[N]`` in; ``gnt_o[N]`` (one-hot), ``gnt_idx_o``
(``$clog2(N)`` bits, 1 when N is 1) and ``gnt_valid_o`` out. Combinational;
the lowest requesting index wins (``req & -req``).

``ogv_arb_rr #(N)``: ``clk``, ``rst_ni``, ``req_i[N]``, ``adv_i``; outputs as
above. The grant is combinational from the requests: the first requester at or
above the priority pointer, else the first from index 0 (two fixed-priority
arbiters). When ``adv_i`` is high with a valid grant, the pointer moves to one
past the granted index, so a requester that stays asserted is granted after at
most N-1 advanced grants to others. A grant without ``adv_i`` leaves the
pointer (use it when the grant was not taken).

Credit counter
--------------

``ogv_credit #(MAX=8, INIT=MAX)``: ``clk``, ``rst_ni``, ``take_i``, ``give_i``
in; ``avail_o`` (count nonzero) and ``count_o`` (``$clog2(MAX+1)`` bits) out.
Reset loads INIT. Take and give in one cycle leave the count unchanged.
``take_i`` is legal only while ``avail_o``; ``give_i`` is illegal when it would
raise the count above MAX. Illegal requests are dropped and flagged.

Clock and reset crossings
-------------------------

``ogv_sync_bit #(STAGES=2, RESET_VAL=0)`` (``clk``, ``rst_ni``, ``d_i``,
``q_o``): level synchronizer, STAGES flops marked ``async_reg``. Latency
STAGES cycles plus up to one.

``ogv_sync_pulse`` (``src_clk``, ``src_rst_ni``, ``pulse_i``, ``dst_clk``,
``dst_rst_ni``, ``pulse_o``): a source toggle flop, a 2-flop synchronizer and
an edge detector. ``pulse_o`` is the synchronizer's output XOR its registered
copy: for a ``pulse_i`` taken at a ``src_clk`` edge it is high for one
destination cycle starting at the second ``dst_clk`` edge after that source
edge (1 to 2 destination periods after it in simulation; one edge more when
the first synchronizer flop resolves late). Pulses must be at least three
destination cycles plus one source cycle apart, otherwise they merge. Both
levels are toggles that their side's reset clears, so reset both sides
together: a reset of one side alone after an odd number of pulses leaves the
levels different and gives one ``pulse_o`` with no ``pulse_i``. No unit of the
design instantiates the cell.

``ogv_sync_handshake #(WIDTH)`` (``src_clk``, ``src_rst_ni``, ``src_valid_i``,
``src_ready_o``, ``src_data_i``, ``dst_clk``, ``dst_rst_ni``, ``dst_valid_o``,
``dst_data_o``): four-phase (return-to-zero) request/acknowledge crossing, a
2-flop synchronizer (``ogv_sync_bit``) for each level. A transfer starts when
``src_valid_i`` and ``src_ready_o`` are high at a ``src_clk`` edge (the
accepting edge): the source registers the word and raises its request; the
destination, seeing the request high after its acknowledge was low, captures
the word, pulses ``dst_valid_o`` and raises its acknowledge (it follows the
request); the source drops the request once it sees the acknowledge high, the
destination its acknowledge once it sees the request low, and the source is
ready again once it sees the acknowledge low (``src_ready_o`` is request low
and acknowledge seen low). The source register holds the word from the
accepting edge until the next transfer; ``dst_data_o`` holds the word until
the next transfer.

Latency, with every synchronizer resolving in its first cycle (one edge of
its clock more for each one that resolves late): ``dst_valid_o`` is high for
one destination cycle starting at the third ``dst_clk`` edge after the
accepting edge (2 to 3 destination periods after it in simulation).
``src_ready_o`` is high again from the second ``src_clk`` edge after the
third ``dst_clk`` edge after the third ``src_clk`` edge after the one that
raised ``dst_valid_o`` (3 source plus 2 destination to 5 source plus 3
destination periods after that edge); a next transfer is accepted at a
``src_clk`` edge from then on. The return to idle is the cost of the
four-phase protocol: a two-phase (toggle) handshake on the same synchronizers
is ready again at the second ``src_clk`` edge after the capture, 2 to 3
source plus 2 to 3 destination cycles earlier. Measured in the common-cell
bench (``test_sync_reset``; accepting edge to ``dst_valid_o`` and to
``src_ready_o``): 15.6 to 21.3 ns and 70 to 90 ns with ``src_clk`` 10 ns and
``dst_clk`` 7.3 ns; 5.8 ns and 50 ns with 10 ns and 2.5 ns (the register
block's request crossing at 100 and 400 MHz); 23.6 ns and 57.5 ns with 2.5 ns
and 10 ns (its reply crossing). A two-phase cell on the same synchronizers,
in the same runs, is ready after 30 to 40 ns, 20 ns and 32.5 ns.

Reset. Each side's reset puts it in the acknowledged phase: the source's
request resets low and its acknowledge synchronizer high, so ``src_ready_o``
is low until the source has seen the acknowledge low; the destination's
request synchronizer and acknowledge reset high, so the destination has
taken the request as high and captures only a request it has seen low and
then high again since its reset. ``dst_valid_o`` is low in the
destination's reset. A transfer is pending from its accepting edge until the
destination captures it (the ``dst_clk`` edge that raises ``dst_valid_o``).
The rule: a reset of one side alone while no transfer is pending, with no
transfer started while it is asserted, captures and delivers no word, and the
transfers after it arrive once each, in order. Whatever phase the other side
is in (idle, or still returning to idle after the last capture), the reset
side starts acknowledged, and the protocol continues from there: the
destination captures only after it has seen the request low, which the
source raises again only on an accepted transfer; the source is ready only
after it has seen the acknowledge low, which the destination lowers only
after it has seen the request low. After a reset of the source alone the
destination sees the request low and drops its acknowledge, and the source
becomes ready; after a reset of the destination alone the source sees the
acknowledge high (``src_ready_o`` falls), drops its request if still high,
and becomes ready once the destination has seen the request low. A transfer
pending during a reset of one side is delivered at most once: dropped (a
destination reset takes it as captured) or delivered once (a source reset
after the destination saw the request); a transfer started during a reset of
the destination can be dropped the same way. A reset of both sides together,
and the start from unknown flop values, end with every control output known:
every control flop is reset, ``src_ready_o`` and ``dst_valid_o`` are low in
reset, and after the later release the destination sees the request low and
the source becomes ready.

``ogv_rst_sync`` (``clk``, ``rst_ni``, ``rst_no``): asserts ``rst_no``
asynchronously with ``rst_ni`` and releases it after two rising edges of
``clk``. It is the only cell with an asynchronous reset; every other flop uses
its output synchronously.

RAM wrappers and macro mapping
------------------------------

``ogv_ram_1rw #(WIDTH, DEPTH, FORCE_MACRO=0)`` (``clk``, ``en_i``, ``we_i``,
``addr_i``, ``wdata_i``, ``rdata_o``): single port. ``en_i & we_i`` writes;
``en_i & !we_i`` reads and ``rdata_o`` shows the word the next cycle, held
until the next read. ``rdata_o`` after a write cycle is unspecified.

``ogv_ram_1wnr #(WIDTH, DEPTH, NREAD=1, FORCE_MACRO=0)`` (``clk``, ``we_i``,
``waddr_i``, ``wdata_i``, ``re_i[NREAD]``, ``raddr_i[NREAD][AW]``,
``rdata_o[NREAD][WIDTH]``, packed): one write port, NREAD synchronous read
ports, each returning its word the cycle after ``re_i[p]`` and holding it. A
read of the address written in the same cycle returns the old word.
``AW = $clog2(DEPTH)``.

Mapping rule. When ``WIDTH * DEPTH <= 4096`` and FORCE_MACRO is 0 the wrapper
is a flop array (with NREAD read multiplexers and output registers).
Otherwise it is built from ASAP7 macros: ``ogv_ram_1rw`` from the 1RW
``fakeram7_*`` macros (pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``,
``wd_in``, ``rd_out``), ``ogv_ram_1wnr`` from NREAD copies, written together,
of the 1R1W ``fakeregfile_*`` macros (pins ``wclk``, ``wen_in``,
``waddr_in``, ``wdata_in``, ``wmask_in`` tied to all ones, ``rclk``,
``ren_in``, ``raddr_in``, ``rdata_out``). One shape is chosen per wrapper: the
one with the fewest total macro bits, then the fewest macros
(``ogv_common_pkg::pick_shape``). It is tiled ``ceil(DEPTH/d)`` rows deep (the
upper address bits decode the enables; the row of each read is registered to
select the output) and ``ceil(WIDTH/w)`` columns wide (unused top bits tied to
zero). ``ogv_ram_1rw_macro`` and ``ogv_ram_1wnr_macro`` check at elaboration
that WIDTH is at least 1 and DEPTH at least 2 and that the chosen shape
tiles the array (power-of-two macro depth, rows and columns covering DEPTH
and WIDTH). Shapes used, all present on the platform with LEF and Liberty
views:

- 1RW: fakeram7_64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256,
  2048x39.
- 1R1W: fakeregfile_32x46, 64x64, 128x64.

Examples: the safety-monitor VRF bank (WIDTH 72, DEPTH 32, NREAD 4, forced)
is 4 copies x 2 columns of fakeregfile_32x46; a 128-deep 256-bit buffer as
``ogv_ram_1rw`` is 2 rows of fakeram7_64x256.

The behavioural models in ``rtl/common/macro_models/`` (module name = macro
name) are for simulation and elaboration only; synthesis reads the macros'
LEF and Liberty files. Each named model keeps the macro's module name and
pins and instantiates one of two models of the macro body, parameterized by
words and bits: ``ogv_fakeram7_model`` (1RW) and ``ogv_fakeregfile_model``
(1R1W). Synthesis takes the macro names from the ``fake*`` entries of
``rtl/common/macro_models.f`` (``syn/config.mk``) and leaves the whole list
out of the design it reads (``syn/filelist.sh``). The platform also ships ``fakeram_*`` LEF files without
Liberty views; they are not used.

Clock gate
----------

``ogv_clk_gate`` (``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``): ``clk_o``
runs while ``en_i | test_en_i`` was high at the last falling edge of
``clk_i``. The generic model is a latch transparent while the clock is low,
followed by an AND; it is the one intended latch of the design. With
``OGV_ASAP7`` defined the platform's integrated clock gate
``ICGx1_ASAP7_75t_R`` (CLK, ENA, SE, GCLK) is instantiated instead.

Every clock gate of the design is an instance of ``ogv_clk_gate``: one per
gated region, in ``ogv_cg_region`` (clock gating chapter). ``en_i`` is the
region's enable, formed from flops of ``clk_i`` through a few gates, so it
changes only after a rising edge and settles before the next; the latch
passes it while ``clk_i`` is low and holds it while high, so ``clk_o`` has
no glitch. ``test_en_i`` is the top level's ``test_en_i``. The synthesis
flow defines ``OGV_ASAP7`` (``syn/config.mk``), so every gate of a netlist is
an ``ICGx1_ASAP7_75t_R`` cell and the clock tree synthesis builds the gated
clocks from the cells' outputs.

SECDED (72,64)
--------------

``ogv_secded_enc`` (``data_i[64]``, ``check_o[8]``) and ``ogv_secded_dec``
(``data_i[64]``, ``check_i[8]``, ``data_o[64]``, ``ce_o``, ``ue_o``,
``syndrome_o[8]``), both combinational.

The code is an odd-weight-column (Hsiao) code. Data bit i has an 8-bit column:
bits 0 to 55 take the 56 weight-3 values in ascending numerical order, bits 56
to 63 the 8 lowest weight-5 values in ascending order; check bit j has column
``1 << j``. Check bit j is the XOR of the data bits whose column has bit j set.
The syndrome is the recomputed check XOR ``check_i``: zero is clean; a data
bit's column flips that bit (``ce_o``); a single set bit is a check-bit error,
data unchanged (``ce_o``); any other value (even weight: double error; an
unused odd value: a multiple error) sets ``ue_o`` and passes the data
uncorrected.

Residue modulo 15
-----------------

``ogv_residue15 #(WIDTH)`` (``data_i[WIDTH]``, ``res_o[4]``), combinational.
The word is split into 4-bit digits (zero-extended); because 16 is 1 modulo
15, the residue is the digit sum modulo 15, formed by a balanced tree of 4-bit
end-around-carry adders. Inside the tree both 0 and 15 stand for residue 0;
``res_o`` is normalized, so residue 0 is always output as 0, never 15.

Leading-zero counter
--------------------

``ogv_lzc #(WIDTH)`` (``data_i[WIDTH]``, ``cnt_o[$clog2(WIDTH+1)]``,
``zero_o``), combinational. The word is zero-padded below its LSB to a power
of two and reduced by a log-depth tree whose nodes merge the (valid, count)
pairs of their halves. ``cnt_o`` is WIDTH when ``data_i`` is zero.

Checkers and formal proofs
--------------------------

``rtl/common/chk/common_bind.sv`` binds, at compilation-unit scope, a checker
into every instance of ``ogv_fifo`` and ``ogv_fifo_ram`` (``ogv_fifo_chk``:
no push while full, no pop while empty, count within range, full and empty
consistent with the count, count step equal to accepted push minus pop, head
stable while not popped, and data order: every accepted pop reads the oldest
entry of a shadow copy of the accepted pushes kept in the checker),
``ogv_arb_rr`` (``ogv_arb_chk``: grant one-hot, only to a requester, valid
exactly with a request, index matching, fairness within N-1 advanced grants),
``ogv_arb_fixed`` (the same checker; the arbiter has no clock, so bound into
it these are deferred immediate assertions, plus lowest-index-wins; with
``CLOCKED`` set and a clock connected, as in the common suite's arbiter
harness, they are also concurrent assertions) and ``ogv_credit``
(``ogv_credit_chk``: no take at zero, no give past MAX, range, ``avail_o``
consistent, count step, INIT in the first cycle after reset), ``ogv_sync_pulse``
(``ogv_sync_pulse_chk``: a new ``pulse_i`` only once the previous toggle has
reached the destination edge-detector register, so that no two pulses merge;
``pulse_o`` lasts one cycle) and ``ogv_sync_handshake``
(``ogv_sync_handshake_chk``: the request rises only on an accepted transfer
and falls only with the acknowledge seen high, ``src_ready_o`` stays low from
an accepted transfer until the return to idle, the source word register is
stable meanwhile, the destination captures the word only while the source
holds its request (``a_dst_capture_pending``), ``dst_valid_o`` lasts one cycle
and presents the word captured the cycle before, and two transfer counts,
accepted transfers in the source domain and captured words in the destination
domain, show no capture without a new accepted transfer (no replay) and no
``src_ready_o`` before the last accepted word was captured (no loss); a reset
of one side alone makes its count equal to the other side's, forgetting a
transfer pending then, and a reset of both clears them). The two synchronizer
checkers observe both clock domains (each property is clocked by the domain of
the signal it constrains) and are off while either reset is low (the handshake
checker also before the first reset of each side). ``src_valid_i`` high while ``src_ready_o`` is low is not an error: the
cell's handshake starts a transfer only with both high, and the cell test
drives that case.

``dv/formal/`` proves the same properties with SymbiYosys (smtbmc with yices,
mode prove, k-induction), each in a wrapper with immediate assertions:
``ogv_fifo`` (DEPTH 1, 3, 4, with a data-order property on a solver-chosen
entry and pointer invariants), ``ogv_arb_rr`` (N 3, 4, 5, with the invariant
that waited grants plus the pointer's distance to the requester stay below N),
``ogv_arb_fixed`` (N 1, 5, 8) and ``ogv_credit`` (MAX 1, 5, 8; INIT 2 and
MAX). The protocol rules (no push while full, no take at zero, and so on) are
checks on the user of a cell; the proofs instead drive illegal requests too
and show that they leave the state consistent. ``dv/formal/run_formal.sh``
runs every task and fails on any result other than a pass. ``ogv_fifo_ram``
has no formal proof; it is covered by simulation against a model.

Unit tests
----------

``dv/tests/common/run.py`` builds and runs, with Verilator and the checkers
bound: SECDED (every single-bit error of 43 words corrected, 600 random
double-bit errors detected, no report on clean words, expected values from the
code definition in Python), residue (widths 4, 27, 64, against ``% 15``), LZC
(widths 1, 53, 64), ``ogv_fifo`` (DEPTH 1, 5) and ``ogv_fifo_ram`` (DEPTH 1,
7, 96, and 16 forced into macros) with random push, pop and flush against a
deque, the RAM wrappers (flop, forced macro and size-mapped macro, 1RW and
4-read 1WNR) against a dictionary, the arbiters against a Python round-robin
model (N 1, 4, 5), the credit counter against a counter (MAX 6 and 8, INIT MAX
and 0), and the crossing cells, reset synchronizer and clock gate with two
unrelated clocks (10 ns and 7.3 ns). The handshake cell is also driven alone
with a reset of one side (``test_sync_reset``, the same in both modes): three
clock pairs (10 and 7.3 ns, 2.5 and 10 ns, 10 and 2.5 ns), each side reset
after one, two and three transfers, at 0, 1, 2, 4 and 7 source cycles after
the delivery of the last word and once the crossing is idle, three words after
each reset; it checks that the reset delivers no word, that every word arrives
once and in order, and both latency figures above edge by edge (expected from
the clock edges the test records). The combinational cells share one harness
(``ogv_comb_tb``), the arbiters another (``ogv_arb_tb``), the crossing cells a
third (``ogv_sync_tb``); the other cells are built as their own top level per
parameter set. Every run starts from random initial flop values
(``+verilator+rand+reset+2``) with a fixed seed.

These are the full runs (``run.py --full``, part of ``make test-long``). The
CI mode (``run.py``, part of ``make test``) runs every test with every check
in one build and one simulation: ``ogv_cells_tb`` holds the three harnesses
and every parameter set above side by side, and the random parts run fewer
iterations (10 random SECDED words and 200 double-bit errors, 600 residue,
500 LZC values per width, 1,200 FIFO cycles, 1,000 RAM, arbiter and credit
cycles, 30 handshake words and 20 pulses).

Not covered: the ``OGV_ASAP7`` branch of ``ogv_clk_gate`` (it needs the
platform's Liberty cell, read as a black box in synthesis); the macro models
against the real macros (the models follow the pin names and the synchronous
read of the Liberty views); metastability (the crossing tests check protocol
and ordering with unrelated clocks, not synchronizer resolution); formal
proof of ``ogv_fifo_ram``.
