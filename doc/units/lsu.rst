Load-store unit (``lsu``)
=========================

The load-store unit moves register groups between the vector register file
(VRF) and memory through the AXI4 manager port. This release implements
unit-stride loads and stores of any length (``VL x SEW/8`` bytes) at any byte
base address. Strided and indexed accesses are not built: they complete as a
precise trap with cause ILLEGAL and touch neither memory nor registers (see
the known-issues list). The memory-protection check point exists in the
address generator but checks nothing yet.

Files: ``rtl/lsu/lsu.f`` (design), ``rtl/lsu/lsu_chk.f`` (bound checkers,
simulation only), ``lint/lsu.vlt`` (waivers), ``dv/tests/lsu/`` (unit test).

Structure
---------

==================== ========================================================
Module               Function
==================== ========================================================
``ogv_lsu``          top: interfaces, AXI attributes, timeout report
``ogv_lsu_ld_ctl``   load queue, load slots, ordering, burst split, AR, R
``ogv_lsu_ld_data``  landing buffer, load realigner, VRF write, completion
``ogv_lsu_st_ctl``   store table, commit release, store-data reader, buffer
``ogv_lsu_st_axi``   store burst split, AW, W realigner and WSTRB, B, errors
``ogv_lsu_rot``      byte realigner (select a beat from two beats)
``ogv_lsu_pkg``      descriptors, sizing functions
==================== ========================================================

Sizes per configuration (derived in ``ogv_lsu_pkg``):

============================== ==================== ===================
Item                           edge-inference       safety-monitor
============================== ==================== ===================
bus beat (bytes)               32                   8
load queue (``uq_depth``)      4                    2
load slots (read IDs)          8                    2
landing buffer / per slot      128 / 16 beats       32 / 16 beats
read bursts outstanding        16                   4
store table entries            8                    4
store buffer                   64 beats             16 beats
write bursts outstanding       8                    2
============================== ==================== ===================

The number of load slots is the smallest of 8, ``nrd_out`` and the landing
buffer divided by one LMUL-8 group (16 beats): a slot region then holds a
whole aligned group, so an aligned load never waits for its own data to drain
before its last burst can be requested. The landing and store buffers are
``ogv_ram_1wnr`` instances (macros in the safety-monitor configuration and
wherever the array exceeds 4,096 bits).

Address generation and burst splitting
--------------------------------------

An access covers bytes ``[base, base + len)``, ``len = VL x SEW/8``. With
``BB`` bytes per bus beat and ``off = base mod BB``, it touches
``nbus = floor((off + len - 1) / BB) + 1`` bus beats from the bus-aligned
address ``base - off``; the register group has ``beats = ceil(len / BB)``
beats (the uop's ``dst_beats`` or ``src_beats``), and ``nbus`` is ``beats``
or ``beats + 1``.

Bursts are INCR with ``AxSIZE`` equal to the bus width. A burst runs from the
next bus beat to the end of the access or to the end of the 8-beat-aligned
block that contains it, whichever is first, so it has at most 8 beats and,
as 4 KB is a multiple of the block, never crosses a 4 KB boundary. An access
has at most three bursts (up to 17 bus beats). The generator issues one
burst per cycle into the AR (or AW) output register; the register is loaded
when empty or accepted and is never dropped once valid.

The per-element memory-protection check belongs where the burst is formed
(``perm_ok`` in ``ogv_lsu_ld_ctl``), before AR is loaded; it is constant
true in this release.

Loads
-----

Load queue and slots
   ``ld_uop`` feeds a queue of ``uq_depth`` instructions. The head takes the
   lowest free load slot; the slot index is the AXI read ID of all its
   bursts, so the data of one load returns in order. Two order queues of slot
   indices keep program order: one for address generation, one for the read
   stage. A load of length zero completes at the queue head without a slot
   (OK); a strided or indexed load completes there as ILLEGAL.

Memory ordering
   When a load takes its slot, its byte range is compared with every store
   held in the store table (from ``st_uop`` acceptance to its last B
   response) that is older: committed, or with an older tag. The result is a
   mask of stores the load waits for; a store's bit clears when it has all
   its B responses. No burst of the load is requested while a bit is set.
   Stores that enter the table later are younger (issue is in order), so the
   mask is complete when it is formed.

Credits and landing buffer
   A burst is requested only when a read credit is available (``ogv_credit``
   of ``nrd_out``, taken at AR load, returned at RLAST) and the slot's
   landing region has room for all its beats (reserved at AR load, released
   as the read stage reads each beat). R is therefore always accepted
   (``rready = 1``); each beat is written at the slot's next landing entry
   with its response code.

Realigner
   The read stage walks the oldest load's bus beats in order, one per cycle
   when the beat has landed and the queue after it has room. Register beat
   ``j`` is bytes ``[off, off + BB)`` of the concatenation of bus beats
   ``j + 1`` (high) and ``j`` (low): ``ogv_lsu_rot`` with shift ``off``.
   With ``off = 0`` bus beat ``j`` is register beat ``j``. With ``off > 0``
   one extra step without a read emits the last register beat when
   ``nbus = beats``. This covers loads that start and end inside one bus beat.

VRF write
   Realigned beats pass through a 4-entry queue to the write stage. Beat
   ``j`` goes to slot ``vd x BPR + j``; with ``p = par_vd[j]`` it waits until
   ``written[s][p]`` and ``rd_idle[s][p]`` (the old generation is written and
   has no pending reader), then writes with ``par = !p``. Lanes with no byte
   below ``len`` are not enabled. A lane word that is only partly below
   ``len`` (the tail) is merged with the old value first: the stage reads the
   slot through ``ld_rd`` (after the scoreboard check, so the old value is
   final), merges bytewise and writes the whole word. Requests are held with
   a stable payload until granted. A full-lane beat is written in the cycle
   it reaches the head when the port grants, so landed data is written every
   cycle when allowed.

Completion
   The load completes when its last register beat is written. The completion
   port is registered; the write stage has priority over auxiliary
   completions (zero length, unsupported, timeout), which wait a cycle.

Stores
------

Store table
   ``st_uop`` writes the store table directly (``2 x uq_depth`` entries, in
   program order); an entry stays until its last B response, so the ranges of
   all stores that may still reach memory are visible to loads.

Data reader (chaining)
   The oldest store whose data is not yet all read requests its beats in
   order through ``st_rd``, each as soon as ``written[s][par_vd[j]]`` holds
   and a store-buffer entry is free (reserved at grant). Each granted read
   pulses ``sb_st.evt_*`` with the slot and generation; the data arrives the
   next cycle and is written to the store buffer. An uncorrectable error
   (``ue``) in any lane word of the beat marks the store MCHECK with cause
   ECC_UE. The store completes when its last beat is in the buffer. A store
   of length zero completes at once; a strided or indexed store completes as
   ILLEGAL.

Release at commit
   Stores commit in program order, so only the oldest uncommitted entry can
   match ``ctl.commit_tag``; on a match it is committed and its buffer
   entries become part of the committed region. A faulted store never
   commits. Only committed stores reach AW and W.

Write side
   The AW generator splits committed stores into bursts (write credits of
   ``nwr_out``) and records each burst in a queue for B. The W stage reads
   the store buffer and builds bus beat ``k`` from register beats ``k - 1``
   (low) and ``k`` (high) with ``ogv_lsu_rot`` (shift ``BB - off``). Byte
   ``b`` of bus beat ``k`` is strobed exactly when group byte
   ``k x BB + b - off`` lies in ``[0, len)``. WLAST is set on the last beat of
   the 8-beat block or of the store. W beats of a burst are sent only after
   its AW was accepted. One AWID is used, so B returns in order; ``bready`` is
   1. ``lsu_wr_idle`` is high when no committed store waits for AW, W or B.

Flush
-----

``ctl.flush`` drops every uncommitted load and store in that cycle. Loads:
the queue, the order queues, the read stage, the realigned-beat queue and
the write stage are cleared; a slot with bursts still outstanding becomes
draining (its R beats are discarded) and is free after its last RLAST; an AR
already in the output register still goes out and is drained. Stores: the
entries after the last committed one are removed, the store-buffer write
pointer returns to the end of the committed data and a read in flight is
discarded; committed stores still go out. No completion is reported for
flushed work after the flush cycle.

Errors
------

Read errors
   A SLVERR or DECERR on a read beat faults the load with cause LOAD_SLVERR
   or LOAD_DECERR. The reported element is the lowest-indexed element with a
   byte in that bus beat (``floor(max(0, k x BB - off) / (SEW/8))`` for bus
   beat ``k`` of the access). Beats of one load return in order, so the first
   faulting beat gives the lowest element. From that beat on no register beat
   of the load is written; its remaining beats are still requested and
   drained; the completion (trap) is reported when they have landed.

Write errors
   A SLVERR or DECERR B response of a committed store produces one bus-error
   report per store (host tag, sequence number, cause STORE_SLVERR or
   STORE_DECERR) through ``buserr``. Reports queue in an ``nwr_out``-deep
   FIFO; while one is pending no new write burst starts, so the queue can
   always take one report per outstanding burst.

AXI timeout
   With ``cfg.axi_timeout`` nonzero, each load slot counts the cycles since
   its oldest outstanding burst was requested or last returned a beat, and
   the write side counts the cycles since the oldest outstanding write burst
   was requested or the previous B arrived. Reaching the limit raises one
   ``tmo_fault`` report (FSRC_AXI_TMO), also for a draining load, and a load
   still in flight completes as MCHECK with cause AXI_TIMEOUT. Loads are
   written in program order, so younger loads wait for the flush that the
   machine check causes; the timed-out slot stays draining until its data
   arrives. A write timeout only reports (the store completed at its data).
   The time an AR or AW waits for ready, and a W channel that stalls, are not
   counted.

Throughput
----------

With 8 slots of 16 landing beats, up to 128 beats (16 bursts of 8) are in
flight in the edge-inference configuration; a burst is requested per cycle
when credits and landing space allow, and consecutive loads are requested
back to back. The unit test streams the FP32 axpy memory pattern (two LMUL-8
loads and one LMUL-8 store per iteration, 16 iterations) against a
subordinate with a 100-cycle read latency and measures R-beat occupancy from
the first to the last R beat: 1.000 in the edge-inference configuration
(specification: at least 0.85), 0.275 in the safety-monitor configuration
(no target; bounded by 4 outstanding bursts and 32 landing beats). The
measurement covers the LSU alone with the register file always granting and
the scoreboard always ready; the end-to-end figure with the FMA pipes is
measured at the top level.

Bound checkers
--------------

``ogv_lsu_bind`` binds: ``ogv_lsu_ld_chk`` (AR valid held and payload stable
until ready, at most 8 beats, bus-aligned, no 4 KB crossing, at most
``nrd_out`` outstanding, R only for an ID in use and with a burst
outstanding, slot allocation only of a free slot, landing-buffer region
reservation within its size); ``ogv_lsu_st_chk`` (the
same for AW, W valid and payload stability, W only after its AW, WLAST
exactly on the last beat of each burst, at most ``nwr_out`` outstanding, B
only with a burst outstanding, bus-error report held until ready);
``ogv_lsu_buf_chk`` (store-buffer reservation within ``stb_depth``);
``ogv_lsu_port_chk`` on ``st_rd``, ``ld_rd`` and ``ld_wr`` (request held with a
stable payload until granted unless a flush withdraws it). The common FIFOs
and credit counters carry their own checkers.

Verification
------------

``dv/tests/lsu/run.py`` builds ``ogv_lsu_harness`` in both configurations
(Verilator, assertions on) and runs ``test_lsu``: directed aligned, unaligned,
one-beat, partial-lane and 4 KB-crossing accesses; 120 random loads and
stores with overlapping addresses under AXI back-pressure (cocotbext-axi
AxiRam) and random VRF-port grants; read SLVERR/DECERR with the expected
element; store B errors; read timeout; uncorrectable store data;
zero-length and unsupported accesses;
flush and reset under traffic; scoreboard generation checks; throughput.
Expected memory and register contents come from a byte-level model of the
programming model's memory semantics in ``lsu_env.py``.

An uncorrectable store-data word is injected through the harness VRF and
must give MCHECK (ECC_UE) with nothing on AW. Not covered by the unit test:
back-pressure on the bus-error report, write timeouts, and simultaneous read
and write timeouts.

Known weaknesses
----------------

- Strided and indexed accesses are not built (ILLEGAL); the MPU check is a
  placeholder.
- Loads are written to the VRF strictly in program order: a load whose data
  is late (or timed out) holds younger loads.
- An AXI timeout does not cover AR or AW waiting for ready or a stalled W
  channel; a timed-out read slot stays draining until its data arrives.
- An uncorrectable error on the old-value read of a tail merge is not
  reported by the LSU (the VRF reports it to the safety manager); the merged
  word is written with the corrected data.
- An unaligned 16-beat load needs 17 landing entries; with 16-entry slot
  regions its last burst waits until the first beat has been read out.
