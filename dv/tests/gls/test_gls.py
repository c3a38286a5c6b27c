"""Gate-level tests of the synthesized ogv_top netlist (safety-monitor
configuration) in Icarus: the X check after reset from an all-X start, then
one command sequence checked against the reference model, then the
reductions after a reset of their own (test plan, Gate-level netlist
test)."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam, AxiStreamBus, AxiStreamFrame, AxiStreamSink
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamSource

from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E
from model.memory import MemImage
from model.model import Geometry, OgvModel

import gls_frames as GF

CLK_NS = 2.5    # 400 MHz core clock
PCLK_NS = 10.0  # 100 MHz register clock
RESET_CYCLES = 3   # integration chapter: each reset held at least three cycles of its clock
CLEAR_CYCLES = 32  # register-file clear after rst_ni deasserts (NSLOT / 2)
X_CHECK_CYCLES = 64
CONFIG = 1
MEM_SIZE = 1 << 16
SEED = 12

# control outputs that must be 0 or 1 from the release of their domain's reset
CORE_CTRL = ["s_cmd_tready", "m_rsp_tvalid", "m_axi_awvalid", "m_axi_wvalid",
             "m_axi_bready", "m_axi_arvalid", "m_axi_rready", "irq_fault_o",
             "irq_done_o", "fault_level_o", "quiesce_ack_o"]
REG_CTRL = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
            "s_axil_rvalid"]
# payload outputs that must be known whenever their valid is high
PAYLOAD = {
    "m_rsp_tvalid": ["m_rsp_tdata", "m_rsp_tlast"],
    "m_axi_awvalid": ["m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize",
                      "m_axi_awburst", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot"],
    "m_axi_wvalid": ["m_axi_wdata", "m_axi_wstrb", "m_axi_wlast"],
    "m_axi_arvalid": ["m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize",
                      "m_axi_arburst", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot"],
}
# inputs driven to a known value from time 0 (the bus models take theirs over)
INPUTS_ZERO = ["test_en_i", "quiesce_req_i", "s_cmd_tvalid", "s_cmd_tdata", "s_cmd_tlast",
               "m_rsp_tready",
               "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
               "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast",
               "m_axi_rvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid",
               "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready",
               "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready"]


def known(sig):
    return sig.value.is_resolvable


def start_clocks(dut):
    """Both clocks; a test's tasks end with the test, so each test starts them."""
    Clock(dut.clk, CLK_NS, unit="ns").start()
    Clock(dut.pclk, PCLK_NS, unit="ns").start()


async def apply_reset(dut):
    """Both resets asserted together; rst_ni released after RESET_CYCLES clk
    cycles, prst_ni after RESET_CYCLES pclk cycles. Returns when both are high."""
    dut.rst_ni.value = 0
    dut.prst_ni.value = 0

    async def release(clk, rst):
        await ClockCycles(clk, RESET_CYCLES)
        await FallingEdge(clk)
        rst.value = 1

    core = cocotb.start_soon(release(dut.clk, dut.rst_ni))
    reg = cocotb.start_soon(release(dut.pclk, dut.prst_ni))
    await core
    await reg


@cocotb.test()
async def test_reset_x(dut):
    """From an all-X start, every control output is 0/1 from the release of
    its domain's reset for X_CHECK_CYCLES clk cycles."""
    for name in INPUTS_ZERO:
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    dut.prst_ni.value = 0
    await Timer(1, unit="ns")
    unknown_at_start = [n for n in CORE_CTRL + REG_CTRL if not known(getattr(dut, n))]
    dut._log.info("control outputs unknown before the first clock edge: %d of %d (%s)",
                  len(unknown_at_start), len(CORE_CTRL + REG_CTRL),
                  " ".join(unknown_at_start) or "none")
    start_clocks(dut)
    errors = []
    checks = 0
    core_rel = cocotb.start_soon(apply_reset(dut))
    cycle = 0
    while cycle < X_CHECK_CYCLES:
        await FallingEdge(dut.clk)
        names = []
        if int(dut.rst_ni.value) == 1:
            names += CORE_CTRL
        if int(dut.prst_ni.value) == 1:
            names += REG_CTRL
        if int(dut.rst_ni.value) == 1 and int(dut.prst_ni.value) == 1:
            cycle += 1
        for n in names:
            checks += 1
            v = getattr(dut, n).value
            if not v.is_resolvable:
                errors.append(f"{n} = {v} at {get_sim_time('ns')} ns")
    await core_rel
    dut._log.info("X check: %d output samples over %d cycles after both resets "
                  "released, outputs checked: %s", checks, X_CHECK_CYCLES,
                  " ".join(CORE_CTRL + REG_CTRL))
    for e in errors[:40]:
        dut._log.error("unknown control output: %s", e)
    assert not errors, f"{len(errors)} unknown control output samples after reset"


async def watch_payload(dut, errors):
    """Every payload output is known whenever its valid is high."""
    while True:
        await FallingEdge(dut.clk)
        for valid, payload in PAYLOAD.items():
            if not known(getattr(dut, valid)):
                errors.append(f"{valid} unknown at {get_sim_time('ns')} ns")
                continue
            if int(getattr(dut, valid).value):
                for n in payload:
                    if not known(getattr(dut, n)):
                        errors.append(f"{n} unknown with {valid} high at "
                                      f"{get_sim_time('ns')} ns")
        for n in CORE_CTRL + REG_CTRL:
            if not known(getattr(dut, n)):
                errors.append(f"{n} unknown at {get_sim_time('ns')} ns")


ONE32 = 0x3F800000
BIG32 = 0x7F7FFFFF  # largest finite FP32: its square overflows
TRAP_HTAG = 0x111


def frames_of(rng, geom):
    """The command sequence, the memory it reads and the byte ranges it stores.

    First part: SETVL, three loads, MACC, vector-scalar MUL, two stores,
    GETFLAGS, FENCE. Then one DIV and one MISC (MIN) on the loaded registers,
    with their results stored. Then a trap and its restore: v8 and v9 are
    loaded with known words, the overflow trap is enabled, MUL v8 = v7 * v7
    overflows at element 1 (TRAP, cause FP), the younger ADD into v9, a
    chained store of v8 and a GETFLAGS complete FLUSHED, CLRTRAP ends the
    trapped state, and stores of v8 and v9 read back the restored words."""
    vl = geom.vlen // 32  # LMUL 1, SEW 32: one register
    a, b, c, y = 0x1000, 0x1100, 0x1200, 0x2000
    t, o8, o9, z = 0x1300, 0x1400, 0x1500, 0x3000
    scalar = 0x3FC00000  # 1.5
    data = {addr: pack([rand_fp(C.FP32, rng, p_special=0, p_sub=0) for _ in range(vl)], 32)
            for addr in (a, b, c, o8, o9)}
    # element 1 (and 3, where the register has it) overflows; element 0 does not
    data[t] = pack([ONE32 if k % 2 == 0 else BIG32 for k in range(vl)], 32)
    frames = [E.setvl(vl, 32, 1, htag=0x101),
              E.load(1, a, sew=32, htag=0x102),
              E.load(2, b, sew=32, htag=0x103),
              E.load(3, c, sew=32, htag=0x104),
              E.fma(C.MACC, 3, 1, 2, fmt=C.FP32, htag=0x105),
              E.fma(C.MUL, 4, 0, 3, fmt=C.FP32, scalar=scalar, htag=0x106),
              E.store(3, y, sew=32, htag=0x107),
              E.store(4, y + 0x100, sew=32, htag=0x108),
              E.getflags(htag=0x109),
              E.fence(htag=0x10A),
              # one DIV and one MISC command
              E.div(C.DIV, 5, 1, 2, fmt=C.FP32, htag=0x10B),
              E.misc(C.MIN, 6, 1, 2, fmt=C.FP32, htag=0x10C),
              E.store(5, y + 0x200, sew=32, htag=0x10D),
              E.store(6, y + 0x300, sew=32, htag=0x10E),
              # a trap and its restore
              E.load(7, t, sew=32, htag=0x10F),
              E.load(8, o8, sew=32, htag=0x110),
              E.load(9, o9, sew=32, htag=0x120),
              E.settrap(C.OF, htag=0x121),
              E.fma(C.MUL, 8, 7, 7, fmt=C.FP32, htag=TRAP_HTAG),  # TRAP at element 1
              E.fma(C.ADD, 9, 1, 2, fmt=C.FP32, htag=0x112),       # FLUSHED, restored
              E.store(8, z + 0x200, sew=32, htag=0x113),           # FLUSHED, never on AXI
              E.getflags(htag=0x114),                              # FLUSHED
              E.clrtrap(htag=0x115),
              E.settrap(0, htag=0x116),
              E.store(8, z, sew=32, htag=0x117),                   # the restored v8
              E.store(9, z + 0x100, sew=32, htag=0x118),           # the restored v9
              E.fence(htag=0x119)]
    stored = [(y, vl * 4), (y + 0x100, vl * 4), (y + 0x200, vl * 4), (y + 0x300, vl * 4),
              (z, vl * 4), (z + 0x100, vl * 4), (z + 0x200, vl * 4)]
    restored = [("v8", o8, z, vl * 4), ("v9", o9, z + 0x100, vl * 4)]
    return frames, data, stored, restored


def check_trap(expected, restored, errors):
    """The expected responses hold the trap the sequence is written for (TRAP of
    the MUL with cause FP at element 1, four FLUSHED after it, CLRTRAP OK) and
    the restored registers hold their loaded words, so that the sequence still
    tests the restore if the model or the encodings change."""
    kinds = [r.status for r in expected]
    traps = [i for i, r in enumerate(expected) if r.status == C.ST_TRAP]
    if len(traps) != 1:
        errors.append(f"model: {len(traps)} TRAP responses expected, 1 intended")
        return
    i = traps[0]
    trap = expected[i]
    if (trap.htag, trap.cause, trap.elem) != (TRAP_HTAG, C.C_FP, 1) or not trap.flags & C.OF:
        errors.append(f"model: TRAP {trap}, intended htag 0x{TRAP_HTAG:x} cause FP elem 1 OF")
    if kinds[i + 1:i + 4] != [C.ST_FLUSHED] * 3 or kinds[i + 4] != C.ST_OK:
        errors.append("model: responses after the TRAP are "
                      + " ".join(C.ST_NAMES[k] for k in kinds[i + 1:i + 5])
                      + ", intended FLUSHED FLUSHED FLUSHED OK")
    for name, want, have in restored:
        if want != have:
            errors.append(f"model: {name} after the restore {have.hex()}, "
                          f"intended the loaded {want.hex()}")


SCRUB_CTRL, SCRUB_INTERVAL, SCRUB_CE, SCRUB_UE = 0x030, 0x034, 0x064, 0x068
SCRUB_EN = 1
SCRUB_MIN_INTERVAL = 16  # register chapter: SCRUB_INTERVAL values below 16 act as 16
SCRUB_LIMIT = 2000       # cycles from the apply to SCRUB_CE = 1 (slot 0 is read first)
QUIESCE_LIMIT = 2000     # cycles from the request to quiesce_ack_o
QUIESCE_HOLD = 24        # cycles the request is held after the acknowledge
RSP_TIMEOUT = 3000       # cycles per part of the sequence
RED_TIMEOUT = 600        # cycles for the reduction test's ten commands (loads, two sums, stores)


class Regs:
    """AXI4-Lite master on s_axil (pclk domain); a response other than OKAY
    is an error."""

    def __init__(self, dut, errors):
        self.m = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.pclk, dut.prst_ni,
                               reset_active_level=False)
        self.errors = errors

    async def write(self, addr, value):
        r = await self.m.write(addr, int(value).to_bytes(4, "little"))
        if int(r.resp) != 0:
            self.errors.append(f"register write 0x{addr:03x}: response {int(r.resp)}")

    async def read(self, addr):
        r = await self.m.read(addr, 4)
        if int(r.resp) != 0:
            self.errors.append(f"register read 0x{addr:03x}: response {int(r.resp)}")
        return int.from_bytes(r.data, "little")

    async def apply(self):
        """CTRL.SHADOW_APPLY, then STATUS until SHADOW_PEND clears (the unit
        applies the shadow set when it is idle)."""
        await self.write(C.REG_CTRL, C.CTRL_SHADOW_APPLY)
        for _ in range(200):
            if not await self.read(C.REG_STATUS) & C.STAT_SHADOW_PEND:
                return
        self.errors.append("STATUS.SHADOW_PEND still set after 200 reads")


class Rsps:
    """Responses from m_rsp, in order."""

    def __init__(self, dut, sink, errors):
        self.dut = dut
        self.sink = sink
        self.errors = errors
        self.got = []

    def poll(self):
        while not self.sink.empty():
            frame = self.sink.recv_nowait()
            if len(frame.tdata) != 1:
                self.errors.append(f"response frame of {len(frame.tdata)} beats")
            self.got += [E.decode_rsp(int(w)) for w in frame.tdata]

    async def wait(self, n, label, limit=RSP_TIMEOUT):
        """Until n responses have arrived; a time-out (limit cycles) is an error."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            self.poll()
            if len(self.got) >= n:
                return
        self.errors.append(f"time-out in {label}: {len(self.got)} of {n} responses after "
                           f"{limit} cycles")


def run_model(model, frames, expected):
    for f in frames:
        out = model.execute(f)
        if out.rsp is not None:
            expected.append(out.rsp)


async def mpu_program(regs, nregion):
    """Region 0 from the first sequence's regions, the others disabled."""
    for i in range(nregion):
        base, limit, attr = GF.REGIONS[i] if i < len(GF.REGIONS) else (0, 0, 0)
        off = C.REG_MPU_BASE0 + C.MPU_STRIDE * i
        await regs.write(off, base)
        await regs.write(off + C.MPU_LIMIT_OFF, limit)
        await regs.write(off + C.MPU_ATTR_OFF, attr)
    await regs.apply()


async def scrub_part(dut, regs, rsps, src, frames, n_expected, errors):
    """Arm a single-bit VRF ECC injection in lane 0 (SAF_INJECT), load v0 (its
    beat 0, slot 0, is stored with one flipped bit), then enable the scrubber
    at its shortest interval through the shadow set and wait until SCRUB_CE
    counts one correction. Nothing reads v0 before, so only the scrubber can
    have found the error."""
    await regs.write(C.REG_SAF_INJECT, (0 << C.SAF_LANE_LSB) | (C.INJ_ECC_SINGLE << 1)
                     | C.INJ_ARM)
    for f in frames:
        await src.send(AxiStreamFrame(tdata=list(f)))
    await rsps.wait(n_expected, "the scrubber's load")
    ce0 = await regs.read(SCRUB_CE)
    if ce0 != 0:
        errors.append(f"SCRUB_CE {ce0} before the scrubber ran, expected 0")
    await regs.write(SCRUB_INTERVAL, SCRUB_MIN_INTERVAL)
    await regs.write(SCRUB_CTRL, SCRUB_EN)
    await regs.apply()
    t0 = get_sim_time("ns")
    ce = 0
    while (get_sim_time("ns") - t0) / CLK_NS < SCRUB_LIMIT:
        ce = await regs.read(SCRUB_CE)
        if ce:
            break
    cycles = (get_sim_time("ns") - t0) / CLK_NS
    ue = await regs.read(SCRUB_UE)
    saf_ce = await regs.read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_CE)
    level = dut.fault_level_o.value
    level = int(level) if level.is_resolvable else None
    if ce != 1 or ue != 0 or saf_ce != 1 or level != C.FS_LEVEL[C.FS_ECC_CE]:
        errors.append(f"scrub: SCRUB_CE {ce}, SCRUB_UE {ue}, SAF_CNT(ECC_CE) {saf_ce}, "
                      f"fault_level_o {level} {cycles:.0f} cycles after the apply, expected "
                      f"1, 0, 1, {C.FS_LEVEL[C.FS_ECC_CE]}")
    dut._log.info("scrub: SCRUB_CE %d, SCRUB_UE %d, SAF_CNT(ECC_CE) %d, fault_level_o %s, "
                  "%.0f cycles from the apply", ce, ue, saf_ce, level, cycles)


async def quiesce_part(dut, rsps, src, frames, n_expected, errors):
    """Queue the frames, raise quiesce_req_i while they flow, wait for
    quiesce_ack_o; while it is high no command beat is taken and no AR, AW or
    W is valid; drop the request (the acknowledge falls within two cycles) and
    let the rest of the frames complete."""
    for f in frames:
        await src.send(AxiStreamFrame(tdata=list(f)))
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.quiesce_req_i.value = 1
    t0 = get_sim_time("ns")
    for _ in range(QUIESCE_LIMIT):
        await RisingEdge(dut.clk)
        rsps.poll()
        if dut.quiesce_ack_o.value.is_resolvable and int(dut.quiesce_ack_o.value):
            break
    else:
        errors.append(f"quiesce: no quiesce_ack_o {QUIESCE_LIMIT} cycles after the request")
    t_ack = (get_sim_time("ns") - t0) / CLK_NS
    n_at_ack = len(rsps.got)
    held = 0
    for _ in range(QUIESCE_HOLD):
        await FallingEdge(dut.clk)
        busy = [n for n in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")
                if int(getattr(dut, n).value)]
        if int(dut.s_cmd_tvalid.value) and int(dut.s_cmd_tready.value):
            busy.append("s_cmd beat taken")
        if not int(dut.quiesce_ack_o.value):
            busy.append("quiesce_ack_o low")
        if busy:
            errors.append(f"quiesce: {' '.join(busy)} while acknowledged at "
                          f"{get_sim_time('ns')} ns")
        held += 1
    dut.quiesce_req_i.value = 0
    for _ in range(2):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    if int(dut.quiesce_ack_o.value):
        errors.append("quiesce: quiesce_ack_o still high two cycles after the request fell")
    dut._log.info("quiesce: acknowledged %.0f cycles after the request, %d responses of %d "
                  "then, held %d cycles, dropped", t_ack, n_at_ack, n_expected, held)
    await rsps.wait(n_expected, "the commands around the quiesce")


def compare(dut, expected, got, stored, mem, ram, errors):
    """Responses in order and stored bytes against the model's."""
    for i, exp in enumerate(expected):
        if i >= len(got):
            errors.append(f"response {i} missing: expected {exp}")
        elif got[i] != exp:
            errors.append(f"response {i}: got {got[i]}, expected {exp}")
        else:
            dut._log.info("response %d: %s", i, got[i])
            if exp.status == C.ST_TRAP:
                dut._log.info("TRAP response: htag 0x%x, cause %d, element %d, flags 0x%02x "
                              "(equal to the model)", got[i].htag, got[i].cause,
                              got[i].elem, got[i].flags)
    for extra in got[len(expected):]:
        errors.append(f"unexpected response {extra}")
    for addr, n in stored:
        want = mem.read(addr, n)
        have = ram.read(addr, n)
        if want != have:
            errors.append(f"memory at 0x{addr:x}: got {have.hex()}, expected {want.hex()}")


@cocotb.test()
async def test_cmd_sequence(dut):
    """The MPU region programmed, then SETVL, loads, MACC, vector-scalar MUL,
    stores, GETFLAGS, FENCE, DIV, MISC, a trap with its restore (frames_of),
    then the later commands (gls_frames: FDOT4, FP8 conversions, segmented
    and fault-only-first accesses), the scrubber
    correcting a planted single-bit error, and commands around a quiesce
    request; every response and the stored bytes against the reference
    model. A missing, extra or different response, a stored byte that
    differs, an unknown output (watch_payload), a register or handshake
    check or a time-out fails the test."""
    start_clocks(dut)
    geom = Geometry.of_config(CONFIG)
    rng = random.Random(SEED)
    frames, data, stored, restored = frames_of(rng, geom)
    frames_l, data_l, stored_l = GF.later_frames(rng, geom)
    frames_s, data_s = GF.scrub_frames(rng, geom)
    frames_q, stored_q = GF.quiesce_frames(geom)
    data.update(data_l)
    data.update(data_s)
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_ni,
                 reset_active_level=False, size=MEM_SIZE)
    mem = MemImage(MEM_SIZE, geom.beat_bytes)
    for addr, payload in data.items():
        ram.write(addr, payload)
        mem.write(addr, payload)
    model = OgvModel(geom, mem)
    model.mpu = GF.mpu_model(GF.REGIONS)
    errors = []
    expected = []
    run_model(model, frames, expected)
    check_trap(expected, [(name, data[src_addr], mem.read(dst, n))
                          for name, src_addr, dst, n in restored], errors)
    run_model(model, frames_l, expected)
    GF.check_later(expected, mem, errors)
    n_first = len(expected)
    run_model(model, frames_s, expected)
    n_scrub = len(expected)
    run_model(model, frames_q, expected)
    stored += stored_l + stored_q
    src = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_cmd"), dut.clk, dut.rst_ni,
                          reset_active_level=False, byte_lanes=1)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_rsp"), dut.clk, dut.rst_ni,
                         reset_active_level=False, byte_lanes=1)
    regs = Regs(dut, errors)
    rsps = Rsps(dut, sink, errors)
    dut.quiesce_req_i.value = 0
    dut.test_en_i.value = 0
    await FallingEdge(dut.clk)
    await apply_reset(dut)
    await ClockCycles(dut.clk, CLEAR_CYCLES + 4)
    watch = cocotb.start_soon(watch_payload(dut, errors))
    nregion = (await regs.read(C.REG_CFG0)) >> 24
    await mpu_program(regs, nregion)
    t0 = get_sim_time("ns")
    for f in frames + frames_l:
        await src.send(AxiStreamFrame(tdata=list(f)))
    await rsps.wait(n_first, "the command sequence")
    t1 = get_sim_time("ns")
    await scrub_part(dut, regs, rsps, src, frames_s, n_scrub, errors)
    await quiesce_part(dut, rsps, src, frames_q, len(expected), errors)
    await ClockCycles(dut.clk, 20)
    rsps.poll()
    got = rsps.got
    cycles = (t1 - t0) / CLK_NS
    total = (get_sim_time("ns") - t0) / CLK_NS
    watch.cancel()
    compare(dut, expected, got, stored, mem, ram, errors)
    dut._log.info("command sequence: %d frames, %d responses checked, %d stored bytes "
                  "checked, %.0f cycles from the first command to the last response of "
                  "the first part, %.0f to the end", len(frames + frames_l + frames_s + frames_q),
                  len(expected), sum(n for _, n in stored), cycles, total)
    for e in errors[:40]:
        dut._log.error("%s", e)
    assert not errors, f"{len(errors)} errors"


@cocotb.test()
async def test_red_sequence(dut):
    """After a reset and the register-file clear: a tree and an ordered FP32
    reduction (gls_frames.reduction_frames), responses and stored bytes
    against the reference model, every payload output known whenever its
    valid is high."""
    start_clocks(dut)
    geom = Geometry.of_config(CONFIG)
    rng = random.Random(SEED + 1)
    frames, data, stored = GF.reduction_frames(rng, geom)
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_ni,
                 reset_active_level=False, size=MEM_SIZE)
    mem = MemImage(MEM_SIZE, geom.beat_bytes)
    for addr, payload in data.items():
        ram.write(addr, payload)
        mem.write(addr, payload)
    model = OgvModel(geom, mem)
    errors = []
    expected = []
    run_model(model, frames, expected)
    src = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_cmd"), dut.clk, dut.rst_ni,
                          reset_active_level=False, byte_lanes=1)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_rsp"), dut.clk, dut.rst_ni,
                         reset_active_level=False, byte_lanes=1)
    rsps = Rsps(dut, sink, errors)
    dut.quiesce_req_i.value = 0
    dut.test_en_i.value = 0
    await FallingEdge(dut.clk)
    await apply_reset(dut)
    await ClockCycles(dut.clk, CLEAR_CYCLES + 4)
    watch = cocotb.start_soon(watch_payload(dut, errors))
    t0 = get_sim_time("ns")
    for f in frames:
        await src.send(AxiStreamFrame(tdata=list(f)))
    await rsps.wait(len(expected), "the reductions", RED_TIMEOUT)
    await ClockCycles(dut.clk, 20)
    rsps.poll()
    cycles = (get_sim_time("ns") - t0) / CLK_NS
    watch.cancel()
    compare(dut, expected, rsps.got, stored, mem, ram, errors)
    dut._log.info("reduction sequence: %d frames, %d responses checked, %d stored bytes "
                  "checked, %.0f cycles", len(frames), len(expected),
                  sum(n for _, n in stored), cycles)
    for e in errors[:40]:
        dut._log.error("%s", e)
    assert not errors, f"{len(errors)} errors"
