"""Environment of the load-store unit test: drivers, monitors, reference model.

The reference model follows the programming model's memory semantics: a load
of VL elements of SEW bits writes element i of the destination group (group
bytes [i*SEW/8, (i+1)*SEW/8)) from the memory bytes at its address (unit
stride: base + i*SEW/8; strided: base + i*stride, wrapping at 32 bits) and
leaves the other bytes of the group unchanged; a store writes exactly those
memory bytes from the source group. Instructions take effect in program
order. access_fault() gives the precise fault of an access in the programming
model's element order: misaligned element, MPU permission, read error.
"""

from cocotb.utils import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge

SEW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
FUNCT_UNIT = 0
FUNCT_STRIDED = 1
FUNCT_INDEXED = 2
CAUSE_MISALIGNED = 5
CAUSE_ILLEGAL = 1
CAUSE_LOAD_PERM = 3
CAUSE_STORE_PERM = 4
CAUSE_LOAD_SLVERR = 6
CAUSE_LOAD_DECERR = 7
CAUSE_STORE_SLVERR = 8
CAUSE_STORE_DECERR = 9
CAUSE_AXI_TIMEOUT = 13
CAUSE_ECC_UE = 10


class Geometry:
    """Configuration geometry (typed in from the configuration table)."""

    def __init__(self, config):
        self.nlanes = 4 if config == 0 else 1
        self.vlen = 512 if config == 0 else 128
        self.bb = 8 * self.nlanes  # bytes per beat
        self.bpr = self.vlen // (64 * self.nlanes)
        self.nslot = 32 * self.bpr
        self.nrd_out = 16 if config == 0 else 4
        self.nwr_out = 8 if config == 0 else 2


class Instr:
    def __init__(self, kind, vd, sew, lmul, vl, addr, funct=FUNCT_UNIT, stride=0, vs2=0, idx=None):
        self.kind = kind  # "ld" or "st"
        self.vd = vd
        self.sew = sew
        self.lmul = lmul
        self.vl = vl
        self.addr = addr
        self.funct = funct
        self.stride = stride  # bytes, signed (strided accesses)
        self.vs2 = vs2  # index group (indexed accesses)
        self.idx = idx  # index values VS2[i] (indexed accesses)
        self.tag = None
        self.seq = None
        self.cpl = None  # (trap, mcheck, cause, elem)

    @property
    def nbytes(self):
        return self.vl * self.sew // 8

    def __repr__(self):
        return (f"{self.kind} v{self.vd} e{self.sew} m{self.lmul} vl={self.vl} "
                f"addr={self.addr:#x} funct={self.funct} stride={self.stride} tag={self.tag}")

    def elem_addrs(self):
        esz = self.sew // 8
        if self.funct == FUNCT_STRIDED:
            return [(self.addr + i * self.stride) & 0xFFFFFFFF for i in range(self.vl)]
        if self.funct == FUNCT_INDEXED:
            return [(self.addr + self.idx[i]) & 0xFFFFFFFF for i in range(self.vl)]
        return [(self.addr + i * esz) & 0xFFFFFFFF for i in range(self.vl)]


class Model:
    """Byte-level reference model of memory and the register file. Addresses
    wrap at 32 bits; the memory image repeats across the address space, as the
    test subordinate's does."""

    def __init__(self, geo, mem_bytes, vrf_bytes):
        self.geo = geo
        self.mem = bytearray(mem_bytes)
        self.vrf = bytearray(vrf_bytes)  # slot-major, bb bytes per slot

    def group_off(self, vd):
        return vd * self.geo.bpr * self.geo.bb

    def index_values(self, vs2, sew, vl):
        """VS2[i], unsigned of width SEW, from the register file."""
        g = self.group_off(vs2)
        esz = sew // 8
        return [int.from_bytes(self.vrf[g + i * esz:g + (i + 1) * esz], "little")
                for i in range(vl)]

    def elements(self, ins):
        """Yields (register-file slice, memory slice) of every element of ins,
        in element order, each when the previous one has been moved; an
        indexed access takes its index values from the register file before
        the first."""
        if hasattr(ins, "seg_elements"):  # segmented and fault-only-first (seg_util.py)
            yield from ins.seg_elements(self)
            return
        g = self.group_off(ins.vd)
        esz = ins.sew // 8
        if ins.funct == FUNCT_INDEXED:
            ins.idx = self.index_values(ins.vs2, ins.sew, ins.vl)
        for i, a in enumerate(ins.elem_addrs()):
            m = a % len(self.mem)
            yield slice(g + i * esz, g + (i + 1) * esz), slice(m, m + esz)

    def load(self, ins):
        for r, m in self.elements(ins):
            self.vrf[r] = self.mem[m]

    def store(self, ins):
        for r, m in self.elements(ins):
            self.mem[m] = self.vrf[r]


class Region:
    """One MPU region as the register block applies it."""

    def __init__(self, base, limit, en=True, rd=True, wr=True):
        self.base = base
        self.limit = limit
        self.en = en
        self.rd = rd
        self.wr = wr

    def attr(self):
        return int(self.en) | (int(self.rd) << 1) | (int(self.wr) << 2)


def access_fault(ins, regions, bb, rd_err=None):
    """Precise fault of an access per the programming model: elements in index
    order; for each, a misaligned strided element, then an element with a byte
    that no enabled region granting the access holds (every byte permitted when
    no region is enabled), then (loads) a read error on a bus beat holding one
    of its bytes. Returns (cause, element) of the first, or None."""
    on = [r for r in regions if r.en]
    esz = ins.sew // 8
    store = ins.kind == "st"
    for i, a in enumerate(ins.elem_addrs()):
        if ins.funct in (FUNCT_STRIDED, FUNCT_INDEXED) and a % esz:
            return CAUSE_MISALIGNED, i
        for k in range(esz):
            b = (a + k) & 0xFFFFFFFF
            if on and not any(r.base <= b <= r.limit and (r.wr if store else r.rd) for r in on):
                return (CAUSE_STORE_PERM if store else CAUSE_LOAD_PERM), i
        if not store and rd_err:
            for k in range(esz):
                resp = rd_err.get(((a + k) // bb) * bb, 0)
                if resp:
                    return (CAUSE_LOAD_DECERR if resp == 3 else CAUSE_LOAD_SLVERR), i
    return None


class LsuEnv:
    """Drives uops, commits in program order, monitors completions."""

    def __init__(self, dut, geo, log):
        self.dut = dut
        self.geo = geo
        self.log = log
        self.prog = []  # program order
        self.next_commit = 0
        self.issued = 0
        self.max_inflight = 16
        self.berrs = []
        self.tmo_reports = 0
        self.rbeats = 0
        self.st_evts = []
        self.ld_wrs = []
        self.cycle = 0
        self.flush_cycles = []
        self.ar_times = []
        self.aw_times = []
        self.flush_time = None
        self.offering = None
        self.period_ps = 2500
        self.errors = []
        self.ar_log = []
        self.aw_log = []
        self.flush_req = False
        self.flushed_from = None
        self.commit_enable = True

    # ---------------------------------------------------------------- setup
    def init_signals(self):
        d = self.dut
        for s in ("ld_valid", "st_valid", "commit_valid", "flush", "dbg_we"):
            getattr(d, s).value = 0
        for p in ("ld", "st"):
            for f in ("tag", "vd", "sew", "vl", "addr", "beats", "par", "funct", "stride"):
                getattr(d, f"{p}_{f}").value = 0
        for p in ("ld", "st"):
            getattr(d, f"{p}_vs2").value = 0
            getattr(d, f"{p}_par_vs2").value = 0
            getattr(d, f"{p}_nf").value = 0
            getattr(d, f"{p}_lmul").value = 0
        d.ld_fof.value = 0
        d.aw_wait_w.value = 0
        d.st_htag.value = 0
        d.st_seq.value = 0
        d.commit_tag.value = 0
        d.berr_ready.value = 1
        d.axi_timeout.value = 0
        d.rd_gnt_en.value = 1
        d.wr_gnt_en.value = 1
        d.dbg_slot.value = 0
        d.dbg_wdata.value = 0
        d.sb_hold.value = 0
        d.ue_en.value = 0
        d.ue_slot.value = 0
        d.sb_hold_slot.value = 0
        d.sb_hold_gen.value = 0
        d.sb_hold_passed.value = 0
        d.ue_lanes.value = 1
        d.mpu_we.value = 0
        d.mpu_idx.value = 0
        d.mpu_base.value = 0
        d.mpu_limit.value = 0
        d.mpu_attr.value = 0
        d.fwd_valid.value = 0
        d.fwd_bus.value = 0
        d.fwd_slot.value = 0
        d.fwd_gen.value = 0
        d.fwd_data.value = 0

    async def vrf_write(self, slot, data):
        d = self.dut
        d.dbg_we.value = 1
        d.dbg_slot.value = slot
        d.dbg_wdata.value = int.from_bytes(data, "little")
        await RisingEdge(d.clk)
        d.dbg_we.value = 0

    async def mpu_write(self, idx, region):
        d = self.dut
        d.mpu_we.value = 1
        d.mpu_idx.value = idx
        d.mpu_base.value = region.base
        d.mpu_limit.value = region.limit
        d.mpu_attr.value = region.attr()
        await RisingEdge(d.clk)
        d.mpu_we.value = 0

    async def vrf_read_all(self):
        d = self.dut
        out = bytearray()
        for s in range(self.geo.nslot):
            d.dbg_slot.value = s
            await RisingEdge(d.clk)
            await ReadOnly()
            out += int(d.dbg_rdata.value).to_bytes(self.geo.bb, "little")
            await RisingEdge(d.clk)
        return out

    # ---------------------------------------------------------------- drivers
    async def issue(self, ins):
        d = self.dut
        clk = d.clk
        while self.issued - self.next_commit >= self.max_inflight:
            await RisingEdge(clk)
        ins.tag = self.issued % 32
        ins.seq = self.issued % 65536
        self.issued += 1
        self.prog.append(ins)
        p = ins.kind
        # a segmented access gives its register span (``span``, the front
        # end's count) in place of the group's beats
        beats = getattr(ins, "span", None) or -(-ins.nbytes // self.geo.bb)
        getattr(d, f"{p}_nf").value = getattr(ins, "nf", 0)
        getattr(d, f"{p}_lmul").value = {1: 0, 2: 1, 4: 2, 8: 3}[ins.lmul]
        if p == "ld":
            d.ld_fof.value = getattr(ins, "fof", 0)
        getattr(d, f"{p}_tag").value = ins.tag
        getattr(d, f"{p}_vd").value = ins.vd
        getattr(d, f"{p}_sew").value = SEW_CODE[ins.sew]
        getattr(d, f"{p}_vl").value = ins.vl
        getattr(d, f"{p}_addr").value = ins.addr
        getattr(d, f"{p}_beats").value = beats
        getattr(d, f"{p}_par").value = getattr(ins, "par", 0)
        getattr(d, f"{p}_funct").value = ins.funct
        getattr(d, f"{p}_stride").value = ins.stride & 0xFFFFFFFF
        getattr(d, f"{p}_vs2").value = ins.vs2
        getattr(d, f"{p}_par_vs2").value = getattr(ins, "par_vs2", 0)
        if p == "st":
            d.st_htag.value = 0x1000 + ins.seq
            d.st_seq.value = ins.seq
        getattr(d, f"{p}_valid").value = 1
        self.offering = ins
        while True:
            await ReadOnly()
            ok = int(getattr(d, f"{p}_ready").value)
            await RisingEdge(clk)
            if ok:
                break
        getattr(d, f"{p}_valid").value = 0
        self.offering = None
        ins.acc_cycle = self.cycle
        # a transfer at or before the edge that samples a flush is killed by it
        t = get_sim_time("ps")
        if (self.flush_time is not None and t <= self.flush_time + self.period_ps and
                self.next_commit < len(self.prog) and self.prog[self.next_commit] is ins):
            ins.flushed = True
            self.next_commit += 1

    async def committer(self):
        """Commits completed instructions in program order, one per cycle."""
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            d.commit_valid.value = 0
            d.flush.value = 0
            if self.flush_req:
                d.flush.value = 1
                self.flush_req = False
                self.flushed_from = self.next_commit
                self.flush_cycles.append(self.cycle)
                self.flush_time = get_sim_time("ps")
                # the instruction on offer is killed only if it transfers by
                # the edge that samples the flush (checked by issue)
                self.next_commit = len(self.prog) - (1 if self.offering is not None else 0)
                continue
            if not self.commit_enable:
                continue
            if self.next_commit < len(self.prog):
                ins = self.prog[self.next_commit]
                if ins.cpl is not None:
                    if ins.cpl[0] or ins.cpl[1]:
                        continue  # a faulted instruction waits for the test to flush
                    d.commit_valid.value = 1
                    d.commit_tag.value = ins.tag
                    ins.committed = True
                    self.next_commit += 1

    def _find(self, kind, tag):
        for ins in reversed(self.prog[self.next_commit:]):
            if ins.kind == kind and ins.tag == tag and ins.cpl is None:
                return ins
        return None

    async def monitor(self):
        d = self.dut
        outstanding_r = 0
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            for p in ("ld", "st"):
                if int(getattr(d, f"{p}_cpl_valid").value):
                    tag = int(getattr(d, f"{p}_cpl_tag").value)
                    ins = self._find(p, tag)
                    if ins is None and int(d.flush.value):
                        continue  # completion of flushed work in the flush cycle
                    if ins is None:
                        cand = [(i, x.acc_cycle if hasattr(x, 'acc_cycle') else None, x.cpl)
                                for i, x in enumerate(self.prog) if x.tag == tag and x.kind == p]
                        self.errors.append(f"{p} completion for unknown tag {tag} at cycle "
                                           f"{self.cycle}, flushes {self.flush_cycles[-3:]} "
                                           f"nc={self.next_commit} cand={cand[-2:]}")
                        continue
                    elem = int(getattr(d, f"{p}_cpl_elem").value)
                    if p == "ld":
                        ins.result = int(d.ld_cpl_result.value)
                    ins.cpl = (int(getattr(d, f"{p}_cpl_trap").value),
                               int(getattr(d, f"{p}_cpl_mcheck").value),
                               int(getattr(d, f"{p}_cpl_cause").value), elem)
            if int(d.berr_valid.value) and int(d.berr_ready.value):
                self.berrs.append((int(d.berr_htag.value), int(d.berr_seq.value),
                                   int(d.berr_cause.value)))
            if int(d.tmo_valid.value):
                self.tmo_reports += 1
            self.cycle += 1
            if int(d.m_axi_rvalid.value):
                self.rbeats += 1
            if int(d.st_evt_valid.value):
                self.st_evts.append(self.cycle)
            if int(d.ld_wr_fire.value):
                self.ld_wrs.append((self.cycle, int(d.ld_wr_slot.value), int(d.ld_wr_par.value)))
            self._check_axi()

    def _check_axi(self):
        d = self.dut
        bb = self.geo.bb
        if int(d.m_axi_arvalid.value) and int(d.m_axi_arready.value):
            a = int(d.m_axi_araddr.value)
            n = int(d.m_axi_arlen.value) + 1
            size = int(d.m_axi_arsize.value)
            self.ar_log.append((a, n, int(d.m_axi_arid.value)))
            self.ar_times.append((self.cycle, a))
            if (1 << size) < bb:
                # narrow read of one indexed element
                if a % (1 << size) or n != 1:
                    self.errors.append(f"AR narrow burst {a:#x} size {size} len {n}")
            else:
                self._check_burst("AR", a, n)
        if int(d.m_axi_awvalid.value) and int(d.awready_to_lsu.value):
            a = int(d.m_axi_awaddr.value)
            n = int(d.m_axi_awlen.value) + 1
            size = int(d.m_axi_awsize.value)
            self.aw_log.append((a, n))
            self.aw_times.append((self.cycle, a))
            if (1 << size) < bb:
                # narrow write of one indexed element
                if a % (1 << size) or n != 1:
                    self.errors.append(f"AW narrow burst {a:#x} size {size} len {n}")
            else:
                self._check_burst("AW", a, n)

    def _check_burst(self, ch, a, n):
        bb = self.geo.bb
        if a % bb:
            self.errors.append(f"{ch} address {a:#x} not aligned to the bus width")
        if n > 8:
            self.errors.append(f"{ch} burst of {n} beats")
        if (a % 4096) + n * bb > 4096:
            self.errors.append(f"{ch} burst {a:#x}+{n} crosses 4 KB")

    async def wait_all(self, timeout=20000):
        d = self.dut
        settle = 0
        for _ in range(timeout):
            await RisingEdge(d.clk)
            # the last commit pulse takes a cycle to reach the store table
            settle = settle + 1 if self.next_commit >= len(self.prog) else 0
            if settle > 2:
                await ReadOnly()
                idle = int(d.lsu_wr_idle.value)
                await RisingEdge(d.clk)
                if idle:
                    return True
        return False


def random_access(rng, geo, kind, mem_size, vd_base, max_lmul=8):
    sew = rng.choice([16, 32, 64])
    lmul = rng.choice([l for l in (1, 2, 4, 8) if l <= max_lmul])
    vlmax = lmul * geo.vlen // sew
    r = rng.random()
    if r < 0.15:
        vl = vlmax
    elif r < 0.3:
        # a short access, never past VLMAX (VLMAX is 2 for SEW 64, LMUL 1 in
        # the safety-monitor configuration)
        vl = rng.randint(1, min(3, vlmax))
    else:
        vl = rng.randint(1, vlmax)
    vd = vd_base + lmul * rng.randrange(16 // lmul)
    nbytes = vl * sew // 8
    if rng.random() < 0.2:
        # near a 4 KB boundary
        page = rng.randrange(1, mem_size // 4096)
        addr = page * 4096 - rng.randint(1, nbytes + geo.bb)
    else:
        addr = rng.randrange(0, mem_size - nbytes - 1)
    addr = max(0, min(addr, mem_size - nbytes - 1))
    return Instr(kind, vd, sew, lmul, vl, addr)


def random_strided(rng, geo, kind, mem_size, vd_base, max_lmul=8):
    """A strided access with element-aligned addresses inside [0, mem_size)."""
    sew = rng.choice([16, 32, 64])
    esz = sew // 8
    lmul = rng.choice([l for l in (1, 2, 4, 8) if l <= max_lmul])
    vlmax = lmul * geo.vlen // sew
    vl = rng.randint(1, min(vlmax, 40))
    stride = esz * rng.choice([0, 1, -1, 2, 3, -5, 7, rng.randint(-64, 64)])
    span = (vl - 1) * abs(stride) + esz
    if span > mem_size // 2:
        # a long stride: fewer elements, so that the access fits in the area
        # (the random stream of the other draws is unchanged)
        vl = (mem_size // 2 - esz) // abs(stride) + 1
        span = (vl - 1) * abs(stride) + esz
    lo = rng.randrange(0, (mem_size - span) // esz) * esz
    base = lo if stride >= 0 else lo + (vl - 1) * abs(stride)
    vd = vd_base + lmul * rng.randrange(16 // lmul)
    return Instr(kind, vd, sew, lmul, vl, base, funct=FUNCT_STRIDED, stride=stride)


def random_gather(rng, geo, mem_size, vd_base, vs2_base, max_lmul=8, max_vl=64, sew=None):
    """An indexed load with random element-aligned indexes in [0, mem_size):
    duplicates, descending runs and 4 KB-spanning neighbours. Returns the
    instruction and its index values (to be written into VS2 first)."""
    sew = sew or rng.choice([16, 32, 64])
    esz = sew // 8
    lmul = rng.choice([l for l in (1, 2, 4, 8) if l <= max_lmul])
    vlmax = lmul * geo.vlen // sew
    vl = rng.randint(1, min(vlmax, max_vl))
    lim = min(mem_size, 1 << sew) // esz
    idx = []
    for i in range(vl):
        r = rng.random()
        if idx and r < 0.15:
            idx.append(rng.choice(idx))  # duplicate
        elif idx and r < 0.35:
            idx.append(max(0, idx[-1] - esz * rng.randint(1, 4)))  # descending
        elif r < 0.5:
            page = rng.randrange(1, max(2, mem_size // 4096))
            idx.append(min(lim - 1, page * 4096 // esz + rng.randint(-2, 1)) * esz)
        else:
            idx.append(rng.randrange(0, lim) * esz)
    idx = [min(x, mem_size - esz) // esz * esz for x in idx]
    vd = vd_base + lmul * rng.randrange(8 // lmul) if lmul <= 8 else vd_base
    vs2 = vs2_base + lmul * rng.randrange(8 // lmul)
    ins = Instr("ld", vd, sew, lmul, vl, 0, funct=FUNCT_INDEXED, vs2=vs2, idx=idx)
    return ins
