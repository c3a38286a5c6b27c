"""Base test of the top level: clocks, reset, the environment, a hang watchdog,
the end-of-test VRF dump (every register stored to memory) and the final
checks (responses, memory image, protocol errors, performance figures).

A test overrides configure() to adjust the testbench configuration and body()
to send its traffic."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer
from pyuvm import uvm_test

from model import consts as C
from model import encode as E
from model.model import MpuRegion

from .ogv_env import OgvEnv
from .ogv_frame_seq import OgvFrameSeq
from .ogv_tb_cfg import TbCfg


class TestHang(Exception):
    pass


class OgvBaseTest(uvm_test):
    dump_vrf = True
    random_memory = True  # fill the whole memory image with random bytes first

    def configure(self, cfg):
        """Adjust the testbench configuration (override)."""

    async def body(self):
        """Test traffic (override)."""

    # ------------------------------------------------------------------ phases
    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = TbCfg.from_env()
        self.cfg.test_name = type(self).__name__
        self.configure(self.cfg)
        self.g = self.cfg.geom
        self.env = OgvEnv("env", self, self.dut, self.cfg)
        self.failures = []
        self.perf = []

    async def run_phase(self):
        self.raise_objection()
        d = self.dut
        self.sb = self.env.sb
        self.probe = self.env.probe
        # Resets are driven low before the first clock edge: the design starts
        # from random state, and its checkers are only disabled in reset. They
        # are driven high first and lowered 1 ns later (before the first clock
        # edge), so that the falling edge always happens: the random initial
        # value of an input may already be low, and with no edge neither the
        # reset synchronizers' asynchronous assertion nor the bus models'
        # reset handling would see the reset, and one cycle of random design
        # state would reach the ports while the models listen.
        d.rst_ni.value = 1
        d.prst_ni.value = 1
        await Timer(1, unit="ns")
        d.rst_ni.value = 0
        d.prst_ni.value = 0
        d.test_en_i.value = 0
        # quiesce request low from the start (a build without the port has none)
        if hasattr(d, "quiesce_req_i"):
            d.quiesce_req_i.value = 0
        Clock(d.clk, self.cfg.clk_ps, unit="ps").start(start_high=False)
        Clock(d.pclk, self.cfg.pclk_ps, unit="ps").start(start_high=False)
        await self.reset_dut(cycles=16)
        if self.random_memory:
            self.set_memory(0, self.cfg.rng("memfill").randbytes(self.cfg.mem_size))
        try:
            await self.guarded(self.body())
            await self.drain()
            if self.dump_vrf:
                await self.send(self.vrf_dump_frames())
                await self.drain()
            self.sb.compare_memory(self.env.mem.mem)
        except TestHang as e:
            self.fail(f"hang: {e}")
        self.drop_objection()

    def check_phase(self):
        errs = []
        errs += self.env.sb.errors
        errs += self.env.rsp_mon.errors
        errs += self.env.mem.protocol_errors
        errs += self.failures
        for name, value, target, ok in self.perf:
            self.logger.info(f"PERF {name}: {value:.3f} (target {target}) "
                             f"{'met' if ok else 'MISSED'}")
        self.logger.info(self.env.mem.order_summary())
        self.logger.info(f"responses matched {self.env.sb.matched}, bus errors matched "
                         f"{self.env.sb.matched_async}, errors {len(errs)}")
        assert not errs, f"{len(errs)} errors; first: {errs[0]}"

    # ------------------------------------------------------------------ helpers
    def fail(self, msg):
        self.failures.append(msg)
        self.logger.error(msg)

    def check(self, cond, msg):
        if not cond:
            self.fail(msg)
        return cond

    def perf_check(self, name, value, target, ok):
        self.perf.append((name, value, target, ok))
        if not ok:
            self.fail(f"performance target missed: {name} = {value:.3f}, target {target}")

    async def cycles(self, n):
        await ClockCycles(self.dut.clk, n)

    async def reset_dut(self, cycles=16):
        """Assert both resets for cycles core clock cycles. Frames not yet sent
        and every expectation are dropped together. After the release the test
        continues two edges later in both clock domains, so that a master
        starts driving VALID at the earliest edge the AXI reset rule allows
        (the edge after the first one that samples the reset high)."""
        d = self.dut
        d.rst_ni.value = 0
        d.prst_ni.value = 0
        await ClockCycles(d.clk, cycles)
        self.env.driver.flush()
        self.env.sb.flush()
        d.prst_ni.value = 1
        await RisingEdge(d.clk)
        d.rst_ni.value = 1
        await ClockCycles(d.clk, 2)
        await ClockCycles(d.pclk, 2)

    async def reset_core_domain(self, cycles=4):
        """Assert rst_ni alone (prst_ni stays high) for cycles core clock
        cycles: the core domain, the command stream, the responses and the
        memory model reset, the AXI4-Lite master does not. Frames not yet sent
        and every expectation are dropped as in reset_dut. The test continues
        two clk edges after the release."""
        d = self.dut
        d.rst_ni.value = 0
        await ClockCycles(d.clk, cycles)
        self.env.driver.flush()
        self.env.sb.flush()
        d.rst_ni.value = 1
        await ClockCycles(d.clk, 2)

    async def reset_reg_domain(self, cycles=5):
        """Assert prst_ni alone (rst_ni stays high) for cycles register clock
        cycles: the register domain and the AXI4-Lite master reset, the core
        and its expectations do not. The test continues two pclk edges after
        the release (the AXI reset rule, as in reset_dut)."""
        d = self.dut
        d.prst_ni.value = 0
        await ClockCycles(d.pclk, cycles)
        d.prst_ni.value = 1
        await ClockCycles(d.pclk, 2)

    async def guarded(self, coro):
        """Run coro under the hang watchdog (no handshake progress for
        watchdog_cycles while work is outstanding, or the absolute limit)."""
        task = cocotb.start_soon(coro)
        start = self.probe.cycle
        while not task.done():
            await First(task.complete, ClockCycles(self.dut.clk, 200))
            if task.done():
                break
            idle = self.probe.cycle - self.probe.last_progress
            if idle > self.cfg.watchdog_cycles:
                task.cancel()
                raise TestHang(f"no handshake for {idle} cycles; "
                               f"{self.sb.outstanding()} responses outstanding")
            if self.probe.cycle - start > self.cfg.max_cycles:
                task.cancel()
                raise TestHang(f"test exceeded {self.cfg.max_cycles} cycles")
        task.result()  # re-raise an exception of the test body

    async def send(self, frames):
        """Send frames in order; returns when the last one is handed to the stream."""
        seq = OgvFrameSeq("frames", frames)
        await self.guarded(seq.start(self.env.seqr))

    async def drain(self):
        """Wait until every expected response has arrived."""
        async def wait_all():
            while self.sb.outstanding() or not self.env.driver.source.empty():
                await RisingEdge(self.dut.clk)
            await ClockCycles(self.dut.clk, 20)
        self.probe.last_progress = self.probe.cycle
        await self.guarded(wait_all())

    def vrf_dump_frames(self, base=None, htag=0xD000):
        """Store all 32 registers to the dump area (SEW 64, LMUL 8, four stores),
        or to base. Leaves the unit untrapped with VL = VLMAX at SEW 64, LMUL 8."""
        base = self.cfg.dump_base if base is None else base
        vlmax = 8 * self.g.vlen // 64
        frames = [E.clrtrap(htag=htag), E.setvl(vlmax, 64, 8, htag=htag + 1)]
        grp = 8 * self.g.vreg_bytes
        for k, reg in enumerate((0, 8, 16, 24)):
            frames.append(E.store(reg, base + k * grp, sew=64, htag=htag + 2 + k))
        frames.append(E.fence(htag=htag + 0xF))
        return frames

    def check_dump(self, base, label):
        """Compare the register dump at base (vrf_dump_frames, already drained)
        with the model's memory, except unspecified bytes; one failure per
        label naming the mismatching registers. Returns True when equal."""
        vb = self.g.vreg_bytes
        dut = self.env.mem.mem
        model = self.sb.mem
        bad = {}
        for off in range(32 * vb):
            a = base + off
            if dut[a] != model.data[a] and a not in model.unspecified:
                bad[off // vb] = bad.get(off // vb, 0) + 1
        return self.check(not bad, f"{label}: register file differs from the model in "
                          + ", ".join(f"v{r} ({n} bytes)" for r, n in sorted(bad.items())))

    async def check_vrf_now(self, label, base=None):
        """Dump the register file now (after the commands sent so far) to the
        check area, wait for it and compare it with the model. The unit is
        left untrapped at SEW 64, LMUL 8 (the caller sets its own VL again)."""
        base = self.cfg.check_base if base is None else base
        await self.send(self.vrf_dump_frames(base, htag=0xC000))
        await self.drain()
        return self.check_dump(base, label)

    # ------------------------------------------------------------- memory setup
    def set_memory(self, addr, payload):
        self.sb.set_memory(addr, bytes(payload), self.env.mem.mem)

    def set_read_error(self, beat_addr, resp):
        self.env.mem.set_read_error(beat_addr, resp)
        self.sb.mem.rd_err[beat_addr % self.cfg.mem_size] = resp

    def set_write_error(self, beat_addr, resp):
        self.env.mem.set_write_error(beat_addr, resp)
        self.sb.mem.wr_err[beat_addr % self.cfg.mem_size] = resp

    # ------------------------------------------------------------- registers
    async def reg_write(self, addr, value):
        resp = await self.env.regs.write32(addr, value)
        self.check(resp == 0, f"register write 0x{addr:03x}: response {resp}, expected OKAY")

    async def reg_read(self, addr):
        value, resp = await self.env.regs.read32(addr)
        self.check(resp == 0, f"register read 0x{addr:03x}: response {resp}, expected OKAY")
        return value

    async def shadow_apply(self, limit=200):
        """Request CTRL.SHADOW_APPLY and poll STATUS until SHADOW_PEND clears
        (the unit applies the shadow set when it is idle). Returns the number of
        STATUS reads with SHADOW_PEND still set; fails after limit reads."""
        await self.reg_write(C.REG_CTRL, C.CTRL_SHADOW_APPLY)
        for n in range(limit):
            if not await self.reg_read(C.REG_STATUS) & C.STAT_SHADOW_PEND:
                return n
        self.fail(f"STATUS.SHADOW_PEND still set after {limit} reads")
        return limit

    async def mpu_write(self, regions):
        """Write the shadow MPU regions: regions[i] = (base, limit, attr); the
        remaining regions of the configuration are disabled."""
        nmpu = (await self.reg_read(C.REG_CFG0)) >> 24
        for i in range(nmpu):
            base, limit, attr = regions[i] if i < len(regions) else (0, 0, 0)
            off = C.REG_MPU_BASE0 + C.MPU_STRIDE * i
            await self.reg_write(off, base)
            await self.reg_write(off + C.MPU_LIMIT_OFF, limit)
            await self.reg_write(off + C.MPU_ATTR_OFF, attr)
        return nmpu

    @staticmethod
    def mpu_model_regions(regions):
        """The model's view of the enabled regions among (base, limit, attr)."""
        return [MpuRegion(b, lim, bool(a & C.MPU_RD), bool(a & C.MPU_WR))
                for b, lim, a in regions if a & C.MPU_EN]
