"""Reset of one clock domain alone with no register access outstanding: the
scenario runner of test_regs_rst_odd, test_regs_rst_even, test_regs_prst_odd
and test_regs_prst_even.

Rule (integration guide, Clocks and resets): ``rst_ni`` and ``prst_ni`` may be
asserted together, or one domain alone while no register access is
outstanding. The registers live in the ``clk`` domain (registers chapter,
Timing; register block chapter, Structure), so after ``rst_ni`` alone every
register reads its reset value (registers chapter, Register map) and after
``prst_ni`` alone every register keeps its value. No access is performed a
second time and no reply is delivered that was not asked for: every read
returns the word of the register it addresses.

A scenario starts from a reset of both domains, runs its list of completed
accesses one at a time (each read checked against the model below) and bench
events (a lane-compare diagnostic taken and ended, a command-done event),
waits 60 ``clk`` cycles, resets one domain alone (``rst_ni`` low for 4 ``clk``
cycles or ``prst_ni`` low for 5 ``pclk`` cycles), reads one register right
after the release (the register of the last write, or ID after a read of
VERSION), waits 300 ``clk`` cycles, reads every modelled register, and then
writes and reads back CG_CTRL and IRQ_EN and reads ID and VERSION.

The model holds the registers chapter's reset values and access types: RW
fields masked to their bits (CG_CTRL [0], IRQ_EN [1:0], WDOG_LIMIT and
AXI_TIMEOUT [31:0], AXI_ATTR [14:12], [10:8], [7:0], reset 0x33), IRQ_STATUS
W1C set by the command-done event, LC_CTRL.ARM setting LC_STATUS.BUSY and
clearing LC_RESULT when not busy, a clean diagnostic end reading DONE, one
more LC_PASSCNT and its LC_RESULT (registers chapter, Lane-compare
diagnostic). Every access has a time limit (2 us); a missing response is a
failure of the scenario, and the next scenario's reset of both domains drops
it. All failures of all scenarios are collected and reported at the end."""

from cocotb.triggers import ClockCycles, FallingEdge, with_timeout
from cocotbext.axi import AxiResp

import regs_map as R

ACCESS_LIMIT_NS = 2000
QUIET_BEFORE = 60  # clk cycles from the last completed access to the reset
QUIET_AFTER = 300  # clk cycles from the first read after the reset to the sweep
CORE_RESET_CLK = 4
REG_RESET_PCLK = 5

ATTR_MASK = 0x0000_77FF
RESETS = {R.CG_CTRL: 0, R.IRQ_EN: 0, R.IRQ_STATUS: 0, R.WDOG_LIMIT: 0, R.AXI_TIMEOUT: 0,
          R.AXI_ATTR: 0x33, R.LC_STATUS: 0, R.LC_PASSCNT: 0, R.LC_RESULT: 0}
RW_MASK = {R.CG_CTRL: 0x1, R.IRQ_EN: 0x3, R.WDOG_LIMIT: 0xFFFF_FFFF,
           R.AXI_TIMEOUT: 0xFFFF_FFFF, R.AXI_ATTR: ATTR_MASK}
CONSTS = {R.ID: R.ID_VALUE, R.VERSION: R.VERSION_VALUE}
NAMES = {R.ID: "ID", R.VERSION: "VERSION", R.CG_CTRL: "CG_CTRL", R.IRQ_EN: "IRQ_EN",
         R.IRQ_STATUS: "IRQ_STATUS", R.WDOG_LIMIT: "WDOG_LIMIT",
         R.AXI_TIMEOUT: "AXI_TIMEOUT", R.AXI_ATTR: "AXI_ATTR", R.LC_CTRL: "LC_CTRL",
         R.LC_STATUS: "LC_STATUS", R.LC_PASSCNT: "LC_PASSCNT", R.LC_RESULT: "LC_RESULT"}

# the diagnostic the bench ends cleanly: 8 passes, 2 passes per beat
LC_PASSES, LC_PPB = 8, 2
LC_RES_PACKED = (LC_PASSES << 14) | (LC_PPB << 11)  # ogv_safety_pkg::lc_res_t
LC_RESULT_WORD = (1 << 31) | (LC_PPB << 20) | LC_PASSES  # VALID, PPB, PASSES


def wr(addr, value):
    return ("w", addr, value)


def rd(addr):
    return ("r", addr)


LC_END = ("lc_end",)  # bench: the armed diagnostic is taken and ends with no mismatch
DONE_EVT = ("done_evt",)  # bench: a command with the IRQ flag committed


class RegModel:
    def __init__(self):
        self.v = dict(RESETS)

    def reset(self):
        self.v = dict(RESETS)

    def expect(self, addr):
        return CONSTS[addr] if addr in CONSTS else self.v[addr]

    def write(self, addr, value):
        if addr in RW_MASK:
            self.v[addr] = value & RW_MASK[addr]
        elif addr == R.IRQ_STATUS:
            self.v[addr] &= ~value & 0x3
        elif addr == R.LC_CTRL and value & 1 and not self.v[R.LC_STATUS] & R.LC_BUSY:
            self.v[R.LC_STATUS] = R.LC_BUSY
            self.v[R.LC_RESULT] = 0

    def event(self, what):
        if what == "done_evt":
            self.v[R.IRQ_STATUS] |= R.IRQ_DONE
        elif what == "lc_end" and self.v[R.LC_STATUS] & R.LC_BUSY:
            self.v[R.LC_STATUS] = R.LC_DONE
            self.v[R.LC_PASSCNT] += 1
            self.v[R.LC_RESULT] = LC_RESULT_WORD


class Abort(Exception):
    """An access of the scenario got no response within its limit."""


class OneDomainReset:
    def __init__(self, env, domain):
        assert domain in ("core", "reg")
        self.env = env
        self.dut = env.dut
        self.domain = domain
        self.model = RegModel()
        self.errors = []
        self.fresh = True  # both domains have just left the reset of env.start()

    def fail(self, msg):
        self.errors.append(msg)
        self.dut._log.error(msg)

    async def read(self, label, addr):
        try:
            r = await with_timeout(self.env.axil.read(addr, 4), ACCESS_LIMIT_NS, "ns")
        except TimeoutError:
            raise Abort(f"{label}: read of {NAMES[addr]} got no response "
                        f"within {ACCESS_LIMIT_NS} ns") from None
        got = int.from_bytes(r.data, "little")
        exp = self.model.expect(addr)
        if r.resp != AxiResp.OKAY:
            self.fail(f"{label}: read of {NAMES[addr]}: response {r.resp}, expected OKAY")
        if got != exp:
            self.fail(f"{label}: read of {NAMES[addr]} returned 0x{got:08x}, expected "
                      f"0x{exp:08x}")
        return got

    async def write(self, label, addr, value):
        try:
            r = await with_timeout(self.env.axil.write(addr, value.to_bytes(4, "little")),
                                   ACCESS_LIMIT_NS, "ns")
        except TimeoutError:
            raise Abort(f"{label}: write of {NAMES[addr]} got no response "
                        f"within {ACCESS_LIMIT_NS} ns") from None
        if r.resp != AxiResp.OKAY:
            self.fail(f"{label}: write of {NAMES[addr]}: response {r.resp}, expected OKAY")
        self.model.write(addr, value)

    async def bench_event(self, what):
        dut = self.dut
        if what == "done_evt":
            await self.env.pulse(dut.done_evt_i)
        elif what == "lc_end":
            await FallingEdge(dut.clk)
            dut.lc_take_i.value = 1
            dut.lc_diag_i.value = 1
            await FallingEdge(dut.clk)
            dut.lc_take_i.value = 0
            dut.lc_diag_i.value = 0
            await self.env.clk_fall(4)
            dut.lc_end_i.value = 1
            dut.lc_res_i.value = LC_RES_PACKED
            await FallingEdge(dut.clk)
            dut.lc_end_i.value = 0
            dut.lc_res_i.value = 0
        await self.env.clk_fall(4)
        self.model.event(what)

    async def run(self, label, ops, first):
        """One scenario: ops before the reset, first the register read right
        after it. Returns after its checks; failures are collected."""
        n_acc = sum(1 for op in ops if op[0] in ("w", "r"))
        label = f"{label} ({n_acc} accesses, {'rst_ni' if self.domain == 'core' else 'prst_ni'}" \
                f" alone)"
        self.dut._log.info(f"scenario {label}")
        if not self.fresh:
            await self.env.reset_both()
        self.fresh = False
        self.model.reset()
        try:
            for op in ops:
                if op[0] == "w":
                    await self.write(f"{label}, before the reset", op[1], op[2])
                elif op[0] == "r":
                    await self.read(f"{label}, before the reset", op[1])
                else:
                    await self.bench_event(op[0])
            await ClockCycles(self.dut.clk, QUIET_BEFORE)
            if self.domain == "core":
                await self.env.reset_core(CORE_RESET_CLK)
                self.model.reset()
            else:
                await self.env.reset_reg_domain(REG_RESET_PCLK)
            await self.read(f"{label}, first read after the reset", first)
            await ClockCycles(self.dut.clk, QUIET_AFTER)
            for addr in [first] + list(CONSTS) + list(RESETS):
                await self.read(f"{label}, {QUIET_AFTER} cycles after the reset", addr)
            for addr, value in ((R.CG_CTRL, 1), (R.IRQ_EN, 2), (R.CG_CTRL, 0), (R.IRQ_EN, 1)):
                await self.write(f"{label}, after the reset", addr, value)
                await self.read(f"{label}, after the reset", addr)
                await self.read(f"{label}, after the reset", R.ID)
            await self.read(f"{label}, after the reset", R.VERSION)
        except Abort as e:
            self.fail(str(e))

    def verdict(self):
        assert not self.errors, f"{len(self.errors)} failed checks:\n  " + \
            "\n  ".join(self.errors)
