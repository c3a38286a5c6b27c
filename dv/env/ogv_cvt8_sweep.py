"""FP8 conversion sweep: builds the command frames of MISC CVT with F8CVT
(programming model, FP8 conversions): widening FP8 (E4M3, E5M2) to FP32,
FP16 and BF16 at SEW 8, narrowing FP32, FP16 and BF16 to FP8 at the source's
SEW, each rounding mode (static and dynamic) and both SAT values, over chosen
VL and LMUL. Each source chunk is loaded once; the destination group gets
fresh random contents before each convert (so that the tail above VL is
visible) and is stored after it at its own element width, SEW 8 through the
SEW-8 loads and stores. Responses (flags, traps) and memory are checked by
the scoreboard against the reference model.

Memory areas are used from the sweep's start upwards; flush() sends the
frames with a FENCE, waits for them, compares the memory image with the
model's and starts the areas again, so that a long sweep fits the
testbench memory."""

from model import consts as C
from model import encode as E
from model.misc_class import f8_bits

from . import ogv_cvt8_values as CV8
from .ogv_misc_sweep import SCRATCH, OgvMiscSweep
from .ogv_stim import pack

WIDTH = {0: 8, C.T_FP32: 32, C.T_FP16: 16, C.T_BF16: 16}
F8_OTHER = (C.T_FP32, C.T_FP16, C.T_BF16)
# (stype, dtype) of every FP8 conversion direction; the FP8 side's type field is 0
WIDEN = [(0, t) for t in F8_OTHER]
NARROW = [(t, 0) for t in F8_OTHER]


def cvt8_frame(vd, vs2, stype, dtype, fmt8, sat=0, rm=C.RNE, htag=0, fmt=0):
    f = E.misc(C.CVT, vd, 0, vs2, fmt=fmt, rm=rm, stype=stype, dtype=dtype, htag=htag)
    f[0] |= f8_bits(fmt8, sat=sat)
    return f


def widths(stype, dtype):
    return WIDTH[stype], WIDTH[dtype]


def max_lmul8(stype, dtype):
    """Largest LMUL whose destination group has at most 8 registers."""
    sw, dw = widths(stype, dtype)
    return max(m for m in (1, 2, 4, 8) if max(1, m * dw // sw) <= 8)


def dst_regs(stype, dtype, lmul):
    sw, dw = widths(stype, dtype)
    return max(1, lmul * dw // sw)


class OgvCvt8Sweep(OgvMiscSweep):
    """Frames of FP8 conversion sweeps; SETVL of any SEW (8 included)."""

    def __init__(self, test, salt, area=0x8000):
        super().__init__(test, salt, area)
        self.start = area

    def setvl(self, avl, sew, lmul):
        if self.vtype != (avl, sew, lmul):
            self.frames.append(E.setvl_any(avl, sew, lmul))
            self.vtype = (avl, sew, lmul)

    def load_values(self, reg, vals, width, lmul):
        addr = self.alloc(max(1, len(vals)) * width // 8)
        self.t.set_memory(addr, pack(vals, width))
        self.setvl(len(vals), width, lmul)
        self.frames.append(E.seg_load(reg, addr, sew=width))
        return addr

    def load_scratch(self, reg, width, regs):
        nbytes = regs * self.g.vreg_bytes
        addr = self.rng.randrange(SCRATCH[0], SCRATCH[1] - nbytes, max(1, width // 8))
        self.setvl(regs * self.g.vlen // width, width, regs)
        self.frames.append(E.seg_load(reg, addr, sew=width))

    def store_group_width(self, reg, width, regs):
        vlmax = regs * self.g.vlen // width
        addr = self.alloc(vlmax * width // 8)
        self.setvl(vlmax, width, regs)
        self.frames.append(E.seg_store(reg, addr, sew=width))
        return addr

    def random_source(self, stype, fmt8):
        if stype == 0:
            return self.rng.getrandbits(8)
        return CV8.random_narrow_source(stype, self.rng)

    def cvt8(self, stype, dtype, fmt8, sats, vals, rms, lmul=None, vl=None, vs2=16, vd=0):
        """FP8 conversion of the source elements vals (in chunks of VLMAX) in
        each mode of rms and each SAT of sats (widening: SAT 0 only); vl=None
        converts whole chunks, an int the first vl elements of each chunk, a
        callable vl(vlmax) a VL per convert."""
        sw, dw = widths(stype, dtype)
        lmul = lmul or max_lmul8(stype, dtype)
        dregs = dst_regs(stype, dtype, lmul)
        vlmax = lmul * self.g.vlen // sw
        for k in range(0, len(vals), vlmax):
            chunk = vals[k:k + vlmax]
            chunk += [self.random_source(stype, fmt8) for _ in range(vlmax - len(chunk))]
            self.load_values(vs2, chunk, sw, lmul)
            for rm in rms:
                for sat in sats:
                    self.load_scratch(vd, dw, dregs)
                    n = vlmax if vl is None else (vl(vlmax) if callable(vl) else min(vl, vlmax))
                    self.setvl(n, sw, lmul)
                    self.frames.append(cvt8_frame(vd, vs2, stype, dtype, fmt8, sat,
                                                  self.rm_field(rm)))
                    self.store_group_width(vd, dw, dregs)
        return self.frames

    async def flush(self):
        """Send the frames so far and a FENCE, wait for their responses,
        compare memory with the model and start the memory areas again. A
        store's OK response comes at its commit, before its write data reach
        memory; the FENCE completes only when every committed store has its
        write response, so the comparison sees every store."""
        await self.t.send(self.frames + [E.fence()])
        await self.t.drain()
        self.t.sb.compare_memory(self.t.env.mem.mem)
        self.frames = []
        self.area = self.start
