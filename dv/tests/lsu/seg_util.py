"""Segmented and fault-only-first accesses in the load-store unit bench:
the instruction record, its byte-level semantics and its expected faults,
written from the programming model (Segmented accesses, Fault-only-first
loads), and a checked runner.

Field f of segment i is element i of the group vd + f x LMUL; segment i
starts at addr + i x stride (unit stride: the segments packed, stride = NF x
SEW/8), field f at byte f x SEW/8 in it; element e = i x NF + f in memory
order. Faults: the lowest faulting element in that order (misaligned
strided segment, then a byte the MPU does not permit, then a byte in a bus
beat that answers an error), reported as its segment. Fault-only-first: the
first bus beat of the access holding a byte not permitted or answering an
error; its lowest element's segment i > 0 trims VL to i (OK, result i), i =
0 traps as above. The uop carries the register span count
(NF - 1) x LMUL x BPR + ceil(VL x SEW/8 / BB) as its beats (``span``) and
NF - 1 as its NF field (``nf``); ``nfields`` is NF. lsu_env's model moves
the elements of a record that has seg_elements()."""

from cocotb.triggers import ClockCycles, RisingEdge

from lsu_env import (CAUSE_LOAD_DECERR, CAUSE_LOAD_PERM, CAUSE_LOAD_SLVERR, CAUSE_MISALIGNED,
                     CAUSE_STORE_PERM, FUNCT_STRIDED, FUNCT_UNIT, Instr)

MASK32 = 0xFFFFFFFF


class SegInstr(Instr):
    def __init__(self, kind, vd, sew, lmul, vl, addr, nf, funct=FUNCT_UNIT, stride=0, fof=0):
        super().__init__(kind, vd, sew, lmul, vl, addr, funct=funct, stride=stride)
        self.nfields = nf  # fields per segment
        self.nf = nf - 1   # the uop's NF field (lsu_env drives it)
        self.fof = fof
        self.applied_vl = vl  # the elements the access moves (a trim lowers it)
        self.result = None

    def __repr__(self):
        return super().__repr__() + f" NF={self.nfields} fof={self.fof}"

    @property
    def nbytes(self):
        return self.vl * self.nfields * self.sew // 8

    def set_span(self, geo):
        """The register span count the front end gives the uop (lsu_env
        drives it as the beats)."""
        bf = -(-(self.vl * self.sew // 8) // geo.bb)
        self.span = (self.nfields - 1) * self.lmul * geo.bpr + bf
        return self

    def seg_start(self, i):
        esz = self.sew // 8
        step = self.nfields * esz if self.funct == FUNCT_UNIT else self.stride
        return (self.addr + i * step) & MASK32

    def elements_in_order(self):
        """(segment, field, address) of every element, in memory order e."""
        esz = self.sew // 8
        for i in range(self.vl):
            a = self.seg_start(i)
            for f in range(self.nfields):
                yield i, f, (a + f * esz) & MASK32

    def seg_elements(self, model):
        """(register-file slice, memory slice) of every element moved."""
        esz = self.sew // 8
        for i, f, a in self.elements_in_order():
            if i >= self.applied_vl:
                break
            g = model.group_off(self.vd + f * self.lmul) + i * esz
            m = a % len(model.mem)
            yield slice(g, g + esz), slice(m, m + esz)

    def expected(self, regions, bb, rd_err):
        """None (no fault), ("trim", i) or (cause, segment)."""
        on = [r for r in regions if r.en]
        store = self.kind == "st"
        esz = self.sew // 8

        def permitted(b):
            return not on or any(r.base <= b <= r.limit and (r.wr if store else r.rd)
                                 for r in on)
        if self.fof:
            off = self.addr % bb
            n = self.nbytes
            nbus = (off + n - 1) // bb + 1 if n else 0
            for k in range(nbus):
                lo, hi = max(0, k * bb - off), min(n, (k + 1) * bb - off)
                beat = (self.addr - off + k * bb) & MASK32
                bad = rd_err.get(beat, 0) or not all(
                    permitted((self.addr + x) & MASK32) for x in range(lo, hi))
                if bad:
                    i = (lo // esz) // self.nfields
                    if i > 0:
                        return "trim", i
                    break
        for i, f, a in self.elements_in_order():
            if self.funct == FUNCT_STRIDED and self.seg_start(i) % esz:
                return CAUSE_MISALIGNED, i
            if not all(permitted((a + k) & MASK32) for k in range(esz)):
                return (CAUSE_STORE_PERM if store else CAUSE_LOAD_PERM), i
            if not store:
                for k in range(esz):
                    resp = rd_err.get(((a + k) & MASK32) // bb * bb, 0)
                    if resp:
                        return (CAUSE_LOAD_DECERR if resp == 3 else CAUSE_LOAD_SLVERR), i
        return None


async def restore_span(env, model, ins):
    """Writes the register span of a trapped segmented load back from the
    model, as the history buffer restores it at the top level."""
    geo = env.geo
    first = ins.vd * geo.bpr
    for s in range(first, first + ins.nfields * ins.lmul * geo.bpr):
        await env.vrf_write(s, model.vrf[s * geo.bb:(s + 1) * geo.bb])


async def run_seg_checked(env, model, prog, regions, rd_err, timeout=20000):
    """Runs accesses whose faults are expected: each batch ends at the next
    trapping one; older ones complete OK (a fault-only-first load OK with
    its trimmed VL as result) and commit, the trapping one reports its cause
    and segment, is flushed and its span restored. Returns the outcomes."""
    bb = env.geo.bb
    seen = []
    i = 0
    while i < len(prog):
        batch, exp = [], None
        while i < len(prog) and (exp is None or exp[0] == "trim"):
            ins = prog[i]
            i += 1
            exp = ins.expected(regions, bb, rd_err) if isinstance(ins, SegInstr) else None
            if exp and exp[0] == "trim":
                ins.applied_vl = exp[1]
            batch.append(ins)
        for ins in batch:
            await env.issue(ins)
        for _ in range(timeout):
            await RisingEdge(env.dut.clk)
            if all(x.cpl is not None for x in batch):
                break
        trapping = exp is not None and exp[0] != "trim"
        ok_part = batch[:-1] if trapping else batch
        for ins in ok_part:
            assert ins.cpl == (0, 0, 0, 0), f"{ins}: completion {ins.cpl}, expected OK"
            if isinstance(ins, SegInstr) and ins.fof:
                assert ins.result == ins.applied_vl, \
                    f"{ins}: result {ins.result}, expected VL {ins.applied_vl}"
        if trapping:
            last = batch[-1]
            assert last.cpl == (1, 0) + exp, f"{last}: completion {last.cpl}, expected {exp}"
            for _ in range(timeout):
                await RisingEdge(env.dut.clk)
                if env.next_commit >= len(env.prog) - 1:
                    break
            env.flush_req = True
            await ClockCycles(env.dut.clk, 3)
        assert await env.wait_all(timeout), "program did not complete"
        for ins in ok_part:
            (model.load if ins.kind == "ld" else model.store)(ins)
        if trapping and batch[-1].kind == "ld":
            await restore_span(env, model, batch[-1])
        seen += [(ins, ins.cpl, getattr(ins, "result", None)) for ins in batch]
    return seen


def random_seg(rng, geo, kind, mem_lo, mem_hi, vd_base, vd_span=16, sew=None, nf=None,
               strided=None, fof=0):
    """A legal segmented access whose register span lies in [vd_base, vd_base
    + vd_span) and whose bytes lie in [mem_lo, mem_hi)."""
    sew = sew or rng.choice((8, 16, 32, 64))
    esz = sew // 8
    nf = nf or rng.randint(2, 8)
    lmul = rng.choice([m for m in (1, 2, 4, 8) if nf * m <= min(8, vd_span)])
    vd = vd_base + rng.choice([v for v in range(0, vd_span, lmul) if v + nf * lmul <= vd_span])
    vlmax = lmul * geo.vlen // sew
    vl = rng.choice((vlmax, rng.randint(1, vlmax), 1, min(3, vlmax)))
    seg = nf * esz
    if strided is None:
        strided = rng.random() < 0.4
    if not strided:
        n = vl * seg
        if rng.random() < 0.3:  # across a 4 KB boundary
            pages = [p for p in range(mem_lo // 4096 + 1, mem_hi // 4096)
                     if mem_lo <= p * 4096 - n + 1 and p * 4096 + n <= mem_hi]
            addr = rng.choice(pages) * 4096 - rng.randint(1, max(1, n - 1)) if pages else \
                rng.randrange(mem_lo, mem_hi - n)
        else:
            addr = rng.randrange(mem_lo, mem_hi - n)
        return SegInstr(kind, vd, sew, lmul, vl, addr, nf, fof=fof).set_span(geo)
    stride = rng.choice((seg, seg + esz, -seg, 0, -3 * esz, 0x1000 + esz, 5 * seg))
    span = (vl - 1) * abs(stride) + seg
    if span > mem_hi - mem_lo:
        vl = max(1, (mem_hi - mem_lo - seg) // abs(stride))
        span = (vl - 1) * abs(stride) + seg
    lo = mem_lo + ((vl - 1) * -stride if stride < 0 else 0)
    addr = rng.randrange(lo, lo + (mem_hi - mem_lo - span) + 1)
    addr -= addr % esz
    addr = max(addr, lo + (-lo) % esz)
    return SegInstr(kind, vd, sew, lmul, vl, addr, nf, funct=FUNCT_STRIDED,
                    stride=stride).set_span(geo)
