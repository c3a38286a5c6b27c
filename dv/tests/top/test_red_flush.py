"""A flush in the middle of a reduction: an older unit-stride load X whose
data beat answers SLVERR traps while a younger, independent reduction R
runs (ordered FP32 sum of an LMUL-8 group, tree FP32 sum of an LMUL-8
group, widening FP16 ordered sum, FP64 REDMAX). A calibration run of R
alone measures its command-to-response time D; the sweep then moves X's
read latency in steps across D, so that X's flush comes before R has read
its sources, in the middle of its passes, and after R has finished (its
result waiting for commit). In every case R and a younger store of its
destination complete FLUSHED (the store never reaches AXI), R's
destination keeps its old value (the history buffer restores it where R
wrote it), and after CLRTRAP a fresh reduction R2 on the same registers
gives the model's result: the register file is compared with the model
after each case (check_vrf_now). Precondition of each sweep (checked): one
case has the flush (the commit broadcast's flush, counted from R's
command) between a quarter and three quarters of D, and one case has it
after D."""

import pyuvm

from env.ogv_stim import pack, rand_fp
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E
from model import reduce as R

XD, SRC, SEED, DST = 0, 8, 16, 24
XADDR = 0x6000          # X's beat here answers SLVERR
STORE = 0x30000
STEPS = 14


@pyuvm.test()
class TestRedFlush(OgvTrapBase):
    def configure(self, cfg):
        cfg.quiet()

    def red(self, kind, htag, vd=DST):
        funct, fmt, widen = kind
        return E.reduction(funct, vd, SEED, SRC, fmt=fmt, widen=widen, htag=htag)

    async def setup(self, rng, kind):
        funct, fmt, widen = kind
        g = self.g
        sew = C.FMT_WIDTH[fmt]
        lmul = 4 if widen else 8
        vmax = lmul * g.vlen // sew
        self.set_memory(0x4000, pack([rand_fp(fmt, rng, p_special=0.02) for _ in range(vmax)],
                                     sew))
        self.set_memory(0x5000, rng.randbytes(16 * g.vreg_bytes))
        self.env.mem.rd.latency = self.cfg.rd_latency
        await self.send([E.setvl(16 * g.vlen // 64, 64, 8), E.load(SEED, 0x5000, sew=64),
                         E.load(DST, 0x5000 + 8 * g.vreg_bytes, sew=64),
                         E.setvl(vmax, sew, lmul), E.load(SRC, 0x4000, sew=sew)])
        await self.drain()
        return sew, vmax

    async def sweep(self, rng, kind, name):
        g = self.g
        sew, vl = await self.setup(rng, kind)
        # calibration: R alone
        self.probe.clear()
        await self.send([self.red(kind, 0x700)])
        await self.drain()
        if not self.check(len(self.probe.rsp_cycles) == 1 and len(self.probe.cmd_cycles) == 1,
                          f"{name}: calibration saw {len(self.probe.cmd_cycles)} command beats "
                          f"and {len(self.probe.rsp_cycles)} responses"):
            return
        dur = self.probe.rsp_cycles[0] - self.probe.cmd_cycles[0]
        self.logger.info(f"{name}: R alone takes {dur} cycles command to response")
        mid = late = False
        lats = sorted({max(1, int(4 + k * (dur + 30) / (STEPS - 1))) for k in range(STEPS)})
        for n, lat in enumerate(lats):
            sew, vl = await self.setup(rng, kind)
            self.watch.clear()
            self.probe.clear()
            self.env.mem.rd.latency = lat
            await self.send([E.load(XD, XADDR, sew=sew), self.red(kind, 0x800 + n),
                             E.store(DST, STORE + 0x400 * n, sew=sew)])
            await self.drain()
            self.env.mem.rd.latency = self.cfg.rd_latency
            off = self.probe.cycle - self.watch.cycle
            cmds = self.probe.cmd_cycles
            rel = None
            if len(cmds) >= 3 and self.watch.flushes:
                rel = self.watch.flushes[0] + off - cmds[2]
                mid |= dur / 4 <= rel <= 3 * dur / 4
                late |= rel > dur
            self.check(rel is not None, f"{name} latency {lat}: no flush seen")
            self.logger.info(f"{name}: X latency {lat}: flush {rel} cycles after R's command")
            self.check_not_written(STORE + 0x400 * n, vl * sew // 8,
                                   f"{name} latency {lat}: FLUSHED store")
            # after CLRTRAP the reduction runs again, into another destination
            await self.send([E.clrtrap(), self.red(kind, 0x900 + n, vd=DST + 1 + n % 7)])
            await self.drain()
            await self.check_vrf_now(f"{name}, X read latency {lat}")
        self.check_precondition(mid, f"{name}: a flush in the middle of R "
                                f"(between {dur // 4} and {3 * dur // 4} cycles)")
        self.check_precondition(late, f"{name}: a flush after R finished ({dur} cycles)")

    async def body(self):
        rng = self.cfg.rng("redflush")
        bb = self.g.beat_bytes
        self.set_read_error(XADDR - XADDR % bb, C.RESP_SLVERR)
        for kind, name in (((R.REDOSUM, C.FP32, 0), "ordered FP32"),
                           ((R.REDUSUM, C.FP32, 0), "tree FP32"),
                           ((R.REDOSUM, C.FP16, 1), "ordered widening FP16"),
                           ((R.REDMAX, C.FP64, 0), "tree FP64 REDMAX")):
            await self.sweep(rng, kind, name)
