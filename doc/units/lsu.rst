Load-store unit (``lsu``)
=========================

The load-store unit moves register groups between the vector register file
(VRF) and memory through the AXI4 manager port. This release implements
unit-stride accesses of any length (``VL x SEW/8`` bytes) at any byte base
address, strided accesses (element-aligned addresses, any signed stride,
addresses wrapping at 32 bits), indexed loads and stores (gathers and
scatters: element ``i`` at ``base + VS2[i]``, see Indexed loads and Indexed
stores) and the memory protection unit (MPU).

Files: ``rtl/lsu/lsu.f`` (design), ``rtl/lsu/lsu_chk.f`` (bound checkers,
simulation only), ``lint/lsu.vlt`` (waivers), ``dv/tests/lsu/`` (unit test),
``syn/wrap/ogv_lsu_syn.sv`` (flat-port synthesis wrapper, see Timing).

Structure
---------

==================== ========================================================
Module               Function
==================== ========================================================
``ogv_lsu``          top: interfaces, AXI attributes, timeout report
``ogv_lsu_ld_ctl``   load queue, slot allocation, order queues, memory
                     ordering, index-reader feed, auxiliary completions
``ogv_lsu_ld_eaq``   load access-fault scan (scan order queue, scan hold)
                     and the element-address queue of indexed loads
``ogv_lsu_ld_ar``    burst generator: burst split, scan check point, read
                     credits, landing-buffer space, AR
``ogv_lsu_ld_slots`` load-slot table: slot state, descriptors, landed
                     beats, older-store masks, landing write pointers, R
                     acceptance, read timeout
``ogv_lsu_ld_carry`` carried boundary beats of consecutive unit-stride
                     loads (candidates, carry slots)
``ogv_lsu_ld_data``  landing buffer (a carried beat in place of its
                     entry), load realigner, VRF write register with tail
                     merge, completion
``ogv_lsu_idx``      index reader: index register group through a shared
                     VRF read port, element addresses (one instance for
                     loads and one for stores)
``ogv_lsu_rd_share`` two clients on one shared VRF read port
``ogv_lsu_st_ctl``   store table, access-fault scan, commit release,
                     store-data reader, store buffer, element-address
                     buffer, completion
``ogv_lsu_st_fwd``   store-data forwarding: match of the result buses
                     with the beat the reader waits for, data register
``ogv_lsu_st_axi``   store burst split, AW with one AWID per store-table
                     entry, write order across IDs, W realigner and WSTRB,
                     B per ID, errors
``ogv_lsu_scan``     access-fault scanner (misaligned element, MPU), one
                     instance for loads and one for stores
``ogv_lsu_mpu``      MPU checks: byte check of one bus beat, range check
``ogv_lsu_rot``      byte realigner (select a beat from two beats)
``ogv_lsu_ld_seg``   load field distribution: stream beats of a segmented
                     or fault-only-first load to field beats, filler
                     beats, trim and segment index of a fault
``ogv_lsu_st_seg``   store gather: field beats of a segmented store to
                     stream beats in the store buffer
``ogv_lsu_xpose``    field distribution network: two-half block buffer,
                     table-driven byte gather (both directions)
``ogv_lsu_pkg``      descriptors (``acc_desc``: the one descriptor of a
                     load-queue head and a new store entry), sizing
                     functions
==================== ========================================================

Sizes per configuration (derived in ``ogv_lsu_pkg``):

============================== ==================== ===================
Item                           edge-inference       safety-monitor
============================== ==================== ===================
bus beat (bytes)               32                   8
load queue (``uq_depth``)      4                    2
load slots (read IDs)          8                    4
landing buffer (shared)        128 beats            32 beats
read bursts outstanding        16                   4
store table entries            8                    4
store buffer                   64 beats             16 beats
write bursts outstanding       8                    2
MPU regions                    8                    2
============================== ==================== ===================

The number of load slots is the largest power of two within ``nrd_out`` and
8. The landing buffer is one circular buffer shared by the slots; the
landing and store buffers are ``ogv_ram_1wnr`` instances (macros in the
safety-monitor configuration and wherever the array exceeds 4,096 bits).

Address generation and burst splitting
--------------------------------------

A unit-stride access covers bytes ``[base, base + len)``, ``len = VL x
SEW/8``. With ``BB`` bytes per bus beat and ``off = base mod BB``, it
touches ``nbus = floor((off + len - 1) / BB) + 1`` bus beats from the
bus-aligned address ``base - off``; the register group has ``beats =
ceil(len / BB)`` beats (the uop's ``dst_beats`` or ``src_beats``), and
``nbus`` is ``beats`` or ``beats + 1``.

Bursts are INCR with ``AxSIZE`` equal to the bus width. A read burst runs
from the next bus beat for up to 8 beats, to the end of the access or to the
next 4 KB boundary, whichever is first, so that a load whose first beat is
carried (Loads, Carried boundary beat) needs no more bursts than an aligned
one. A write burst runs from the next bus beat to the end of the access or to
the end of the 8-beat-aligned block that contains it, whichever is first, so
it has at most 8 beats and, as 4 KB is a multiple of the block, never crosses
a 4 KB boundary. A strided
access has one single-beat burst per element, at the element's bus beat.
The generator issues one burst per cycle into the AR (or AW) output
register; the register is loaded when empty or accepted and is never
dropped once valid. Bus-beat addresses wrap at 32 bits.

Indexed loads (gathers)
-----------------------

An indexed load reads element ``i`` from ``base + VS2[i]``: the index
register group ``VS2`` has the load's element width ``SEW``, its elements are
unsigned byte offsets (an FP64 index is taken modulo ``2^32``), and the sum
wraps at 32 bits. Each element address must be a multiple of ``SEW/8``.

Index reader
   ``ogv_lsu_idx`` takes the indexed loads in slot-allocation (program)
   order. For register beat ``j`` of ``VS2`` (slot ``vs2 x BPR + j``) it waits
   until ``written[s][par_vs2[j]]`` holds (``par_vs2[j]`` is the beat's
   two-bit generation, one of the scoreboard's four; the index chains from
   its producer, FMA or load, at beat granularity) and its index buffer has room
   for the beat (three beats: those buffered and the one in
   flight), then requests the beat through ``ld_rd``, the
   load's shared VRF read port (round-robin among the shared clients of the
   bank, so a held request is granted within ``SH_WAIT_BOUND`` cycles, the
   round robin's ``NSH`` plus one for the scrubber). The request is
   decided one cycle ahead and leaves the unit from a register (see Shared
   read ports): a beat seen written in cycle ``t`` is requested on the port
   in ``t + 1``, and a reader whose beat is granted in ``t`` has its next
   beat, when written, on the port in ``t + 1``, so the index beats of an
   access stream at one per granted cycle. Every granted
   index read pulses ``sb_ld.evt_*`` with its slot and two-bit generation
   in the cycle after the grant (a register of ``ogv_lsu``), and the
   issue stage counts the index reads of an indexed load (``vs2``, source
   beats), so a younger writer of ``VS2`` waits for them (WAR). The beat
   arrives the cycle after the grant; the reader then emits one element
   address per cycle, ``base + VS2[i]``, registered, in element order.
   Index chaining: an index beat written by its producer in cycle ``W``
   (visible from ``W + 1``) is granted in ``W + 2`` at the earliest (one
   cycle more than with a combinational request), its read event is in
   ``W + 3`` and its first element address is valid in ``W + 5``; the
   first index beat of an access that reaches the head of the reader's
   queue in cycle ``t`` is requested on the port in ``t + 2`` at the
   earliest. The tail merge of
   the write stage shares ``ld_rd`` (``ogv_lsu_rd_share``, see Shared read
   ports). An
   uncorrectable error (``ue``) in a lane word of an index beat makes the
   load complete as MCHECK with cause ECC_UE (before an access fault or a
   read error); its elements are still checked and requested. An index
   beat that is not yet read when a faulting load completes is not checked.
   The reader keeps the error as a flag of the load slot (of the
   store-table entry, for the store's reader) that belongs to the access
   holding the entry and to no other: the flag is cleared whenever the
   entry is allocated to an access of any kind and at every flush (the
   accesses whose index beats are still read are all flushed; an access
   that survives a flush has completed without the flag), so only the
   indexed access that read the uncorrectable beat completes MCHECK, and
   every later access of the slot or entry completes on its own status
   (``ogv_lsu_idx_chk``).

Requests (no merging)
   An indexed load is one step per element, like a strided load: the scan
   checks element ``i`` for alignment and MPU permission, and only then is
   its request formed. Each element is its own single-beat read burst:
   ``ARADDR`` the element address, ``ARSIZE = log2(SEW/8)``, ``ARLEN = 0``,
   the load slot's ID. Consecutive elements in one bus beat are not merged
   into one request: every element costs one read credit and one landing
   entry. The element's byte offset in its bus beat is kept per landing entry
   (written when the AR register is loaded), and the read stage places the
   element at group byte ``i x SEW/8`` as for a strided load.

Element addresses in order
   The scan consumes the reader's element addresses in order (the scan
   of an indexed load waits for the next address), and pushes the address of
   each element it found permitted into the element-address queue (16
   entries in the edge-inference configuration, 4 in the safety-monitor one)
   that the AR generator pops, one per burst. The scan checks only when that
   queue has room for the results still in its pipeline. After a fault the
   scan still consumes the load's remaining addresses without checking them
   (and pushes none), so the reader's stream stays aligned with the loads. A
   slot is not reallocated while the scan holds it.

Several requests in flight
   Elements are requested back to back, one per cycle, while the scan is
   ahead, a read credit is free and the landing buffer has room; there is no
   wait for a response. The bound is the read credits (``nrd_out``): at most
   16 element reads (4 in the safety-monitor configuration) are outstanding.
   The sustained rate is therefore at most one element per cycle and at
   most ``nrd_out / L`` elements per cycle for a read latency of ``L``
   cycles; see Throughput for the measured figure.

Ordering
   An indexed load waits for every older store until its last B response,
   as a strided load does (its element addresses are not known when its
   slot is taken).

Faults
   A misaligned or not-permitted element ``f`` is found by the scan before
   its request is formed, so no request of element ``f`` or of a later
   element is issued. The requests of elements below ``f`` are issued, and a
   SLVERR or DECERR on one of them is reported when its element is below
   ``f`` (the read error of the lowest element wins); see Errors. The
   trapping load's destination is restored at commit by the history buffer.

Indexed stores (scatters)
-------------------------

An indexed store writes element ``i`` of ``VD`` to ``base + VS2[i]``, with
the index rules of the indexed loads (width ``SEW``, unsigned, sum wrapping
at 32 bits, element addresses multiples of ``SEW/8``).

Index reader
   A second ``ogv_lsu_idx`` reads the index groups of indexed stores in
   store-table order through ``st_rd``, the store's shared VRF read port,
   which it shares with the store-data reader (``ogv_lsu_rd_share``), with
   the request rule and the index chaining of the load's index reader. Its
   granted reads pulse ``sb_st.evt_*`` in the cycle after the grant, like
   the data reads (one event register for both), and the issue
   stage counts the index reads of an indexed store (``vs2``, source beats).

Element-address buffer
   The store scan consumes the element addresses in order, checks each for
   alignment and write permission, and writes the address of each permitted
   element into the element-address buffer: an ``ogv_ram_1wnr`` of ``16 x BB``
   32-bit words (512 in the edge-inference configuration, 128 in the
   safety-monitor one: one LMUL-8 scatter of 8-bit elements, since a scatter
   commits only once all its element addresses are in), written in
   program order, with two read ports, one for AW and one for W. The scan
   checks an element only when the buffer has room for it and the results in
   its pipeline; entries are freed as both AW and W pass them. A flush
   returns the write pointer to the end of the committed stores' addresses
   (a committed scatter has all its elements in the buffer).

Completion and release
   An indexed store completes when its data is in the store buffer and its
   scan has consumed every element address: OK, TRAP (MISALIGNED or
   STORE_PERM at the lowest faulting element) or MCHECK (ECC_UE on a data or
   index beat, which comes first). Only a committed scatter reaches AXI, as
   every store; a faulted one never commits and writes nothing.

Requests (no merging)
   The AW generator issues one single-beat burst per element, in element
   order: ``AWADDR`` the element address, ``AWSIZE = log2(SEW/8)``,
   ``AWLEN = 0``; the W stage places the element at its offset in the bus
   beat with ``WSTRB`` the element's bytes. Consecutive elements are not
   merged. All bursts of a scatter carry the AWID of its store-table entry
   and leave in element order, so a later element to the same address is
   written after an earlier one and its value is the one left in memory
   (AXI keeps the order of writes with one ID). A SLVERR or DECERR B
   response of a committed scatter is a bus-error report (BUS_ERROR
   response), once per store.

Ordering
   Loads wait for an older indexed store as for a strided one (it counts as
   covering all of memory), until its last B response.

Shared read ports
   ``ogv_lsu_rd_share`` puts two clients on one shared VRF read port: the
   tail-merge read and the index reader on ``ld_rd``, the store-data reader
   and the index reader on ``st_rd``. The port's ``req`` and ``slot`` are a
   register of ``ogv_lsu_rd_share``, so they leave the unit from flops and
   the register file's arbiter grants from them in the same cycle. Every
   client offers, each cycle, its request for the next cycle, decided from
   its state after this cycle's grant (the beat after a granted one, else
   the same beat) and from the scoreboard view of this cycle: a written
   flag seen in ``t`` still holds in ``t + 1``, because its generation's
   number is reused only after the client's read event. When the register
   is free (empty, or granted in this cycle) it loads one offer; when both
   clients offer they alternate, the one loaded last going second. A loaded
   request is held, with its slot, until the VRF grants it, also when a
   flush withdraws the client's work (the VRF's port rule); that grant
   reaches no client, and no offer is loaded before it. A flush cycle loads
   no offer and passes no grant to a client. The grant (the take) goes only
   into the client's own registers (its beat pointer, the data-arrival
   flag, the store-buffer reservation, the merge state) and into the read
   event register, whose output is the scoreboard read event of the next
   cycle. Each offer carries the completion-queue tag of its access (the
   load of the merge, the load or store of the index beat, the store of the
   data beat), which the register drives on the port's ``tag`` with the
   slot; the register file reports an uncorrectable read once per tag. The
   port's ``orphan`` is the register's orphan flop: 1 from the cycle after a
   flush that found the loaded request waiting until its grant, and 0
   otherwise (a request granted in the flush cycle is not orphaned), so the
   register file reports no error of a read whose access was flushed.

Segmented and fault-only-first accesses
---------------------------------------

Segmented loads and stores (``NF = n - 1 > 0``, unit stride and strided) and
fault-only-first loads (programming model, Segmented accesses and
Fault-only-first loads) use the burst, landing, store-buffer and AXI paths
of the other accesses unchanged; what is new is a transposition between the
memory order of the elements and the register groups, in
``ogv_lsu_ld_seg`` (loads) and ``ogv_lsu_st_seg`` (stores), both built on
the field distribution network ``ogv_lsu_xpose``.

Terms. ``E = BB / esz`` elements per beat (``esz = SEW/8``), ``G = LMUL x
BPR`` beats per register group, ``bf = ceil(VL x esz / BB)`` beats touched
per field group. The *memory stream* of an access is its ``VL x n``
elements ``e = i x n + f`` in memory order; for unit stride it is the bytes
``[base, base + len)``, ``len = VL x n x esz``, exactly a unit-stride access
of that length. The *stream beats* are its register-beat-sized pieces:
stream beat ``q`` holds stream bytes ``[q x BB, (q + 1) x BB)``; there are
``nq = ceil(len / BB)``. Stream beats ``k x n .. k x n + n - 1`` (block
``k``) hold segments ``k x E .. k x E + E - 1``, which are exactly beat
``k`` of every field group.

Register span. Issue, the scoreboard, commit and the history buffer see a
segmented access as one access of the span ``VD .. VD + n x LMUL - 1``
(contiguous, since field ``f`` is the group ``VD + f x LMUL``): the front end
sets ``dst_beats`` of a load and ``src_beats`` of a store to
``(n - 1) x G + bf``, the span beats from the first beat of field 0 to the
last touched beat of field ``n - 1`` (zero at ``VL = 0``: such an access
touches no beat, writes or reads nothing and completes OK at once, as any
access of length zero). Every span beat is checked, counted and
written (or read) like the beat of any group: WAW and WAR per beat hold on
every field group, and the history-buffer reservation (``dst_beats``) covers
all of them. The span beats ``k >= bf`` of fields ``0 .. n - 2`` (none when
``VL = VLMAX``) are *filler beats*: a load writes them with no lane enabled
(the beat keeps its value, its write event and history save happen as for
any write), and a store reads them (read event) without keeping the data.
A non-segmented fault-only-first load has ``n = 1`` and no filler beats.

Load memory side. The load slot's descriptor is that of a unit-stride load
of ``len`` bytes and ``nq`` register beats (``beats``), so the scan (MPU per
element before a burst), the burst generator (INCR bursts of up to 8 beats,
never crossing 4 KB, read credits, landing-buffer reservation), the carried
boundary beat, the memory-ordering check and the realigner run as for any
unit-stride load and produce the stream beats in order, one per cycle. The
descriptor also holds ``n``, ``LMUL``, VL, FOF and the span count. A
strided segmented load is a strided access of the ``VL x n`` stream
elements: element ``e = i x n + f`` at ``base + i x stride + f x esz``
(the scan, the burst generator and the read stage step the address by
``esz`` inside a segment and by ``sgap = stride - (n - 1) x esz`` after its
last field, with a field counter each, ``ogv_lsu_pkg::str_step``), each
checked for alignment and permission by the scan and read by a single-beat
burst at its bus beat, as every strided element; the read stage packs the
elements into the stream beats. The fields of one segment are therefore
not merged into one burst (see Known weaknesses).

Field distribution network (``ogv_lsu_xpose``). A block buffer of two
halves of ``MAX_NF = 8`` beats each (2 x 8 x 32 bytes in the edge-inference
configuration, 2 x 8 x 8 in the safety-monitor one, flops), written one
beat per cycle, and a gather of one output beat per cycle: byte ``b`` of
output beat ``r`` is one byte of the half being read, chosen by a byte
index from a constant table over ``(n, SEW, r, b)``, built at elaboration
(no divider in the logic) and registered one cycle ahead, so the data path
is the byte index into a 512-to-1 (64-to-1) byte multiplexer into the output
register. Load direction: output beat ``f`` byte ``b`` is stream element
``(b div esz) x n + f`` of the block. Store direction: output beat ``r`` byte
``b`` is field ``(e mod n)``, element ``e div n``, of the block, with ``e =
r x E + b div esz``. One half fills while the other is read, so a block of
``n`` beats in and ``n`` out passes at one beat per cycle in steady state.

Load distribution (``ogv_lsu_ld_seg``). Sits between the realigned-beat
queue and the VRF write stage. The stream beats of a segmented or
fault-only-first load leave the queue into the network (other loads pass
the queue directly to the write stage, after the network has emptied, so the
write order stays program order). Two loads may be in the network: the next
one starts filling a half once the previous one has all its stream beats in
(its attributes and fault state, then final, are kept for the emitter until
its last span beat has left), so consecutive segmented loads stream without
a gap at their boundary. For every block ``k < bf`` it emits the
``n`` field beats ``(k, f)``, span beat ``j = f x G + k``, one per cycle;
then the filler beats; the last emitted beat completes the load. Each
emitted beat carries its span beat (slot ``VD x BPR + j``, generation
``par_vd[j]``), its field beat ``k`` and the field length ``VL' x esz``
(``VL'``: the VL after the trim below); the write stage computes lane
enables and the tail merge from ``k`` and that length, so each field group
gets its own tail merge (one merge read of ``ld_rd`` per field group with a
partial last lane word) and filler beats have no lane enabled. An
uncorrectable old value in any of a load's merges makes it MCHECK. Dependent
instructions chain from each field beat's write as from any load beat.

Faults of a segmented or fault-only-first load. The scan and the read
errors work on the stream as for any unit-stride load (lowest element
``e``); the network converts ``e`` to the segment ``i = floor(e / n)``
(multiplication by a constant reciprocal, exact for every ``e`` of a span,
registered). A load that traps (not fault-only-first, or ``i = 0``) emits
its remaining beats without a write and completes with the trap at segment
``i``; every field group it wrote is restored by the history buffer at
commit, as for any trapping load. A fault-only-first load with ``i > 0``
goes on: its bursts stop before the faulting bus beat (MPU) or its remaining
read beats are drained and discarded (read error), the network emits every
remaining span beat with the field length ``i x esz`` (beats above it have
no lane enabled, the beat holding it is merged), and the completion is OK
with RESULT ``VL' = i``. An AXI timeout remains a machine check.

Store memory side and gather (``ogv_lsu_st_seg``). The store-data reader
takes the span beats of a segmented store block by block: ``(k, f)`` for
``f = 0 .. n - 1`` for each ``k < bf``, then the filler beats (read event,
data dropped), instead of in span order; each beat is taken from the VRF or
a result bus and pulses its read event as for any store. The field beats of
block ``k`` enter the network, which emits the block's stream beats ``k x n
.. min(k x n + n, nq) - 1`` into the store buffer, so the store buffer holds
the stream beats of the store in order, exactly as a unit-stride store of
``len`` bytes at ``base``. The store table entry's descriptor is that
store's, so release at commit, the AW burst split (INCR, up to 8 beats, never
crossing a 4 KB boundary), the W realigner and strobes, B and the write
order are unchanged. Store-buffer space is reserved per block (``n`` beats)
before its first field beat is taken, and the unused reservation of a
partial last block is returned when the block is emitted. MPU and alignment
per element are found by the store scan before the store completes; a
faulted store never commits and writes nothing. A strided segmented store
writes its stream elements as a strided store does, one single-beat burst
per element with the element's strobes, at the addresses of the strided
segmented load above.

Throughput. Unit-stride segmented FP32 loads with ``n = 2`` and ``n = 4``
stream one bus beat per cycle through the landing buffer, the realigner and
the network (the write stage takes one beat per cycle while the port
grants); the stores take one field beat per cycle from the VRF into the
network and one stream beat per cycle from the buffer to W. Targets (main
configuration, 100-cycle read latency): at least 70% of R beats busy for the
loads and 70% of W beats for the stores (test plan, Segmented accesses).
Measured with ``python dv/tests/top/run.py --config 0 --tests
test_perf_seg`` (seed 11, RTL of commit cae99a1, the test of the
verification side: 16 loads of an 8-register span, then 16 stores, first
AR to last R and first AW to last W): loads 0.715 (``n = 2``) and 0.709
(``n = 4``) of R beats busy, stores 0.996 and 0.996 of W beats busy, all
targets met. A run of 256 R beats behind a 100-cycle latency is at most
256 / 356 = 0.719 busy by that definition, so the loads are within 2 and 4
cycles of it. On the RTL of commit bf7da42 (one load at a time in the
load network, a gather half freed only after its last stream beat) the same
test measured 0.686, 0.658, 0.679 and 0.808 (three targets missed). The
safety-monitor configuration was not run on this RTL.

Top level on the RTL of commit cae99a1 merged with the verification
side's tests (commit db489a1), ``python dv/tests/top/run.py --config 0
--tests ...`` (seed 11): ``test_seg_unit``, ``test_seg_illegal``,
``test_seg_strided``, ``test_seg_chain``, ``test_seg_faults``,
``test_seg_reset``, ``test_fof_walk``, ``test_perf_seg``,
``test_perf_fof_hold``, ``test_random_mix_seg``, ``test_ldst_sew8``,
``test_ldst_unit``, ``test_ldst_strided``, ``test_mpu_fault``,
``test_load_buserr``, ``test_store_buserr``, ``test_perf_axpy`` (0.886),
``test_gather`` and ``test_scatter`` pass; ``test_fof`` fails on the test's
own worked-out expectation of a suppressed trimming load (VL 8 does not
reach the byte not permitted in this configuration; corrected on the
verification side after that commit, not run here). The safety-monitor
configuration was not run at the top level on this RTL.

Fault-only-first decode hold, ``test_perf_fof_hold`` (same command, RTL of
commits bf7da42 and cae99a1, the same figures): an independent FMA behind a
fault-only-first load writes 125 cycles (no trim) and 129 cycles (trimmed)
after the load's AR, against 5 cycles behind an ordinary load; the load's
last R beat comes 103 cycles after its AR, so the hold ends about 22 cycles
after the load's data (write, completion, commit, the VL broadcast, decode,
issue).

Access faults and the MPU
-------------------------

Each direction has an ``ogv_lsu_scan`` that walks its accesses in program
order, one step per cycle, ahead of the bursts:

- A unit-stride step is the rest of the access in the current 8-beat block
  (the burst the AW side forms; a read burst may span two steps, and is
  requested when the scan has found both permitted) when one enabled region
  that grants
  the access holds all of its bytes (``ogv_lsu_mpu`` range check: two
  compares per region). Otherwise the step is one bus beat, checked byte by
  byte: a byte is permitted when some enabled granting region holds it, so
  an element may span two adjacent regions, as the programming model's MPU
  rule says. With no region enabled every access is permitted.
- A strided or indexed step is one element: misaligned (its address not a
  multiple of ``SEW/8``) or with a byte that no granting region holds.

Per load slot and store-table entry the scanner keeps the number of leading
bus beats (strided: elements) found permitted and the first fault: its
position, cause (MISALIGNED before LOAD_PERM or STORE_PERM at the same
element) and element. For a unit-stride fault the element is the one holding
the first byte that is not permitted. The check stage and the result stage
take one cycle each.

A load burst is requested only when the scan found all its bus beats
permitted. When the scan found a fault, the bursts stop before the faulting
bus beat (the last burst is shortened) and the load leaves the AR stage: no
byte of the faulting bus beat or of a later one is read. The bursts before
it are requested, so that a read error on a lower element is seen (see
Errors). A store's completion waits for its scan; a faulted store never
commits and so never reaches AW or W.

The regions come from the register block's applied set (``regs.mpu``),
which changes only when the core is idle.

Loads
-----

Load queue and slots
   ``ld_uop`` feeds a queue of ``uq_depth`` instructions. The head takes the
   lowest free load slot; the slot index is the AXI read ID of all its
   bursts, so the data of one load returns in order. Three order queues of
   slot indices keep program order: one for the scan, one for address
   generation, one for the read stage. A load of length zero completes at the
   queue head without a slot (OK).

Memory ordering
   When a load takes its slot, it is compared with every store held in the
   store table (from ``st_uop`` acceptance to its last B response) that is
   older: committed, or with an older tag. A unit-stride load waits for the
   stores whose byte ranges overlap ``[base, base + len)``; a strided or
   indexed load, and a load that wraps at the top of the address space, wait for every
   older store; a strided store, and a unit-stride store that wraps, count as
   covering all of memory. The result is a mask of stores the load waits
   for; a store's bit clears when it has all its B responses. No burst of
   the load is requested while a bit is set. Stores that enter the table
   later are younger (issue is in order), so the mask is complete when it is
   formed.

Carried boundary beat
   Consecutive unit-stride loads of one array share a bus beat when the
   array is not bus-beat aligned: the last bus beat of strip ``k`` is the
   first of strip ``k + 1``. ``ogv_lsu_ld_carry`` keeps that beat so that
   the later load does not read it again. A candidate (two, for two streams;
   a new one replaces a free one, else the two in turn) is made when the
   last burst of a unit-stride load that ends inside its last bus beat (the
   source) is loaded into AR. It serves one later unit-stride load (the
   destination) whose first bus beat it is and which starts at or after the
   source's end; the bytes of the beat below that end are not used by the
   destination. A candidate is dropped when a store whose range overlaps the
   bytes from the source's end to the end of the beat is acknowledged (its
   last B response), and at the source's final RLAST (a later claim could
   not take the beat). This keeps every older write of those bytes: a store
   older than the destination that writes them was either acknowledged
   before the source's AR was loaded, so the source's read returns its data;
   or acknowledged later but before the claim, which drops the candidate (a
   store younger than a load commits only after that load has completed, so
   a store acknowledged before the load's first step is older than it); or
   still live at the claim, and then it overlaps the destination's range and
   the destination waits for it before its first step. At the destination's
   first step, when the scan has found its first bus beat permitted and no
   older overlapping store is left, the AR side claims the candidate instead
   of requesting a burst: it reserves the beat's landing entry, sends no AR
   and takes no credit, and the bursts start at the next bus beat. The claim
   needs a free one of eight carry slots and moves the candidate there; the
   slot takes the beat and its response code from R at the source's final
   RLAST and supplies them in place of the landing-buffer word when the read
   stage reads the destination's first landing entry. That entry is reserved
   and never written (the landing buffer's one write port is R's, which may
   be busy every cycle). Until the beat has arrived the destination's
   landed-beat count reads zero, as its own R beats may land first. A read
   error in a carried beat is reported by the destination at its element 0,
   as if it had read the beat. A flush drops every candidate and carry slot.

Credits and landing buffer
   A burst is requested only when a read credit is available (``ogv_credit``
   of ``nrd_out``, taken at AR load, returned at RLAST; a credit returned by
   an RLAST can be taken by a burst loaded in the same cycle, so that a burst
   waiting on the credits loses no cycle) and the landing
   buffer has room for all its beats. Bursts reserve consecutive entries of
   the circular landing buffer in AR order, which is program order, and the
   read stage frees them in the same order, so one reservation pointer and
   one read pointer describe the buffer; each slot records where its first
   burst's entries start and advances a write pointer per landed beat. R is
   therefore always accepted (``rready = 1``); each beat is written with its
   response code. A flush frees the whole buffer: every entry belongs to a
   load that has not completed.

Realigner
   The read stage walks the oldest load's bus beats in order, one per cycle
   when the beat has landed and the queue after it has room. Register beat
   ``j`` is bytes ``[off, off + BB)`` of the concatenation of bus beats
   ``j + 1`` (high) and ``j`` (low): ``ogv_lsu_rot`` with shift ``off``.
   With ``off = 0`` bus beat ``j`` is register beat ``j``. With ``off > 0``
   one extra step without a read emits the last register beat when
   ``nbus = beats``. This covers loads that start and end inside one bus
   beat. A strided load packs one element per step into the register beat
   and emits it when full or at the last element. For a load whose scan
   found a fault at step ``f``, step ``f`` reads nothing and ends the load
   with its fault.

VRF write
   Realigned beats pass through a 4-entry queue to the write stage, which
   checks the beat at the head of the queue and moves it into the write
   register; ``ld_wr`` (``req``, ``slot``, ``par``, ``tag``, ``wdata``,
   ``lane_we``) leaves the unit from that register's flops. Beat ``j`` goes
   to slot ``vd x BPR + j``; with ``p = par_vd[j]`` (the two-bit generation
   before the load, of the scoreboard's four) it enters the register when
   ``written[s][p]`` and ``rd_idle[s][p]`` (the old generation is written
   and has no pending reader) or ``wr_ok[s][p + 1]`` (the scoreboard
   reports the load's own generation as checked), and is written with the
   parity of ``p + 1``. The scoreboard marks a load writer checked as soon as
   the old generation is written and idle, without waiting for the load's
   data, so that younger writers of the beat can issue while the load's
   bursts are in flight; once the old generation's number is reused,
   ``wr_ok`` is the load's permission (see the issue chapter, Hazard rules).
   The request then waits only for the VRF write port, within the
   writeback network's bound (writeback chapter, Bounded wait), and is held
   with its payload until granted. The network grants from the register in
   the same cycle (its listed feed-through); the grant goes only into this
   unit's flops (the write register, the queue's read pointer, the slot
   table and the completion register), so a path through the grant passes
   one feed-through. A register whose beat is granted takes the next
   checked beat in the same cycle, so landed data are written one beat per
   cycle while the port grants.

   The check is made one cycle or more before the write, on the beat
   entering the register, and still holds at the write: while the load's
   write of the beat is pending it is monotonic (issue chapter, Hazard rules
   and Generation reuse). Every reader of the old generation ``p`` issued
   before the load (issue is in order; later readers of the slot read
   ``p + 1``), so ``rd_idle[s][p]`` stays set once set; ``written[s][p]``
   and ``rd_idle[s][p]`` fall only when ``p``'s number is reused, and that
   issue waits for the load's pending bit, which clears (``wr_ok[s][p +
   1]``) once ``p`` is written and idle; ``wr_ok[s][p + 1]`` falls only when
   a new writer takes the number of ``p + 1``, which waits for this write.
   The bound checker asserts the check in every cycle of a request. The
   next beat of the queue is checked while the register's beat waits: a
   younger load's beat of the same slot does not pass (its old generation
   is the one in the register, not yet written), so two writes of one slot
   never meet in the write stage.

   The request is not gated by ``ctl.flush``: the flush empties the register
   at its edge, and the writeback network grants nothing in the flush cycle
   (writeback chapter, Checker); the stage takes no grant in that cycle.

   Lanes with no byte below ``len`` are not enabled. The lane word that
   holds the access's last byte, when only partly below ``len`` (the tail),
   is merged with its old value first: once the head beat is checked, the
   stage reads the slot through ``ld_rd`` (after the check, so the old value
   is final; the read is offered in the cycle of the merge decision and is
   on the port, from its register, in the next cycle), merges bytewise, and
   the merged beat enters the write register when it is free and is written
   whole. An uncorrectable error (``ue``) in that old word makes the load
   complete as MCHECK with cause ECC_UE instead of hiding the error under
   new check bits. A beat that is not written (every beat from a read error
   on, and the final step of a load with an access fault: the elements the
   MPU scan or the bus error trimmed) passes the write register without a
   request, one cycle, so that the load's completion and the release of its
   slot come after its last write.

   Cycles: a full-lane beat at the head of the queue in cycle ``t`` whose
   check passes is on the port in ``t + 1`` and written (granted) in
   ``t + 1`` at the earliest, one cycle later than with the combinational
   request of earlier releases; a landed beat is on the write request four
   cycles after its R beat at the earliest (was three). Dependents count
   from the write cycle ``W`` as before (data in the VRF and the written
   flag from ``W + 1``; issue chapter, Chaining with registered write
   events), so a load beat reaches its dependents one cycle later after
   its data landed; a merged tail beat likewise takes one cycle more. The
   write event and the history-buffer save of the old value are the
   network's, in the grant cycle, from the register's slot and tag
   (writeback chapter, Write events and History saves), so they keep their
   order with the write.

Completion
   The load completes when its last register beat is written (granted from
   the write register) or, for a faulting load, when its final beat (not
   written) passes the write register. The completion port is registered;
   the write stage has priority over auxiliary completions (zero length,
   unsupported, timeout), which wait a cycle. Its slot is freed in the same
   cycle; its landing-buffer entries were freed by the read stage.

Stores
------

Store table
   ``st_uop`` writes the store table directly (``2 x uq_depth`` entries, in
   program order). A store is acknowledged at its own last B response (B
   responses of different stores may arrive in any order, see Write IDs);
   its bit in the loads' ordering masks clears then. Entries are freed in
   program order: an entry stays until it and every older entry are
   acknowledged, so the ranges of all stores that may still reach memory
   are visible to loads, and an entry's AWID is not reused while a B
   response of it can still arrive.

Data reader (chaining)
   The oldest store whose data is not yet all read takes its beats in
   order, at most one per cycle, each once a store-buffer entry is free
   (reserved when the beat is taken). Beat ``j`` is slot ``s = vd x BPR +
   j`` of generation ``p = par_vd[j]`` (``ogv_pkg::gen_t``). In cycle ``t``
   the beat is taken

   - from the VRF when its request, registered at the end of ``t - 1``, is
     granted in ``t``: the reader offers the request in ``t - 1`` when it
     sees ``written[s][p]`` with store-buffer room, or, in the cycle its
     previous beat is taken, for the next beat (of the same store or the
     first of the next one) when that beat is written; the request leaves
     the unit from the port register of ``ogv_lsu_rd_share`` and is held
     with its slot until the grant (Shared read ports); the data arrive in
     ``t + 1``. A beat seen written in ``t - 1`` is therefore read one
     cycle later than a combinational request would read it, and a store
     whose beats are all written streams at one beat per cycle while the
     port grants;
   - from a result bus when the beat is not written and a bus carries it in
     ``t`` (see Store-data forwarding), unless the index reader is granted
     ``st_rd`` in ``t``; the bus data are registered and arrive in
     ``t + 1``. A registered request always names a written beat, so no bus
     take meets it.

   Each taken beat, from either source, pulses ``sb_st.evt_*`` with its slot
   and generation in ``t + 1``, from the event register loaded by the take,
   so the pending-reader count of the generation drops as for a VRF read
   and the WAR check of a younger writer of the beat stays right (a
   younger writer waits one cycle longer than with an event in ``t``; the
   written flag the read was decided on stays set until then, since the
   generation's number is reused only after the event). The data are
   written to the store buffer in ``t + 1``. An
   uncorrectable error (``ue``) in any lane word of a beat read from the VRF
   marks the store MCHECK with cause ECC_UE; a forwarded beat has no ECC
   status (it never passed through the VRF).

Store-data forwarding
   The reader watches the result buses of every FMA pipe, ``fwd_early``
   and ``fwd_final`` (FMA pipe chapter, Forwarding), and the misc and
   convert pipe's ``fwd`` (misc and convert pipe chapter, Forwarding):
   ``2 x NFMA + 1`` buses (5 in the edge-inference configuration, 3 in the
   safety-monitor one), the inputs ``fwd_in_early[NFMA]``,
   ``fwd_in_final[NFMA]`` and ``fwd_in_misc`` of ``ogv_lsu``
   (``ogv_fwd_if.dst``), in that order in the flat bus vector of
   ``ogv_lsu_st_fwd``. That module compares every bus's valid, slot and
   generation parity with the beat the reader waits for, selects the
   matching bus's data (AND-OR select; at most one bus matches, which the
   bound checker asserts) and registers it at the end of the cycle. Bus
   data are whole beats with the tail already merged (lanes wholly past VL
   carry the old value), the form the FMA operand stage takes; ``lane_we``
   is not used, and the store's W strobes cover only bytes below its
   length, so no merged byte reaches memory.

   Match rule: an FMA bus carries only a generation's parity
   (``ogv_fwd_if`` ``par``), which the reader compares with the low bit of
   ``p``; the misc bus carries the whole generation (``GEN_W`` bits), which
   the reader compares whole. A match is the wanted beat. A generation is
   written once; the next writer of ``p``'s number cannot issue before the
   store's read event (its read of ``p`` is counted at issue); and an older
   writer of the same number has left every bus before the reader looks:
   the writer of ``p`` issues no earlier than the write cycle of the
   generation before last (issue chapter, Generation reuse), the store
   issues at least one cycle after its producer, and the reader looks at a
   beat at the earliest in the cycle after the store's issue, while the
   last bus copy of a write is on ``fwd_final`` in its write cycle or on the
   misc pipe's ``fwd`` in the cycle after the write's grant. With two
   generations per beat no younger writer of ``p``'s parity can exist while
   the store's read is pending, so the parity identifies the generation.
   With more than two (``ogv_pkg::NGEN > 2``) the reader also requires the
   generation before ``p`` to be written (``written[s][p - 1]``), so that
   no older writer of ``p``'s parity can still be in flight (an FMA writer
   of ``p + 2`` cannot launch before ``p`` is written, by its WAW check);
   when that flag's number has been reused by a younger writer the beat
   waits for the VRF, a missed forward and never a wrong one. The misc pipe
   may show ``p + 2`` while the store waits for ``p`` (its write check
   needs ``p + 1`` written and idle, not the readers of ``p`` done): the
   whole-generation compare of its bus keeps that copy from matching. The buses are valid only for a beat's
   final value (the 16-bit first passes and the first passes of a
   lane-compare step drive neither bus), and every pipe withdraws its buses
   in a flush cycle.

   One read event per cycle: a bus take is not a grant of ``st_rd``, so it
   waits while the index reader of indexed stores is granted the port in
   the same cycle (the index reader's event takes the event register then);
   the beat is taken from a later bus copy or, once written, from the VRF.

   Cycle relation. The producer writes the beat in cycle ``W`` (its grant
   on the writeback network); the store's reader waits for that beat with a
   free store-buffer entry and the shared port otherwise idle:

   ============================= ================ ============ ============
   producer                      bus (cycle)      in the store through the
                                                  buffer       VRF
   ============================= ================ ============ ============
   FMA FP32, FP16, BF16,         ``fwd_early``    ``W``        ``W + 3``
   widening                      (``W - 1``)
   FMA FP64                      ``fwd_final``    ``W + 1``    ``W + 3``
                                 (``W``)
   misc and convert pipe, beat   ``fwd``          ``L + 2``    ``G + 3``
   in its write register from    (``L + 1``,      (``G > L``)
   ``L``, write granted in       not written)
   ``G >= L``
   ============================= ================ ============ ============

   Through the VRF the written flag is visible from ``W + 1``; the reader
   offers the request then, the request is on the port from its register
   and granted in ``W + 2`` at the earliest, and its data arrive in
   ``W + 3`` (later when the shared read port is busy): one cycle more
   than with the combinational request, the cycle the registered request
   costs. A misc result whose write is granted in ``L`` is written in
   ``L + 1``, the cycle its bus copy appears, so it is read from the VRF
   and reaches the buffer in ``L + 3``; one whose write waits past ``L``
   is taken from the bus in ``L + 1`` and reaches the buffer in ``L + 2``.
   Forwarding removes the write's wait (its WAW and WAR checks and the
   arbitration) and the registered request from the store's path. The
   store's completion is reported two cycles after its last beat enters the
   buffer (Completion), so a one-beat store of an FP32 FMA beat written in
   ``W`` completes in ``W + 2`` (FP64: ``W + 3``) against ``W + 5`` through
   the VRF, and is released to AW and W by its commit as before.

   Traps and flushes: a forwarded beat is in the store buffer like a read
   one, and store data leave the buffer only after the store commits, so a
   trap or machine check of the producer (older than the store) or of any
   instruction before the store flushes it and drops its entries (Flush);
   nothing reaches AXI. A flush cycle takes no beat; a beat taken in the
   cycle before a flush is discarded in the flush cycle, as a VRF read in
   flight.

Completion
   Stores complete in program order, when all their data is in the buffer
   and their scan is done: OK, TRAP with the scan's cause and element, or
   MCHECK (ECC_UE, which comes before an access fault). A store of length
   zero completes without data; a function above indexed completes as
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
   ``k x BB + b - off`` lies in ``[0, len)``; a strided element is strobed
   alone in its single-beat burst. WLAST is set on the last beat of the
   8-beat block or of the store. W beats go in AW order (AXI4 has no WID).
   The manager waits for neither AWREADY nor WREADY before it raises AWVALID
   or WVALID (AMBA AXI protocol specification, Dependencies between channel
   handshake signals): the W beats of a burst are offered from the first
   cycle its AW is presented (AWVALID high), whether or not the AW has been
   accepted, so a subordinate may wait for the burst's write data before it
   raises AWREADY (AWREADY only while WVALID is high or once it holds W
   beats of that burst), or accept all the W beats of a burst, WLAST
   included, before its AW. No W beat of a burst is offered before that
   burst's AW is presented: the W stage counts the bursts whose AW was
   loaded into the AW register less the WLAST
   handshakes (at most ``nwr_out``, the bursts holding a write credit), and
   the queue head is offered while the count is nonzero. ``bready`` is 1.
   ``lsu_wr_idle`` is high when no committed store waits for AW, W or B.

Write IDs
   The AWID of every burst of a store is the index of its store-table entry
   (IDs 0 to 7 in the edge-inference configuration, 0 to 3 in the
   safety-monitor one). The bursts of one store keep their order and their
   B responses return in order; those of different stores may return in
   any order. The write side counts, per entry, the bursts loaded into the
   AW register whose B has not arrived, and records whether the entry's
   last burst was loaded; the B that leaves no burst outstanding after the
   last one was loaded acknowledges the store (``bdone``). A write credit
   (``nwr_out``) is taken per burst at the AW load and returned at every B.
   BID bits above the entry index are not decoded (such IDs are never
   issued).

Write order across IDs
   AXI4 orders writes only within one ID: a subordinate may complete writes
   of different IDs in any order. So the first burst of a committed store is
   not requested while an older store whose byte range overlaps its own has
   a B outstanding (the ranges of the memory-ordering check: strided,
   indexed and wrapping stores cover all of memory). Overlapping stores
   reach memory in program order; stores to disjoint ranges, such as the
   consecutive strips of an axpy, have their bursts in flight together. The
   later bursts of one store do not wait (one ID).

Flush
-----

``ctl.flush`` drops every uncommitted load and store in that cycle (a trap or
machine check is taken at commit of the oldest instruction, so every
uncommitted instruction is younger or the trapping one). Loads: the queue,
the order queues, the scan, the read stage, the realigned-beat queue and the
write stage are cleared and the landing buffer is freed; a slot with bursts
still outstanding becomes draining (its R beats are discarded) and is free
after its last RLAST; an AR already in the output register still goes out
and is drained. Stores: the entries after the last committed one are
removed, the store-buffer write pointer returns to the end of the committed
data and a read in flight is discarded, so a store that already read its data
never reaches AXI; committed stores still go out. No completion is reported
for flushed work after the flush cycle.

Errors
------

Read errors
   A SLVERR or DECERR on a read beat faults the load with cause LOAD_SLVERR
   or LOAD_DECERR. The reported element is the lowest-indexed element with a
   byte in that bus beat (``floor(max(0, k x BB - off) / (SEW/8))`` for bus
   beat ``k`` of a unit-stride access; the element itself for a strided one).
   Beats of one load return in order, so the first faulting beat gives the
   lowest element. From that beat on no register beat of the load is
   written; its remaining requested beats are still drained; the completion
   (trap) is reported when they have landed.

Read error and access fault in one load
   The lower element wins; at the same element the access fault wins, as
   the programming model checks an element's alignment and permission before
   its read. A read error can only come from a bus beat before the faulting
   one, since later beats are never read.

Write errors
   A SLVERR or DECERR B response of a committed store produces one bus-error
   report per store (host tag, sequence number, cause STORE_SLVERR or
   STORE_DECERR) through ``buserr``, at its first failing B response (the
   reports of different stores come in B order, not program order). Reports
   queue in an ``nwr_out``-deep
   FIFO; while one is pending no new write burst starts, so the queue can
   always take one report per outstanding burst.

AXI timeout
   With ``cfg.axi_timeout`` nonzero, each load slot counts the cycles since
   its oldest outstanding burst was loaded into the AR register (so an AR
   waiting for ARREADY counts) or last returned a beat, and the write side
   counts the cycles with write bursts outstanding since the previous B
   arrived, or since the AW load of the first one when none was outstanding
   (an AW waiting for AWREADY and a stalled W channel count). With B
   responses of different IDs in any order, a burst whose B never comes is
   timed from the last B of any ID. Reaching the limit raises one
   ``tmo_fault`` report (FSRC_AXI_TMO), also for a draining load, and a load still in
   flight completes as MCHECK with cause AXI_TIMEOUT. Loads are written in
   program order, so younger loads wait for the flush that the machine check
   causes; the timed-out slot stays draining until its data arrives. A write
   timeout only reports (the store completed at its data).

Throughput
----------

With 8 slots and a 128-beat landing buffer, up to 128 beats (16 bursts of
8) are in flight in the edge-inference configuration; a burst is requested
per cycle when the scan, credits and landing space allow, and consecutive
loads are requested back to back. ``test_throughput`` streams the memory
pattern of a unit-stride FP32 axpy (per LMUL-8 strip: load x, load y, store
y; 4,096 elements, 1,024 in the safety-monitor configuration) against a
subordinate with a 100-cycle read latency and measures the R-beat busy
fraction as the test plan defines it: R beats divided by the cycles from the
first AR handshake to the last R beat. ``test_throughput_unaligned`` does the
same with arrays at bases that are not bus-beat aligned. The figure is
defined for a memory with one fixed read latency of 100 cycles, one R beat
per cycle and no back-pressure: in such a memory a burst requested later is
never due earlier, so it returns the bursts in AR order. The throughput
tests (here and ``test_perf_axpy`` at the top level) therefore use the
in-order mode of the testbench memory; every other test uses its default,
reordering mode (Verification below). Measured with
``python dv/tests/lsu/run.py --tests test_throughput,test_throughput_unaligned``
(the same figures on the RTL of commit e207822, with the registered
shared-port requests, in ``python dv/tests/lsu/run.py --jobs 2``, and on
the RTL of commit 2fe35f6, with the load write request from the write
register, in ``python dv/tests/lsu/run.py --jobs 1``, except the
edge-inference unaligned figure, 0.870 / 0.952 there):

================ ======================== ===================== ============
configuration    arrays                   busy (first AR)       bursts in
                                          / from first R beat   flight, most
================ ======================== ===================== ============
edge-inference   aligned                  0.910 / 1.000         16
edge-inference   unaligned (+20, +12)     0.871 / 0.953         16
safety-monitor   aligned                  0.287 / 0.295         4
safety-monitor   unaligned                0.227 / 0.232         4
================ ======================== ===================== ============

The specification's figure (at least 0.85) is met for aligned and unaligned
arrays. An unaligned LMUL-8 FP32 load touches 17 bus beats, which take at
least 3 bursts of at most 8; 16 bursts of 17/3 beats hold about 91 beats
against the 100-cycle latency, which bounded the unaligned stream at 0.791
(0.797 with a credit returned by RLAST taken in the same cycle). With the
carried boundary beat (Loads) every strip after the first reads 16 bus beats
from its second one, in 2 bursts of 8 (read bursts are split at 8 beats and
4 KB, not at 8-beat blocks), and 16 bursts hold 128 beats. The
safety-monitor configuration has no target. The measurement covers the LSU
alone with the register file always granting and the scoreboard always
ready.

The end-to-end figure is the top-level ``test_perf_axpy`` (per LMUL-8 strip:
load x, load y, vector-scalar MACC into y, store y; the strips alternate
between the register groups v0/v8 and v16/v24), measured with
``python dv/tests/top/run.py --config 0 --tests test_perf_axpy``: 0.886
(1,024 R beats in 1,156 cycles, first AR to last R; seed 11, RTL of
commit 2fe35f6, the load write request from the write register), against
the specification's 0.85; 0.888 (1,153 cycles) with the combinational
request. Two rules of the scoreboard make it (issue chapter):
the checked mark of a load writer (VRF write above) lets younger writers of
a beat issue before the load's data has landed, and the four generations
per beat let the load of y of a later strip issue, and put its bursts on
AXI, while the group's previous load and MACC and their readers (the store
of the previous strip) are still in flight. The strips alternate between
two pairs of groups and write their y group twice (load, MACC), so a
generation number of a y beat is reused four strips later, by which time
its readers have run. The LSU's landing buffer,
credits and slots hold four strips, so 16 bursts of 8 beats stay in flight.

With two generations per beat the same test measured 0.491: the load of y
two strips later reused the parity of the earlier load's generation and
waited at issue until that load's data were written and the MACC had
launched, with every later command behind it.

Gathers. ``test_gather_throughput`` runs four FP32 LMUL-8 gathers back to
back (random element-aligned indexes over 48 KB, one element per read burst)
against the fixed-latency subordinate and measures elements per cycle from
the first AR handshake to the last R beat, measured with ``python
dv/tests/lsu/run.py --jobs 2`` on the RTL of commit e207822 (registered
shared-port requests, index chaining one cycle longer) and, with the same
figures to the third decimal, with ``python dv/tests/lsu/run.py --tests
test_gather_throughput,test_throughput,test_gather 0 1`` on the RTL of
commit 28ae3e1 (combinational requests):

================ ============ ==================== ==================
configuration    read latency elements per cycle   reads in flight,
                                                   most
================ ============ ==================== ==================
edge-inference   100          0.147                16
edge-inference   10           0.746                16
safety-monitor   100          0.037                4
safety-monitor   10           0.221                4
================ ============ ==================== ==================

At a 100-cycle latency the read credits bound the rate (``nrd_out / L`` =
0.16 and 0.04). At a 10-cycle latency the edge-inference configuration
requests three elements in four cycles. An earlier table of this section
(0.155, 0.968, 0.039 and 0.306, on older RTL) is not reproduced by the RTL
of commit 28ae3e1 either; which later change lowered the 10-cycle figures
has not been analysed. The specification sets no gather target.

Timing
------

The unit synthesis of the RTL with segmented and fault-only-first accesses
(commit 0c0fdcf, ``NUM_CORES=1 bash syn/run_synth.sh edge ogv_lsu_syn``,
started on a machine loaded about four times over) had not finished when
this was written: Yosys had been in ABC's technology mapping for about 75
minutes. No slack of that RTL is known; the figures below are of the RTL
before it. The new paths are the field distribution network's table-driven
byte gather (the byte index from the registered NF, SEW and row through a
constant table, then a 512-to-1 byte multiplexer into the output register),
the store reader's next-request decision (the span beat and the next
position are registers) and the write stage's choice between the network's
output register and the queue head.

The whole unit (load control and data path with the landing buffer, both
index readers, the store control with the store-data forwarding, the store
AXI side, the MPU checks) is synthesized and timed alone in the
edge-inference configuration through the flat-port wrapper
``syn/wrap/ogv_lsu_syn.sv`` (not in the design file list): ``bash
syn/run_synth.sh edge ogv_lsu_syn``, ASAP7, slow corner, post-synthesis (no
placement, no wires, ideal clock), the flow's I/O budget of 20% of the
period on every port (inputs arrive at 500 ps, outputs are required by
2,000 ps). On the RTL of commit 2fe35f6 (the load write request from
the write register), run with ``NUM_CORES=1``:

- 137,704 cells, 21,628.4 um2 (macros as below);
- setup worst slack +640.9 ps, TNS 0 (400 MHz met, above the 250 ps
  margin of the architecture's timing rule), hold worst slack +7.5 ps
  (no clock tree).

The worst path is the one of the run below (``desc_o`` of ``u_st_ctl``
into ``ea_awp_q`` of ``ogv_lsu_st_axi``), now 1,837.9 ps against
2,478.9 ps required; that commit changed no store logic, and why the same
path maps 76.1 ps slower in this netlist has not been analysed. Every
output of ``ld_wr`` is driven from a flop (99.1 to 125.8 ps, read with
``syn/feedthrough.tcl`` on that netlist); the only input-to-output paths
left are ``regs.cfg`` to the AXI attributes (21.4 ps; Timing budget).
From the inputs (at 500 ps) into registers (OpenSTA on that netlist,
worst endpoint per input): ``sb_ld.written`` +1,261.7 ps,
``sb_ld.rd_idle`` +1,262.2 ps and ``sb_ld.wr_ok`` +1,261.5 ps (through
the check and the merge decision into the slot of the load's shared read
port register), ``ld_wr.gnt`` +1,559.8 ps (into the same register),
``ctl.flush`` +1,208.0 ps (into the store port register's slot).

On the RTL of commit e207822 (shared-port requests and read events from
registers, the load write request combinational), run with
``NUM_CORES=1``:

- 137,272 cells, 21,509.4 um2; the landing buffer in 24
  ``fakeregfile_32x46`` macros, the store buffer in 4
  ``fakeregfile_64x64``, the element-address buffer in 16
  ``fakeregfile_32x46`` (two read ports: two copies);
- setup worst slack +717.0 ps, TNS 0 (400 MHz met, above the 250 ps
  margin of the architecture's timing rule), hold worst slack +7.5 ps
  (no clock tree).

The worst path runs from the store table's descriptor registers
(``desc_o`` of ``u_st_ctl``) into the AW side's element-address pointer
(``ea_awp_q`` in ``ogv_lsu_st_axi``; 1,761.8 ps against 2,478.9 ps
required); the next endpoints are the other bits of that pointer (+736.6
and +745.9 ps) and the element-address buffer's read address (+758.5 ps).
The path of the earlier worst slack (+567.3 ps on the RTL of commit
8c37353: the store index reader's queue head through the descriptor
select, the written-flag select, the read request and the port selection
to the output ``sb_st.evt_valid``) no longer exists: the request and the
read event are registers. The unit's outputs and its feed-throughs on this
netlist are in Timing budget below. From the inputs (at 500 ps) into
registers, read with OpenSTA on the same netlist: ``st_rd.gnt`` (the take)
to the store-buffer reservation ``res_q`` +1,388.2 ps, ``ld_rd.gnt`` to the
load port register's priority +1,489.5 ps; the scoreboard view
``sb_st.written`` through the next-cycle request decision to ``res_q``
+1,240.4 ps; the result-bus slots through the forwarding match to
``res_q`` +1,373.2 ps (FMA) and +1,373.5 ps (misc), the bus data into the
forwarding data register +1,862.1 ps; ``st_rd.rdata`` into the store
buffer +1,898.2 ps.

Worst setup slack per part on the RTL of commit 8c37353 (combinational
shared-port requests and read events; not read again on the RTL of commit
e207822), read with OpenSTA (``find_timing_paths`` to the part's register
and macro pins, or from the named input ports) on the netlist of that run,
loaded as ``syn/sta.tcl`` loads it:

- store-data forwarding, the data register of ``ogv_lsu_st_fwd`` (256
  bits): +1,341.9 ps (from the reader's entry pointer through the
  descriptor select, the slot sum and the bus compares into its enable);
  from the bus data inputs (AND-OR select of the 5 buses) +1,862.1 ps, from
  the bus slot inputs +1,583.0 ps;
- store-data take, the reader's state (``rd_q``, ``rj_q``, ``res_q``,
  ``dv_q``, ``dv_fwd_q``): +875.7 ps (``res_q``); from ``st_rd.gnt`` (the
  index reader's grant) to ``rd_q`` +1,688.2 ps, from the bus slot inputs
  to ``rd_q`` +1,461.3 ps;
- read events ``sb_st.evt_*``: from the bus slot inputs +1,057.8 ps, from
  ``st_rd.gnt`` +1,282.6 ps (the worst path above is from a register);
- index readers: store (``u_st_ctl.u_idx``) +801.9 ps, load (``u_idx``)
  +788.5 ps; shared-port sharing (``ogv_lsu_rd_share``): store
  +1,038.4 ps, load +1,081.8 ps;
- load data path (``ogv_lsu_ld_data``): +984.0 ps (read-stage step count);
  into the realigned-beat queue from the landing-buffer macros
  +1,494.4 ps, from the carried-beat register through the carried-beat
  multiplexer +1,542.3 ps; the landing-buffer write from ``rid``
  +769.7 ps;
- load control (``ogv_lsu_ld_ctl``): +674.0 ps (from the AXI timeout
  input to the slots' timeout completions); its element-address queue and
  load scan +750.5 ps, carried beats +822.0 ps;
- store control (``ogv_lsu_st_ctl``): +772.3 ps (the store scan's element
  address); element-address buffer read address +808.3 ps, its read data
  into the AW side +899.7 ps;
- store AXI side (``ogv_lsu_st_axi``): +650.6 ps.

OpenSTA's ``check_setup -unconstrained_endpoints`` reported no endpoint.

Two parts were synthesized alone before, on earlier RTL (``bash
syn/run_synth.sh edge ogv_lsu_ld_ctl`` and ``... ogv_lsu_st_axi``): the
load control +639.8 ps (50,922 cells) and the store AXI side +643.9 ps
(22,673 cells), each with the same I/O budget on its own ports.

Paths this run does not time:

- The shared VRF read ports grant in the cycle of the registered request
  (register file chapter). ``st_rd.req`` and ``ld_rd.req`` leave the
  unit's port registers at 102.2 ps and their slots at 99.3 ps (RTL of
  commit e207822); the grant is taken at 500 ps into the clients'
  registers only. The round trip through the register file's arbiter is
  in no unit run.
- The read events ``sb_ld.evt_*`` and ``sb_st.evt_*`` leave their
  registers at 98.0 to 99.3 ps; the issue unit's run takes them as inputs
  at 500 ps (its read counts, scoreboard and issue chapter, Timing).
- The result buses are taken at 500 ps. The FMA pipes drive them from
  the lanes' result registers through the lane-compare injection (final
  bus), the merge of the passes and the tail merge; the misc pipe from its
  registers. That arrival has not been timed.
- The safety-monitor configuration of the unit and any placed netlist.

Timing budget
~~~~~~~~~~~~~

The outputs of ``ogv_lsu`` (flat-port names), on the netlist of the run
above (RTL of commit e207822; arrival after the clock edge, read with
OpenSTA's ``find_timing_paths`` to every output port, the worst path per
port; "driven from a flop" where the RTL assigns the port from a register,
whatever buffers synthesis added):

============================================= ================================
output                                        timing
============================================= ================================
``sb_ld.evt_valid``, ``sb_ld.evt_slot``       driven from a flop (read event
                                              register of ``ogv_lsu``)
``sb_ld.evt_par``                             driven from a flop (as above)
``sb_st.evt_valid``, ``sb_st.evt_slot``       driven from a flop (read event
                                              register of ``ogv_lsu_st_ctl``)
``sb_st.evt_par``                             driven from a flop (as above)
``st_rd.req``, ``st_rd.slot``                 driven from a flop (port
                                              register of ``ogv_lsu_rd_share``)
``ld_rd.req``, ``ld_rd.slot``                 driven from a flop (port
                                              register of ``ogv_lsu_rd_share``)
``ld_cpl.valid``, ``ld_cpl.cpl``              driven from a flop
``st_cpl.valid``, ``st_cpl.cpl``              driven from a flop
``tmo_fault.valid``, ``perf_rbeat_o``         driven from a flop
``axi.arvalid``, ``axi.arid``, ``axi.araddr`` driven from a flop (AR register)
``axi.arlen``, ``axi.arsize``                 driven from a flop (AR register)
``axi.awvalid``, ``axi.awid``, ``axi.awaddr`` driven from a flop (AW register)
``axi.awlen``, ``axi.awsize``                 driven from a flop (AW register)
``axi.arburst``, ``axi.arlock``               constant
``axi.awburst``, ``axi.awlock``               constant
``axi.rready``, ``axi.bready``                constant
``tmo_fault.info``                            constant
``axi.arcache``, ``axi.arprot``               521.4 ps (feed-through of
                                              ``regs.cfg``)
``axi.awcache``, ``axi.awprot``               521.4 ps (feed-through of
                                              ``regs.cfg``)
``axi.wvalid``                                208.1 ps (W queue state)
``axi.wlast``                                 286.2 ps (W queue head)
``axi.wdata``, ``axi.wstrb``                  402.0 ps (W queue head)
``ld_uop.ready``                              188.7 ps (load queue count)
``st_uop.ready``                              293.9 ps (store-table pointers)
``buserr.valid``                              246.6 ps (report queue count)
``buserr.err``                                391.8 ps (report queue head)
``ctl.lsu_wr_idle``                           616.5 ps (store-table pointer
                                              compare)
``ld_wr.req``, ``ld_wr.slot``                 driven from a flop (write
                                              register of
                                              ``ogv_lsu_ld_data``)
``ld_wr.par``, ``ld_wr.tag``                  driven from a flop (as above)
``ld_wr.wdata``, ``ld_wr.lane_we``            driven from a flop (as above)
============================================= ================================

The outputs above are on the netlist of commit e207822 except the
``ld_wr`` rows, read on the netlist of commit 2fe35f6 (``syn/feedthrough.tcl``:
every output of ``ld_wr`` from a flop, 99.1 to 125.8 ps); the other rows
were not read again on that netlist.

Every input-to-output path of the netlist of commit 2fe35f6 (OpenSTA,
``syn/feedthrough.tcl``, from each input port to every output port; no
other input reaches an output): ``regs.cfg`` to ``axi.arcache``,
``axi.arprot``, ``axi.awcache`` and ``axi.awprot``, 21.4 ps each. The load
write request and its payload leave the write register, so the
scoreboard view (``sb_ld.written``, ``sb_ld.rd_idle``, ``sb_ld.wr_ok``)
and ``ctl.flush`` no longer reach an output (on the RTL of commit e207822
they reached ``ld_wr.req`` in 494.2, 494.9, 544.3 and 181.6 ps; in the
unit-by-unit netlist of ``make synth`` of commit 9c09c29, ``ctl.flush`` to
``ld_wr.req`` measured 387.3 ps against its budget of 250 ps). A path from
the issue unit's scoreboard registers now ends in this unit's write
register; the writeback network's request-to-grant feed-through starts
at the register, and its grant ends in this unit's flops: one
feed-through on each path.

.. feed-throughs: ogv_lsu

============== ============== ====== ========================================
input          output         budget reason
============== ============== ====== ========================================
regs.cfg       axi.arcache    50     AXI attributes from the register
                                      block's applied configuration (wires)
regs.cfg       axi.arprot     50     as axi.arcache
regs.cfg       axi.awcache    50     as axi.arcache
regs.cfg       axi.awprot     50     as axi.arcache
============== ============== ====== ========================================

Bound checkers
--------------

``ogv_lsu_bind`` binds: ``ogv_lsu_ld_chk`` (AR valid held and payload stable
until ready, at most 8 beats, bus-aligned, no 4 KB crossing, at most
``nrd_out`` outstanding, R only for an ID in use and with a burst
outstanding, slot allocation only of a free slot, landing-buffer reservation
within its size); ``ogv_lsu_st_chk`` (the same for AW, W valid and payload
stability, no W beat of a burst before that burst's AW is presented, no
more WLAST handshakes than AWs presented, at most ``nwr_out`` presented AWs
without their WLAST, WLAST exactly on the last beat of each
burst, at most ``nwr_out`` outstanding, B only with a burst outstanding,
AWID a store-table entry, B only for an ID with a burst outstanding,
bus-error report held until ready; a copy whose W valid ignored the count
of presented AWs fired ``a_w_after_aw_presented`` in ``test_directed`` and
``test_write_order`` (safety-monitor configuration)); ``ogv_lsu_carry_chk`` (a carried
beat claimed only on a hit, at most one carry slot taking a beat and one
read per cycle, no two claimed slots for one landing entry or one load
slot, a carried beat supplied only after a landing read; not yet tried
against a planted fault: a copy with the landing-entry match of the read
removed hung ``test_throughput_unaligned`` without firing it);
``ogv_lsu_buf_chk`` (store-buffer
reservation within ``stb_depth``); ``ogv_lsu_idx_chk`` on the index-error
flags of both index readers against the descriptors of the load slots and
of the store-table entries (a flag only for an entry that holds an indexed
access, no flag in the cycle after a flush; the index reader without the
allocation and flush clears fired ``a_ue_flush`` in
``test_index_ue_clear`` (safety-monitor configuration)); ``ogv_lsu_port_chk`` on the port
registers of both ``ogv_lsu_rd_share`` instances (``st_rd``, ``ld_rd``:
request held with a stable slot until granted, across a flush too);
``ogv_lsu_wr_chk`` on the write register of ``ld_wr`` (a request not
granted is held in the next cycle with a stable payload, also when that
cycle is a flush cycle; no request in the cycle after a flush; in every
cycle of a request outside a flush cycle the WAW/WAR check of its beat
holds for its slot and old generation, although it was made when the beat
entered the register); ``ogv_lsu_fwd_chk`` on the store-data
reader (at most one result bus matches the beat in a cycle the reader
takes it from a bus; a bus take only of a beat not written, with
store-buffer room, outside a flush cycle and never in a cycle the shared
port grants either client; a VRF grant of the data reader only for a
written beat with room; every taken beat, from the VRF or a bus, pulses
one read event with its slot and generation in the next cycle, and no
event without a take in the cycle before).
``ogv_lsu_seg_ld_chk`` on the load field distribution (a stream beat taken
only when offered and into a free half; the stream beats of a load in order
from beat 0, the final beat of a load that faulted at its first step
excepted; the output register held stable until the write stage takes it;
every load emits exactly its register span, counted per load with two loads
in the network); ``ogv_lsu_seg_st_chk`` on the segmented-store path of the
store control (one store-buffer writer per cycle, the reader or the gather;
a field beat taken only into a half the gather allows; the reader's half
equal to the gather's fill half when no field beat is in flight);
``ogv_lsu_seg_gather_chk`` in the gather (a field beat lands only in a free
half or in the cycle the half's last stream beat is read); and
``ogv_lsu_buf_chk``'s in-flight bound of the store buffer (reserved and not
yet written) is one beat, or ``2 x MAX_NF + 1`` while the gather holds
blocks. Apart from the two planted faults named above, none of these was
tried against a planted fault.
The common FIFOs and credit counters carry their own checkers. The unit test also instantiates the project's AXI4
protocol checker (``dv/assert/ogv_axi4_chk.sv``) on the harness's manager
port, and ``ogv_assert_ctl``, which holds every assertion off until the
first clock edge with reset low: the simulation starts from random state,
and a clock edge at time zero would otherwise let the checkers sample it
(with some Verilator seeds ``a_sb_order`` fired at time zero). The bench
also drives ``rst_ni`` high and then low before it starts the clock.

Verification
------------

``dv/tests/lsu/run.py`` builds ``ogv_lsu_harness`` in both configurations
(Verilator, assertions on, random initial state, build folders
``build/lsu/cfg0`` and ``build/lsu/cfg1``) and runs every ``test_*.py``
(one test per file; shared set-up in ``lsu_tb.py``, the index-group set-up
and the batch driver of the gather and scatter tests in ``gather_util.py``,
environment and model
in ``lsu_env.py``, a latency subordinate in ``lat_sub.py``, the RAM of the
tests that use one in ``lsu_ram.py``), each test in a simulation of its own
(``build/lsu/cfgN/<test>``), ``--jobs`` at once. It exits non-zero when a
build fails, a test fails or a test reports no result; every test has a
simulated-time limit, so a hang fails.

Both memories return read bursts of different IDs (load slots) out of order
and interleave their R beats by default, as AXI4 allows (bursts of one ID
stay in order), so the per-slot landing pointers and out-of-order arrival
are exercised: ``lat_sub.py`` makes each burst due its latency plus a random
0 to 8 cycles, leaves an R cycle empty with probability 0.2 and returns B
responses (BID = AWID) of different IDs out of order; ``lsu_ram.py`` is the
top-level environment's AXI memory (test plan, Memory order) over the test's
image, with a read latency of 2 plus 0 to 8 cycles, under the tests' own
back-pressure. Each test logs how many bursts overtook an older one of
another ID and how many beats interleaved. The throughput tests use the
in-order mode with a fixed 100-cycle latency and no gaps, the memory the
specification's figure is defined with. Expected memory and
register contents come from a byte-level model of the programming model's
memory semantics, and expected faults from the programming model's element
order (misaligned, permission, read error), both in ``lsu_env.py``.

=========================== ==================================================
Test                        Checks
=========================== ==================================================
test_directed               aligned, unaligned, one-beat, partial-lane, 4 KB
                            crossing loads and stores
test_random                 120 random unit-stride loads and stores with
                            overlapping addresses, AXI back-pressure
                            (the reordering RAM), random VRF-port grants;
                            checks that bursts came back out of AR order,
                            R beats interleaved and B responses of
                            different stores came back out of order
test_write_order            stores overlapping an older store wait for its
                            B (AW order against B under a memory that
                            holds B); disjoint stores overlap
test_aw_wait_w              write-channel dependencies: against a
                            subordinate that takes an AW only with WVALID
                            (or after the burst's WLAST), one that raises
                            WREADY only after the AW, and both, with random
                            AWREADY gaps: unit-stride stores of 1 to 8
                            beats, aligned and unaligned, strided, indexed
                            and segmented stores, one at a time and back to
                            back with loads; WLAST accepted before its AW
test_strided                random strided and unit-stride mix (positive,
                            negative, zero strides)
test_strided_order          strided loads wait for older stores; loads wait
                            for older strided stores
test_addr_wrap              accesses wrapping at 2^32: bursts and ordering
test_load_errors            SLVERR/DECERR element of a unit-stride load
test_fault_race             read error against permission fault in one load
test_strided_misaligned     misaligned base and stride, element 0 read first
test_mpu_directed           regions, spanning elements, read-only region,
                            beats read by a faulting load, no region enabled
test_mpu_random             random regions against random accesses
test_store_bus_error        BUS_ERROR reports with host tag and sequence
test_buserr_backpressure    reports held back: none lost, AW held
test_timeout                read never answered: one report, MCHECK, the
                            younger load waits for the flush
test_axi_timeouts           AR never accepted, B never returned
test_unsupported_and_empty  zero-length accesses, a function above indexed
                            (ILLEGAL)
test_scatter                random scatters (duplicate indexes: the later
                            element wins), loads after them, back-pressure
test_scatter_faults         misaligned and permission faults, B errors
test_index_ue               uncorrectable index beat: gather and scatter
                            MCHECK ECC_UE, the scatter never reaches AW
test_index_ue_clear         after a gather or scatter with an uncorrectable
                            index beat, machine-checked or flushed before it
                            completes: clean unit-stride, strided and indexed
                            loads and stores, one at a time and back to
                            back, complete OK
test_gather                 random gathers (duplicate, descending, 4 KB
                            spanning indexes), index chaining, back-pressure
test_gather_faults          misaligned and MPU faults against read errors
                            at several element distances
test_gather_throughput      sustained elements per cycle of a random gather
test_flush_and_reset        flush drains reads and drops an uncommitted store
                            that read its data; reset under traffic
test_random_flush           random traffic with flushes: exactly the
                            committed stores reach memory
test_scoreboard             generation checks of load writes and store reads
test_scoreboard_passed      a load writes on the scoreboard's checked report
                            while the old generation reads as busy, and waits
                            without it
test_store_ecc_ue           uncorrectable store data: MCHECK, nothing on AW
test_store_fwd              store beats not written taken from each result
                            bus (FMA early and final of every pipe, misc;
                            the harness drives one bus): data, read event in
                            the cycle after the bus cycle (registered),
                            completion three cycles after the bus cycle;
                            copies of the other parity or another slot not
                            taken (with more than two generations, also a
                            misc copy of another generation of the same
                            parity); a misc copy held for three cycles taken
                            once; an uncorrectable VRF word under a
                            forwarded beat gives no MCHECK; a store that
                            took a forwarded beat and is flushed writes
                            nothing
test_merge_ue               uncorrectable old value in the tail merge
test_wr_outstanding         write bursts reach ``nwr_out``; RREADY and BREADY
                            always high
test_throughput             FP32 axpy stream, aligned arrays (target checked
                            in the edge-inference configuration)
test_throughput_unaligned   the same, unaligned arrays
test_carry_order            carried boundary beat against a store between
                            the loads, a store older than the first load
                            written after its read (a memory that reads at
                            AR), and a store after the second load; the
                            shared beat read twice, twice and once
=========================== ==================================================

Result on the RTL of commit cae99a1 (segmented and fault-only-first
accesses) merged with the verification side's segmented bench tests
(``test_seg_random``, ``test_seg_faults``), ``python dv/tests/lsu/run.py
--jobs 1`` (seed 1): 69 of 70 pass; the 33 tests above pass in both
configurations, ``test_seg_random`` in both and ``test_seg_faults`` in the
edge-inference one. ``test_seg_faults`` fails in the safety-monitor
configuration on ``a_span_count``: its MPU-race load (NF 4, SEW 32,
LMUL 2, VL 16) is above that configuration's VLMAX of 8, which the front
end would never pass (its field beats overrun the field groups); the test,
not the unit, is to be corrected.

Result on the RTL of commit 2fe35f6 (the load write request from the
write register), ``python dv/tests/lsu/run.py --jobs 1`` (seed 1): 33 of
33 tests pass in both configurations. At the top level on that RTL,
``python dv/tests/top/run.py --config N --tests ...`` (seeds 11 and 12)
passed ``test_perf_axpy`` (0.886 of R beats busy in the edge-inference
configuration, 1,024 beats in 1,156 cycles; 0.246 in the safety-monitor
configuration, 4,164 cycles, no target), ``test_perf_chain``,
``test_ldst_fma_chain``, ``test_ldst_unit``, ``test_ldst_strided``,
``test_gather``, ``test_load_buserr``, ``test_mpu_fault``,
``test_random_mix``, ``test_div_flush``, ``test_div_rollback``,
``test_misc_rollback``, ``test_reset_traffic`` and
``test_trap_reset_restore`` in both configurations (the rest of the top
suite was not run on it). A fault planted in a copy of the repository
(the write stage moving a beat into the write register without its
scoreboard check) stopped ``test_scoreboard`` and
``test_scoreboard_passed`` (edge-inference configuration, the one run) on
``ogv_lsu_wr_chk`` ``a_wr_checked``; another (the write register emptied
while its request waits for the grant) stopped ``test_random`` on
``a_wr_hold`` (``test_directed``, whose port always grants, passed it).

Earlier result (``python dv/run_tests.py --suite lsu --jobs 2``, seed 1): 33 of 33
tests pass in both configurations; on the RTL of commit e207822
(registered shared-port requests and read events), ``python
dv/tests/lsu/run.py --jobs 2``: 33 of 33 in both configurations. At the top
level on that RTL, ``python dv/tests/top/run.py --config N --tests ...``
(seeds 11 and 12) passed ``test_perf_axpy`` (0.887 of R beats busy in the
edge-inference configuration, 1,024 beats in 1,154 cycles; 0.888 before),
``test_ldst_unit``, ``test_ldst_fma_chain``, ``test_ldst_strided``,
``test_gather``, ``test_scatter``, ``test_store_fwd``,
``test_store_buserr``, ``test_reset_traffic``, ``test_random_mix_notrap``,
``test_trap_chained_store``, ``test_trap_older_stores``,
``test_random_mix``, ``test_load_buserr``, ``test_mpu_fault``,
``test_trap_load_chain``, ``test_ecc_fault``, ``test_axi_timeout`` and
``test_trap_restore_load`` in both configurations (the rest of the top
suite was not run on it). A planted fault (in
a copy of the repository: the store-acknowledge drop of a carried beat
disabled) fails ``test_carry_order`` in both configurations (register file
against the model, and the read counts); another (the write-order wait
disabled) fails ``test_write_order`` (edge-inference configuration, the one
run). A fault planted in a copy of the repository (the bus match ignoring
the generation parity) stopped ``test_store_fwd`` (CONFIG 1) on
``ogv_lsu_fwd_chk`` ``a_fwd_one_bus`` at the copy of the other parity.

Not covered by the unit test: simultaneous read and write timeouts,
register-hazard chaining against a real scoreboard (the harness reports
every beat ready except a held generation; chaining is tested at the top
level), a bus copy arriving in a cycle the index reader is granted the
store's read port, and the timing of bus copies produced by real pipes
(the harness drives them; the top-level tests run the real buses).

Known weaknesses
----------------

- Strided segmented loads and stores read and write one element per
  single-beat burst, as the other strided accesses: the ``n`` fields of a
  segment, contiguous in memory, are not merged into one burst, which the
  architecture asks for where a burst can carry them. Unit-stride segmented
  accesses use full bursts.

- Gathers and scatters do not merge elements that fall into one bus beat: each element
  is one read burst, so the sustained rate is bounded by the read credits
  (``nrd_out / L`` elements per cycle at a read latency of ``L``).
- The carried boundary beat serves two streams (two candidates) and eight
  claimed beats in flight; a third interleaved unaligned stream, or a read
  stage more than eight carried loads behind, reads the shared beat again.
- A bus beat that holds a byte the MPU does not permit is never read, so a
  read error in that beat on a lower, permitted element is not seen; the
  permission fault is reported (the programming model would report the read
  error).
- Loads are written to the VRF strictly in program order: a load whose data
  is late (or timed out) holds younger loads. The wait of a load write for
  the VRF write port is bounded (writeback chapter, Bounded wait); its wait
  for the scoreboard (older readers and writers of the beat) is not part of
  that bound.
- A timed-out read slot stays draining until its data arrives; a write
  response that never arrives holds its store-table entry (and
  ``lsu_wr_idle`` low) until reset.
- The shared read ports' requests and the read events leave the unit from
  registers, so store data and index beats read through the VRF arrive one
  cycle later than with a combinational request (Data reader, Index
  reader), and a younger writer of a read beat waits one cycle longer for
  its read event. The load write request (``ld_wr``) leaves from the
  write register, checked a cycle ahead (VRF write), so a landed load beat
  is written, and reaches its dependents, one cycle later than with the
  combinational request. The grant of a shared read port, and the grant of
  the load write, return in the same cycle from the register file's and
  the writeback network's arbiters, whose paths from this unit's
  registers are timed in no unit run of this unit.

Clock gating
------------

Two gated regions of the load-store unit (clock gating chapter); the load
and store control stay on ``clk``:

- Load data path: ``ogv_lsu_ld_data`` (landing buffer, realigner, VRF write
  stage) on ``clk_ld_i``. Busy term ``ld_busy_o`` (registered in
  ``ogv_lsu_ld_ctl``): the load queue holds a load, a slot is busy or held,
  the write queue is not empty, or an auxiliary completion is pending; or
  the data path itself has a write, merge read or completion pending.
  Wake: the issue unit's LOAD wake.
- Store data path: the store buffer and the element-address buffer of
  ``ogv_lsu_st_ctl`` (their ``ogv_ram_1wnr`` instances) on ``clk_st_i``.
  Busy term ``st_busy_o`` (registered in ``ogv_lsu_st_ctl``): the store
  table holds an entry (allocated, not yet freed after its B response).
  Wake: the issue unit's STORE wake. The buffers are written only for an
  entry of the table and read only by the AXI side of a held entry, so no
  access comes while the table is empty.

The R and B channels, AR, AW and W, the timeout counters and the memory
ordering state are all in the ungated control.
