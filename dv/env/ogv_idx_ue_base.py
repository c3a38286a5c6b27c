"""Base of the top-level tests of an uncorrectable index beat (load-store unit
chapter, Indexed loads and Indexed stores: an uncorrectable lane word of an
index beat makes the indexed access complete as MCHECK with cause ECC_UE;
programming model, Machine checks: the machine check is the affected
instruction's, younger instructions complete FLUSHED, and after CLRTRAP the
unit goes on). The error is put into the first word a unit-stride load of
index values writes in one lane (SAF_INJECT TARGET 2, double bit), and the
model is told of it (``inject_ecc_ue``).

After the indexed access of a case (machine-checked, or flushed by an older
trap) and CLRTRAP, ``clean_traffic`` sends clean accesses of clean memory and
clean registers at SEW 32, LMUL 1, VL = VLMAX of the configuration, checked
against the model (responses, memory, register file):

- one at a time (each sent once the previous one has responded, with a
  CLRTRAP behind it, so that a wrong MCHECK stays local to its access and
  the next one is tested apart): the damaged register and the
  machine-checked destination written again, then twice as many stores as
  store-table entries with four loads among them (unit-stride and
  strided); the store kinds alternate and swap after the first pass over
  the table, so that each kind takes every entry (entries are taken in
  program order), whatever entry the indexed access held; a load alone
  takes the lowest free load slot;
- back to back: more loads than load slots, twice as many stores as
  store-table entries, loads and stores interleaved, and pairs of
  unit-stride loads (the second of a pair takes the next slot), each group
  followed by a CLRTRAP;
- clean indexed loads and stores (the clean index group v4), one at a time
  and back to back among unit-stride and strided accesses;
- again pairs of unit-stride loads, and single stores over the store table,
  after the clean indexed accesses.

The unit-stride and strided accesses come before any clean indexed access,
so that an access that still carries the error of an earlier indexed access
is tested before a later indexed access could take its load slot or store
entry. Then the register file is compared with the model, and the safety
manager's counters: the indexed access that read the damaged beat counted
one ECC_UE report (SAF_CNT(2), SAF_SYND, SAF_FIRST with the injected lane),
and the clean traffic none of any source.

Cases: ``mchecked_case`` (the indexed access alone reads the damaged beat
and completes MCHECK) and ``flushed_case`` (it is sent right behind a load
whose first read beat answers SLVERR late, reads the damaged beat and is
FLUSHED by the load's trap).

Sizes (load-store unit chapter, Sizes per configuration): 8 load slots and
8 store-table entries in the edge-inference configuration (CONFIG 0), 4 and
4 in the safety-monitor one (CONFIG 1)."""

from env.ogv_stim import pack, random_indexes
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

IDX_CLEAN = 0x30000   # clean index array (v4)
IDX_BAD = 0x32000     # index array loaded under the injection
IDX_TOP = 0x4000      # index values below this
GATHER = 0x20000      # base of every gather: reads [GATHER, GATHER + IDX_TOP)
SCATTER = 0x18000     # base of every scatter: writes [SCATTER, SCATTER + IDX_TOP)
SRC24 = 0x34000       # clean store data (v24)
LD_LO, LD_HI = 0x24000, 0x2C000   # clean load data
ST_LO, ST_HI = 0x10000, 0x18000   # unit-stride and strided store targets, 0x100 each
LD_STRIDES = (8, 12, 20, 36)
ST_STRIDES = (8, 12)  # VL x stride within one 0x100 store area (CONFIG 0: VL 16)
DSTS = (1, 2, 3, 9, 10, 11, 12, 13, 14, 15, 17, 18, 19, 20)
# LSU chapter, Sizes per configuration: (load slots, store-table entries)
LSU_SIZES = {0: (8, 8), 1: (4, 4)}
PAIRS = 3           # pairs of unit-stride loads (a pair takes the two lowest free slots)
LATE = 150          # read latency of the trapping load of a flushed case
TRAP_LD = 0x2E000   # the trapping load's data; its first bus beat answers SLVERR


class OgvIdxUeBase(OgvTrapBase):
    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED, C.LS_INDEXED})

    # ------------------------------------------------------------------ setup
    @property
    def n32(self):
        return self.g.vlen // 32

    @property
    def nslots(self):
        return LSU_SIZES[self.cfg.config_id][0]

    @property
    def nentries(self):
        return LSU_SIZES[self.cfg.config_id][1]

    def put_index(self, addr, vals):
        self.set_memory(addr, pack(vals, 32))

    def indexes(self, salt):
        return random_indexes(self.cfg.rng(salt), self.n32, 4, IDX_TOP)

    async def prepare(self):
        """Clean store data in v24 and clean indexes in v4; VL = VLMAX at SEW
        32, LMUL 1. Safety manager counters all 0."""
        rng = self.cfg.rng("prep")
        self.ld_next, self.st_next, self.dst_next = LD_LO, ST_LO, 0
        self.set_memory(SRC24, pack([rng.getrandbits(32) for _ in range(self.n32)], 32))
        self.put_index(IDX_CLEAN, self.indexes("clean"))
        await self.send([E.setvl(self.n32, 32, 1), E.load(24, SRC24), E.load(4, IDX_CLEAN),
                         E.fence()])
        await self.drain()
        await self.check_quiet("before the injection")

    async def inject_index(self, reg, lane, salt):
        """Arm SAF_INJECT for a double-bit error in lane and load index values
        into reg (unit stride from IDX_BAD, SEW 32, LMUL 1, VL = VLMAX): the
        load's first word in that lane (beat 0) is stored with the error, which
        the model is told of."""
        self.put_index(IDX_BAD, self.indexes(salt))
        await self.send([E.setvl(self.n32, 32, 1)])
        await self.drain()
        await self.reg_write(C.REG_SAF_INJECT, (lane << C.SAF_LANE_LSB)
                             | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
        await self.send([E.load(reg, IDX_BAD)])
        await self.drain()
        self.sb.model.inject_ecc_ue(reg, 0, lane)

    # ------------------------------------------------------------------ safety manager
    async def saf_counts(self):
        return [await self.reg_read(C.REG_SAF_CNT0 + 4 * s) for s in range(6)]

    async def check_quiet(self, label):
        """No safety-manager report of any source since the last clear (what
        was reported is cleared)."""
        await self.cycles(10)
        cnt = await self.saf_counts()
        synd = await self.reg_read(C.REG_SAF_SYND)
        self.check(cnt == [0] * 6 and synd == 0,
                   f"{label}: SAF_CNT(0..5) {cnt}, SAF_SYND 0x{synd:x}; expected no report")
        for s, n in enumerate(cnt):  # the next case starts from no report
            if n:
                await self.reg_write(C.REG_SAF_CNT0 + 4 * s, 0)
        if synd:
            await self.reg_write(C.REG_SAF_SYND, synd)
            await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)

    async def check_ue_once(self, label, lane, flushed=False):
        """The indexed access that read the damaged beat counted one ECC_UE
        report (SAF_CNT(2) 1, SAF_SYND bit 2 only, SAF_FIRST source 2, the
        injected lane, SUB 0) and no other source; then clears it. For an
        access flushed by an older trap the report is counted only if its
        read came before the flush (at most once): the case needs the read,
        so a count of 0 is an unmet precondition."""
        await self.cycles(10)
        cnt = await self.saf_counts()
        ue = cnt[C.FS_ECC_UE]
        others = [n for s, n in enumerate(cnt) if s != C.FS_ECC_UE]
        self.check(others == [0] * 5, f"{label}: SAF_CNT(0..5) {cnt}, expected no source but "
                                      f"ECC_UE")
        if flushed:
            self.check(ue <= 1, f"{label}: SAF_CNT(2) {ue}, expected at most 1")
            if not self.check_precondition(ue == 1, f"{label}: the flushed indexed access "
                                                    f"read its damaged index beat "
                                                    f"(SAF_CNT(2) {ue})"):
                return
        else:
            self.check(ue == 1, f"{label}: SAF_CNT(2) {ue}, expected 1")
        synd = await self.reg_read(C.REG_SAF_SYND)
        first = await self.reg_read(C.REG_SAF_FIRST)
        self.check(synd == 1 << C.FS_ECC_UE, f"{label}: SAF_SYND 0x{synd:x}, expected 0x4")
        want = C.SAF_FIRST_VALID | (lane << C.SAF_LANE_LSB) | C.FS_ECC_UE
        self.check(first == want, f"{label}: SAF_FIRST 0x{first:08x}, expected 0x{want:08x}")
        await self.reg_write(C.REG_SAF_SYND, 1 << C.FS_ECC_UE)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE, 0)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)

    # ------------------------------------------------------------------ clean accesses
    def dst(self):
        r = DSTS[self.dst_next % len(DSTS)]
        self.dst_next += 1
        return r

    def ld(self, kind, reg=None, htag=0):
        """A clean unit-stride ("u") or strided ("s") load of the load area."""
        reg = self.dst() if reg is None else reg
        a = self.ld_next
        self.ld_next = LD_LO + (self.ld_next - LD_LO + 0x140) % (LD_HI - LD_LO - 0x1000)
        if kind == "u":
            return E.load(reg, a, htag=htag)
        stride = LD_STRIDES[(a >> 6) % len(LD_STRIDES)]
        return E.load(reg, a, funct=C.LS_STRIDED, stride=stride, htag=htag)

    def st(self, kind, reg=24, htag=0):
        """A unit-stride ("u") or strided ("s") store of clean v24 to a store area
        of its own (0x100 bytes; the areas are reused after ST_HI)."""
        a = self.st_next
        self.st_next = ST_LO + (self.st_next - ST_LO + 0x100) % (ST_HI - ST_LO)
        if kind == "u":
            return E.store(reg, a, htag=htag)
        stride = ST_STRIDES[(a >> 8) % len(ST_STRIDES)]
        return E.store(reg, a, funct=C.LS_STRIDED, stride=stride, htag=htag)

    def gather(self, reg=None, htag=0):
        reg = self.dst() if reg is None else reg
        return E.load(reg, GATHER, funct=C.LS_INDEXED, vs2=4, htag=htag)

    def scatter(self, htag=0):
        return E.store(24, SCATTER, funct=C.LS_INDEXED, vs2=4, htag=htag)

    async def one(self, frame):
        """One access alone: sent once everything older has responded, with a
        CLRTRAP behind it, and waited for."""
        await self.send([frame, E.clrtrap()])
        await self.drain()

    async def group(self, frames):
        """Accesses back to back, a CLRTRAP behind them, waited for."""
        await self.send(frames + [E.clrtrap()])
        await self.drain()

    def mark(self, label, what):
        """Log how many errors (responses, memory, checks) the step before
        found: the log then names the kinds of access that fail."""
        n = len(self.sb.errors) + len(self.failures)
        new, self.marked = n - getattr(self, "marked", 0), n
        self.logger.info(f"{label}: {what}: {new} new errors")

    async def clean_traffic(self, label, rewrite):
        """The clean accesses (module text) after the case's CLRTRAP; rewrite:
        registers loaded again first (the damaged index register, the
        machine-checked destination). Ends with the register file and the
        safety manager checked."""
        ns, ne = self.nslots, self.nentries
        self.mark(label, "the case")
        await self.send([E.setvl(self.n32, 32, 1)])
        for r in rewrite:
            await self.one(self.ld("u", r))
        self.mark(label, f"loads of {', '.join(f'v{r}' for r in rewrite)} alone")
        # one at a time: 2 x entries stores, the kinds alternating and swapped
        # after the first pass, so that each kind takes every entry; loads
        # among them
        for j in range(2 * ne):
            await self.one(self.st("us"[(j + j // ne) % 2]))
            if j % (ne // 2) == 0:
                await self.one(self.ld("us"[j // (ne // 2) % 2]))
        self.mark(label, "unit-stride and strided stores and loads alone")
        # back to back
        await self.group([self.ld("us"[i % 2]) for i in range(ns + 2)])
        self.mark(label, f"{ns + 2} loads back to back")
        await self.group([self.st("usu"[j % 3]) for j in range(2 * ne)])
        self.mark(label, f"{2 * ne} stores back to back")
        mixed = []
        for i in range(ns):
            mixed += [self.ld("us"[i % 2]), self.st("su"[i % 2])]
        await self.group(mixed)
        self.mark(label, "loads and stores interleaved back to back")
        for _ in range(PAIRS):
            await self.group([self.ld("u"), self.ld("u")])
        self.mark(label, "pairs of unit-stride loads back to back")
        # clean indexed accesses, one at a time and back to back
        await self.one(self.gather())
        await self.one(self.scatter())
        self.mark(label, "a gather and a scatter alone")
        await self.group([self.gather(), self.ld("u"), self.scatter(), self.st("u"),
                          self.gather(), self.ld("s"), self.scatter(), self.st("s"),
                          self.gather(), self.gather(), self.scatter(), self.scatter()])
        self.mark(label, "gathers and scatters back to back among other accesses")
        # after the clean indexed accesses
        for _ in range(PAIRS):
            await self.group([self.ld("u"), self.ld("u")])
        self.mark(label, "pairs of unit-stride loads after the indexed accesses")
        for j in range(ne):
            await self.one(self.st("usu"[j % 3]))
        self.mark(label, "stores alone after the indexed accesses")
        await self.check_vrf_now(f"{label}: after the clean accesses")
        await self.check_quiet(f"{label}: clean accesses")
        self.mark(label, "register file and safety manager")
        await self.send([E.clrtrap()])
        await self.drain()

    # ------------------------------------------------------------------ cases
    async def mchecked_case(self, label, lane, kind):
        """An indexed access ("gather": VD v16, or "scatter": clean v24) with
        VS2 the damaged v8, sent alone: MCHECK ECC_UE (the model); a scatter
        writes nothing; one ECC_UE report; CLRTRAP; the clean accesses."""
        await self.inject_index(8, lane, label)
        if kind == "scatter":
            indexed = E.store(24, SCATTER, funct=C.LS_INDEXED, vs2=8, htag=0x5E0)
        else:
            indexed = E.load(16, GATHER, funct=C.LS_INDEXED, vs2=8, htag=0x4E0)
        self.watch.clear()
        await self.send([indexed])
        await self.drain()
        await self.send([E.clrtrap()])
        await self.drain()
        if kind == "scatter":
            self.check_not_written(SCATTER, IDX_TOP + 4, f"{label}: machine-checked scatter")
        await self.check_ue_once(f"{label}: machine-checked {kind}", lane)
        await self.clean_traffic(label, rewrite=(8, 16) if kind == "gather" else (8,))

    async def flushed_case(self, label, lane, kind):
        """An indexed access with VS2 the damaged v5 sent right behind a load
        whose first read beat answers SLVERR LATE cycles late: TRAP
        LOAD_SLVERR, the indexed access FLUSHED (the model); the read of its
        damaged index beat before the flush (precondition: one ECC_UE report;
        for a scatter also its index-beat read event before ``ctl.flush``); a
        scatter writes nothing; CLRTRAP; the clean accesses (v5 loaded again
        first)."""
        await self.inject_index(5, lane, label)
        self.set_read_error(TRAP_LD, C.RESP_SLVERR)
        self.env.mem.rd.latency = LATE
        self.env.mem.rd.jitter = 0
        if kind == "scatter":
            indexed = E.store(24, SCATTER, funct=C.LS_INDEXED, vs2=5, htag=0x6E1)
        else:
            indexed = E.load(16, GATHER, funct=C.LS_INDEXED, vs2=5, htag=0x6E1)
        self.watch.clear()
        await self.send([E.load(6, TRAP_LD, htag=0x6E0), indexed])   # TRAP, FLUSHED
        await self.drain()
        self.env.mem.apply_backpressure()  # the configured read latency again
        del self.env.mem.rd.err_map[TRAP_LD]
        del self.sb.mem.rd_err[TRAP_LD]
        fl = self.watch.flushes
        self.check_precondition(len(fl) == 1, f"{label}: {len(fl)} ctl.flush pulses, "
                                              f"expected 1")
        if kind == "scatter":
            idx = self.slot(5, 0)
            before = [c for c, s in self.watch.st_reads if s == idx and fl and c < fl[0]]
            self.check_precondition(before, f"{label}: the scatter read index beat v5[0] "
                                            f"before the flush")
            self.check_not_written(SCATTER, IDX_TOP + 4, f"{label}: FLUSHED scatter")
        await self.send([E.clrtrap()])
        await self.drain()
        await self.check_ue_once(f"{label}: flushed {kind}", lane, flushed=True)
        await self.clean_traffic(label, rewrite=(5,))
