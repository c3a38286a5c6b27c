"""Store data forwarded from the result buses (load-store unit chapter, Data
reader and Store-data forwarding; issue chapter, RAW).

Each case sends a producer and, right behind it, a one-beat unit-stride
store of the producer's destination (VL = one beat of the store's SEW); the
memory written is compared with the model at the end of the test, like
every store. Per case the monitor records the producer's write of the
stored beat (its writeback grant, cycle W; for the misc and convert pipe
also the first cycle its bus ``fwd`` carries the beat, L + 1), the store's
completion report (``cpl_rpt[CPL_ST]``), any granted store-data read of the
beat through the shared VRF port (``SH_STORE``) and the first W beat of the
store on ``m_axi``. Checked against the chapter's cycle relation:

- FMA FP32, FP16, BF16 and widening FP16 to FP32 (the beat is on
  ``fwd_early`` in W - 1, in the store buffer in W): completion in W + 2;
- FMA FP64 (``fwd_final`` in W, in the buffer in W + 1): completion in W + 3;
- misc and convert pipe, MVVV and CVT FP64 to FP32 (``fwd`` in L + 1, in the
  buffer in L + 2): completion in L + 4 when the write waits past L; when
  it is granted in L the beat is written in L + 1, so it is read from the
  VRF: requested in L + 1 for the port register, granted in L + 2, in the
  buffer in L + 3, completion in L + 5;
- a CVT whose write waits for an older division of the same register (WAW):
  with more than two generations per beat the reader takes a bus copy only
  once the generation before the stored one (the division's, written in D)
  is written, so the take is in max(L + 1, D + 1) and the completion three
  cycles later (a VRF read one cycle later still, when the beat is written
  in that cycle);

and the beat taken from the VRF only where the chapter's rule says (the
reader takes a beat from a bus when it is not written in the take cycle;
once written it is requested from the VRF for the next cycle): for the FMA
cases never (through the VRF the store would complete in W + 5), for a misc
result whose write is granted in L in L + 2, for one whose write waits
never.
The figures and the
W beat (released by the store's commit, so not a figure of the forwarding
path) are printed; the memory compare and the responses are checked against
the model."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.ogv_fault_mon import sig_val as _val
from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack
from model import consts as C
from model import encode as E

SH_STORE = 0  # shared VRF read port client of the store data (VRF chapter)
# store completion after the beat enters the store buffer (Completion) and
# the buffer cycle after the producer's write or bus (Store-data forwarding)
CPL_AFTER_BUF = 2
# from W, W, L, L (write granted in L: read from the VRF), the take, the take
# (read from the VRF)
BUF_AFTER = {"early": 0, "final": 1, "misc": 2, "misc_vrf": 3, "take": 1, "take_vrf": 2}
THREE32, ONE5_32 = 0x40400000, 0x3FC00000



@pyuvm.test()
class TestStoreFwd(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC", "DIV"}
        # The chapter's cycle relation holds for a store whose data reader
        # already waits for the beat: its frame follows the producer's with
        # no pause on s_cmd. Random pauses there (three cycles between an
        # MVVV and its store on seed 12, CONFIG 1) decide the store after L,
        # which the relation does not cover. AXI back-pressure stays random.
        cfg.cmd_gap = 0.0

    async def monitor(self):
        d = self.dut
        g = self.g
        fma_wr = [d.fma_wr[p] for p in range(g.nfma)]
        misc_wr, misc_fwd, div_wr = d.misc_wr, d.misc_fwd, d.div_wr
        st_rd = d.sh_rd[SH_STORE]
        st_cpl = d.cpl_rpt[g.nfma + 1]  # CPL_ST (top level: after the FMA pipes and loads)
        while True:
            await RisingEdge(d.clk)
            c = self.probe.cycle
            w = self.w
            if w is None:
                continue
            slot = w["slot"]
            for wr in fma_wr:
                if _val(wr.req) == 1 and _val(wr.gnt) == 1 and _val(wr.slot) == slot:
                    w["fma_wr"].append(c)
            if _val(misc_wr.req) == 1 and _val(misc_wr.gnt) == 1 and _val(misc_wr.slot) == slot:
                w["misc_wr"].append(c)
            if _val(div_wr.req) == 1 and _val(div_wr.gnt) == 1 and _val(div_wr.slot) == slot:
                w["div_wr"].append(c)
            if _val(misc_fwd.valid) == 1 and _val(misc_fwd.slot) == slot:
                w["misc_fwd"].append(c)
            if _val(st_rd.req) == 1 and _val(st_rd.gnt) == 1 and _val(st_rd.slot) == slot:
                w["st_rd"].append(c)
            if _val(st_cpl.valid) == 1:
                w["st_cpl"].append(c)
            if _val(d.m_axi_wvalid) == 1 and _val(d.m_axi_wready) == 1:
                w["w_beat"].append(c)

    def watch(self, reg):
        bpr = self.g.vlen // (64 * self.g.nlanes)
        self.w = {"slot": reg * bpr, "fma_wr": [], "misc_wr": [], "misc_fwd": [], "div_wr": [],
                  "st_rd": [], "st_cpl": [], "w_beat": []}

    def rand32(self, rng, n):
        return [(rng.getrandbits(1) << 31) | (rng.randrange(110, 145) << 23)
                | rng.getrandbits(23) for _ in range(n)]

    def rand64(self, rng, n):
        return [(rng.getrandbits(1) << 63) | (rng.randrange(1000, 1050) << 52)
                | rng.getrandbits(52) for _ in range(n)]

    def rand16(self, rng, fmt, n):
        if fmt == C.BF16:
            return [(rng.getrandbits(1) << 15) | (rng.randrange(110, 145) << 7)
                    | rng.getrandbits(7) for _ in range(n)]
        return [(rng.getrandbits(1) << 15) | (rng.randrange(10, 20) << 10)
                | rng.getrandbits(10) for _ in range(n)]

    async def setup(self, rng, k, width, fmt=None):
        """v1, v2, v3 with random values of width bits (one register each)."""
        g = self.g
        n = g.vlen // width
        base = 0x4000 + 0x400 * k
        for r in range(3):
            if width == 64:
                vals = self.rand64(rng, n)
            elif width == 32:
                vals = self.rand32(rng, n)
            else:
                vals = self.rand16(rng, fmt, n)
            self.set_memory(base + 0x100 * r, pack(vals, width))
        await self.send([E.setvl(n, width, 1)]
                        + [E.load(1 + r, base + 0x100 * r, sew=width) for r in range(3)]
                        + [E.fence()])
        await self.drain()

    def report(self, label, start_name, start, kind, vrf_reads=()):
        """vrf_reads: the cycles (from start) of the store-data VRF reads of
        the beat the chapter's rule gives (the VRF when the beat is written in
        the take cycle, else the bus)."""
        w = self.w
        self.w = None
        if start is None or not w["st_cpl"]:
            self.fail(f"{label}: {start_name} {start} / store completion {w['st_cpl']} not seen")
            return
        cpl = w["st_cpl"][0]
        want = BUF_AFTER[kind] + CPL_AFTER_BUF
        got = cpl - start
        wbeat = (f"{w['w_beat'][0] - start:+d}" if w["w_beat"] else "none")
        self.logger.info(f"STORE FWD {label}: {start_name} at cycle {start}; store complete "
                         f"{got:+d} (chapter {want:+d}), first W beat {wbeat}; producer writes "
                         f"{[c - start for c in w['fma_wr'] + w['misc_wr']]}, store-data VRF "
                         f"reads of the beat {[c - start for c in w['st_rd']]}")
        self.perf_check(f"{label} {start_name} to store completion", got, f"== {want}",
                        got == want)
        reads = [c - start for c in w["st_rd"]]
        self.check(reads == list(vrf_reads),
                   f"{label}: store-data VRF reads of the beat at {reads} from the start, "
                   f"expected {list(vrf_reads)} (a beat not yet written is taken from a bus)")
        return cpl

    async def fma_cases(self, rng):
        g = self.g
        cases = [(C.FP32, False), (C.FP64, False), (C.FP16, False), (C.BF16, False),
                 (C.FP16, True)]
        for k, (fmt, widen) in enumerate(cases):
            width = C.FMT_WIDTH[fmt]
            label = f"FMA {C.FMT_NAMES[fmt]}" + (" widening" if widen else "")
            await self.setup(rng, k, width, fmt)
            dw = 32 if widen else width
            vl = g.beat_bytes * 8 // dw  # one destination beat
            vd = 4 if widen else 3
            frames = [E.setvl(vl, width, 1)]
            if widen:
                self.set_memory(0x7000, pack(self.rand32(rng, 2 * g.vlen // 32), 32))
                frames = [E.setvl(2 * g.vlen // 32, 32, 2), E.load(4, 0x7000)] + frames
            await self.send(frames + [E.fence()])
            await self.drain()
            self.watch(vd)
            await self.send([E.fma(C.MACC, vd, 1, 2, fmt=fmt, widen=int(widen),
                                   htag=0x500 + k)]
                            + ([E.setvl(vl, 32, 1)] if widen else [])
                            + [E.store(vd, 0x10000 + 0x400 * k, sew=dw, htag=0x540 + k),
                               E.fence()])
            await self.drain()
            w = self.w
            start = w["fma_wr"][0] if w["fma_wr"] else None
            self.report(label, "FMA write", start, "final" if fmt == C.FP64 else "early")

    async def misc_cases(self, rng):
        g = self.g
        n32 = g.beat_bytes // 4
        await self.setup(rng, 8, 32)
        # MVVV v5 <- v2, one FP32 beat
        await self.send([E.setvl(n32, 32, 1), E.fence()])
        await self.drain()
        self.watch(5)
        await self.send([E.misc(C.MVVV, 5, 0, 2, htag=0x580),
                         E.store(5, 0x12000, htag=0x581), E.fence()])
        await self.drain()
        self.misc_report("MISC MVVV")
        # CVT FP64 -> FP32 v6 <- v8 (two source beats, one destination beat)
        n64 = g.vlen // 64
        self.set_memory(0x7400, pack(self.rand64(rng, n64), 64))
        await self.send([E.setvl(n64, 64, 1), E.load(8, 0x7400, sew=64),
                         E.setvl(n32, 64, 1), E.fence()])
        await self.drain()
        self.watch(6)
        await self.send([E.misc(C.CVT, 6, 0, 8, fmt=0, stype=C.T_FP64, dtype=C.T_FP32,
                                htag=0x582),
                         E.setvl(n32, 32, 1), E.store(6, 0x12400, htag=0x583), E.fence()])
        await self.drain()
        self.misc_report("MISC CVT FP64 to FP32")
        # a CVT whose write waits for an older division of its destination (WAW)
        self.set_memory(0x7800, pack([THREE32 + rng.randrange(256) for _ in range(n32)], 32))
        self.set_memory(0x7900, pack([ONE5_32 + rng.randrange(256) for _ in range(n32)], 32))
        await self.send([E.setvl(n32, 32, 1), E.load(10, 0x7800), E.load(11, 0x7900),
                         E.fence()])
        await self.drain()
        self.watch(7)
        await self.send([E.div(C.DIV, 7, 11, 10, htag=0x584),
                         E.misc(C.CVT, 7, 0, 2, fmt=0, stype=C.T_FP32, dtype=C.T_FP32,
                                htag=0x585),
                         E.store(7, 0x12800, htag=0x586), E.fence()])
        await self.drain()
        w = self.w
        # more than two generations per beat: the reader takes a bus copy only
        # once the generation before the stored one (the division's) is
        # written, visible from the cycle after its write D, so the take is
        # in max(L + 1, D + 1) and the completion three cycles later
        start = w["misc_fwd"][0] - 1 if w["misc_fwd"] else None
        div = w["div_wr"][0] if w["div_wr"] else None
        grant = w["misc_wr"][0] if w["misc_wr"] else None
        if start is None or div is None:
            self.fail(f"MISC CVT behind a division: bus {start} / division write {div} not seen")
            self.w = None
            return
        take = max(start + 1, div + 1)
        # written in the take cycle: requested then, read from the VRF a cycle later
        vrf = grant is not None and grant + 1 <= take and grant == start
        cpl = self.report("MISC CVT behind a division (WAW)", "take cycle max(L + 1, D + 1)",
                          take, "take_vrf" if vrf else "take", [1] if vrf else [])
        if cpl is not None:
            self.logger.info(f"STORE FWD MISC CVT behind a division: division write D at "
                             f"{div - take:+d}, CVT write granted at "
                             f"{'none' if grant is None else f'{grant - take:+d}'}, from the "
                             f"take cycle")

    def misc_report(self, label):
        """The beat is on fwd in L + 1; when the write is granted in L it is
        also written in L + 1, the first cycle the store can take it, so the
        store requests it from the VRF then, for the port register of L + 2
        (data in the buffer in L + 3); when the write is granted later, it is
        taken from the bus in L + 1 (buffer in L + 2)."""
        w = self.w
        start = w["misc_fwd"][0] - 1 if w["misc_fwd"] else None  # L: on fwd in L + 1
        grant = w["misc_wr"][0] if w["misc_wr"] else None
        vrf = start is not None and grant == start
        return self.report(label, "misc result at the queue head (L)", start,
                           "misc_vrf" if vrf else "misc", [2] if vrf else [])

    async def body(self):
        rng = self.cfg.rng("store_fwd")
        self.w = None
        g = self.g
        try:
            d = self.dut
            for p in range(g.nfma):
                d.fma_wr[p].gnt  # noqa: B018 (visibility)
            d.misc_wr.gnt  # noqa: B018
            d.misc_fwd.valid  # noqa: B018
            d.sh_rd[SH_STORE].gnt  # noqa: B018
            d.cpl_rpt[g.nfma + 1].valid  # noqa: B018
        except (AttributeError, IndexError) as exc:
            self.fail(f"cannot run: fma_wr, misc_wr, misc_fwd, sh_rd or cpl_rpt of ogv_top "
                      f"are not visible ({exc})")
            return
        cocotb.start_soon(self.monitor())
        await self.fma_cases(rng)
        await self.misc_cases(rng)
