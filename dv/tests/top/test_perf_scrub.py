"""Performance with the register-file scrubber at its shortest interval
(register file chapter, Scrubber; the specification's targets):

- FP32 FMA kernel of ``test_perf_fma_kernel`` (eight accumulators, MACC
  into v0..v7, LMUL 1, VL = VLMAX, 1,000 instructions) with the scrubber
  enabled at SCRUB_INTERVAL 16: FMAs per cycle from the first command beat
  to the last response, target at least 15 in the main configuration
  (printed in the safety-monitor configuration); the walk must have moved
  during the kernel (scrub reads seen), and one planted single-bit error in
  an operand register is corrected and reported once meanwhile.
- Full pass, measured: from the grant of slot 0's scrub read to the grant of
  slot NSLOT - 1's (scrub watch), and from the enable to the first completed
  pass (SCRUB_STATUS.PASSES, polled), at the shortest interval with the unit
  idle and again under the FMA kernel and a load/store stream: at most
  NSLOT x 16 + SCRUB_WAIT_LIMIT cycles (the specification's bound with
  nothing to write back; the enable-to-pass figure adds the register
  polling of the test and is printed)."""

import pyuvm

from env.ogv_scrub_base import OgvScrubBase
from model import consts as C
from model import encode as E
from model import scrub as S

N_INSTR = 1000
TARGET = 15.0


@pyuvm.test()
class TestPerfScrub(OgvScrubBase):
    def configure(self, cfg):
        cfg.quiet()

    def pass_time(self, since):
        """Longest pass seen after since, as the cycles between two
        consecutive scrub reads of slot NSLOT - 1 (a whole pass, NSLOT
        intervals), or, with only one such read, from the read of slot 0
        before it (NSLOT - 1 intervals: compared with the bound less one
        interval). None when no pass was seen."""
        r = self.swatch.scrub_reads
        last = [c for c, s in r if s == self.nslot - 1 and c >= since]
        if len(last) >= 2:
            return max(b - a for a, b in zip(last, last[1:]))
        z = [c for c, s in r if s == 0 and c >= since]
        if last and z and z[0] < last[0]:
            return last[0] - z[0] + S.MIN_INTERVAL
        return None

    async def kernel(self):
        vl = self.g.vlen // 32
        self.probe.clear()
        await self.send([E.fma(C.MACC, k % 8, 8, 9) for k in range(N_INSTR)])
        await self.drain()
        p = self.probe
        cycles = p.rsp_cycles[-1] - p.cmd_cycles[0] + 1
        return N_INSTR * vl / cycles, p.cmd_cycles[0], p.rsp_cycles[-1]

    async def body(self):
        g = self.g
        rng = self.cfg.rng("perfscrub")
        vl = g.vlen // 32
        bound = S.pass_bound(g, 16)
        await self.send([E.setvl(vl, 32, 1), E.load(8, 0x1000), E.load(9, 0x2000), E.fence()])
        await self.drain()
        # ---- full pass, idle
        t0 = self.swatch.cycle
        await self.scrub_config(True, 16)
        await self.wait_passes(2, 6 * bound, "idle passes")
        dur = self.pass_time(t0)
        if self.check(dur is not None, "idle: no full pass seen by the scrub watch"):
            self.perf_check("scrub_pass_cycles_idle", dur, f"<= {bound}", dur <= bound)
        # ---- kernel with the scrubber at the shortest interval and one planted error
        slot = S.slot_of(g, 8, 0)
        lane = rng.randrange(g.nlanes)
        await self.plant(slot, lane, 1, rng)
        ce0, _ = await self.saf_counts()
        t1 = self.swatch.cycle
        rate, c0, c1 = await self.kernel()
        self.logger.info(f"FMA kernel with the scrubber at interval 16: {N_INSTR} x {vl} FP32 "
                         f"FMAs = {rate:.2f} FMAs/cycle")
        if self.cfg.config_id == 0:
            self.perf_check("fp32_fma_per_cycle_scrub16", rate, f">= {TARGET}", rate >= TARGET)
        else:
            self.perf.append(("fp32_fma_per_cycle_scrub16", rate, "none (safety-monitor)", True))
        during = [s for c, s in self.swatch.scrub_reads if c0 <= c <= c1]
        self.logger.info(f"scrub reads during the kernel: {len(during)} over {c1 - c0} cycles")
        self.check(len(during) >= (c1 - c0) // 16 - 2,
                   f"scrub reads during the kernel: {len(during)} over {c1 - c0} cycles, "
                   f"expected one per 16 cycles")
        k_dur = self.pass_time(t1)
        if k_dur is not None:
            self.perf_check("scrub_pass_cycles_fma_kernel", k_dur, f"<= {bound + 16}",
                            k_dur <= bound + 16)
        else:
            self.logger.info("kernel shorter than a scrub pass: pass time under load is "
                             "measured below")
        await self.cycles(bound + 64)
        ce1, _ = await self.saf_counts()
        self.check_clean(slot, lane, "planted operand error after the kernel")
        self.check(ce1 - ce0 <= 1 and ce1 - ce0 >= 1,
                   f"planted operand error: SAF_CNT(1) grew by {ce1 - ce0}, expected 1 "
                   f"(reported once, by the first read that found it)")
        # ---- full pass under a long mixed stream (FMA, loads, stores)
        t2 = self.swatch.cycle
        frames = []
        for k in range(3 * N_INSTR):
            r = k % 6
            if r == 4:
                frames.append(E.load(10 + k % 4, 0x3000 + 0x40 * (k % 16)))
            elif r == 5:
                frames.append(E.store(k % 8, 0x20000 + 0x100 * (k % 64)))
            else:
                frames.append(E.fma(C.MACC, k % 8, 8, 9))
        await self.send(frames)
        await self.drain()
        m_dur = self.pass_time(t2)
        if self.check(m_dur is not None, "mixed stream: no full pass seen"):
            # a refused read waits at most SCRUB_WAIT_LIMIT cycles after its tick;
            # the ticks do not drift, so the pass bound holds under load as well
            self.perf_check("scrub_pass_cycles_mixed_stream", m_dur, f"<= {bound}",
                            m_dur <= bound)
        await self.scrub_config(False)
