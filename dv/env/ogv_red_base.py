"""Base of the top-level reduction tests: runs lists of reduction cases in
batches and checks each result where it lands.

Register plan: the source groups alternate between v0 and v8 (LMUL up to 8),
the seeds of a batch are element 0 of v16 .. v23 and the destinations are
v24 .. v31, one case per destination. A batch of up to eight cases:

- loads the seeds (each register's low 64 bits: the seed, in its format's
  width, above it random bits) and random old values of v24 .. v31 (SEW 64,
  LMUL 8);
- per case: loads the source group with VLMAX elements (the elements at
  and above VL are random and must not count), sets VL, SEW and LMUL, sets
  the dynamic rounding mode when the case uses it, and sends the
  reduction; a case may name its own source group (also one that holds
  its destination) and may take its seed from its destination;
- stores v24 .. v31 (SEW 64, LMUL 8) to a result window, sends a FENCE
  (the store's data are in memory when it completes), waits for every
  response and compares the window with the model's memory: element 0 of
  each destination (the result) and the rest of the register (undisturbed),
  one failure per case naming it.

The scoreboard compares every response (status, flags, cause, element) with
the model's; the end-of-test register dump compares the whole register file.
"""

from dataclasses import dataclass, field

from model import consts as C
from model import encode as E
from model import reduce as R

from .ogv_base_test import OgvBaseTest
from .ogv_stim import pack

SRC_REGS = (0, 8)
SEED_REG, DST_REG = 16, 24
SRC_AREA = 0x4000      # source groups of a batch (8 x 512 bytes in the main configuration)
SEED_AREA = 0x8000     # seeds of a batch (8 registers)
OLD_AREA = 0x9000      # old values of the destinations
RES_AREA = 0x20000     # result windows, one per batch, rotating
RES_WINDOWS = 64


@dataclass
class RedCase:
    funct: int
    fmt: int
    lmul: int
    vl: int
    elems: list            # VLMAX (or fewer: the rest random) source bit patterns
    seed: int              # seed bits (FP32 when widening)
    rm: int = C.RNE        # RM field (7: dynamic, with dyn_rm)
    widen: int = 0
    dyn_rm: int = C.RNE
    label: str = ""
    src: int = None        # source group (default: alternating v0 / v8)
    seed_in_dst: bool = False  # the seed is element 0 of the destination itself
    extra: list = field(default_factory=list)  # frames sent right after the reduction

    @property
    def sew(self):
        return C.FMT_WIDTH[self.fmt]

    @property
    def dw(self):
        return 32 if self.widen else self.sew

    def describe(self):
        name = R.NAMES[self.funct] + (".W" if self.widen else "")
        rm = f"DYN({C.RM_NAMES[self.dyn_rm]})" if self.rm == C.RM_DYN else C.RM_NAMES[self.rm]
        return (f"{name} {C.FMT_NAMES[self.fmt]} LMUL {self.lmul} VL {self.vl} {rm}"
                + (f" {self.label}" if self.label else ""))


class OgvRedBase(OgvBaseTest):
    QUIET = False

    def configure(self, cfg):
        if self.QUIET:
            cfg.quiet()

    def vlmax(self, sew, lmul):
        return lmul * self.g.vlen // sew

    def all_regs_setvl(self):
        return E.setvl(8 * self.g.vlen // 64, 64, 8)

    def batch_frames(self, cases, rng, window):
        """Frames of one batch (at most 8 cases) and the memory it needs (set
        here); returns (frames, result address)."""
        assert len(cases) <= 8
        vb = self.g.vreg_bytes
        seeds = bytearray(rng.randbytes(8 * vb))
        for k, c in enumerate(cases):
            seeds[k * vb:k * vb + c.dw // 8] = (c.seed & ((1 << c.dw) - 1)).to_bytes(
                c.dw // 8, "little")
        self.set_memory(SEED_AREA, seeds)
        self.set_memory(OLD_AREA, rng.randbytes(8 * vb))
        frames = [self.all_regs_setvl(), E.load(SEED_REG, SEED_AREA, sew=64),
                  E.load(DST_REG, OLD_AREA, sew=64)]
        for k, c in enumerate(cases):
            src = SRC_REGS[k % 2] if c.src is None else c.src
            vmax = self.vlmax(c.sew, c.lmul)
            elems = list(c.elems[:vmax])
            elems += [rng.getrandbits(c.sew) for _ in range(vmax - len(elems))]
            addr = SRC_AREA + k * 8 * vb
            self.set_memory(addr, pack(elems, c.sew))
            frames += [E.setvl(vmax, c.sew, c.lmul), E.load(src, addr, sew=c.sew)]
            if c.rm == C.RM_DYN:
                frames.append(E.setrm(c.dyn_rm))
            vs1 = DST_REG + k if c.seed_in_dst else SEED_REG + k
            frames += [E.setvl(c.vl, c.sew, c.lmul),
                       E.reduction(c.funct, DST_REG + k, vs1, src, fmt=c.fmt, rm=c.rm,
                                   widen=c.widen, htag=0x100 + k)]
            frames += list(c.extra)
        res = RES_AREA + (window % RES_WINDOWS) * 8 * vb
        # FENCE: the store's writes are in memory (write responses) before the check
        frames += [self.all_regs_setvl(), E.store(DST_REG, res, sew=64), E.fence()]
        return frames, res

    def check_results(self, cases, res):
        """Compare the result window with the model's memory, per case."""
        vb = self.g.vreg_bytes
        dut, model = self.env.mem.mem, self.sb.mem
        ok = True
        for k, c in enumerate(cases):
            lo = res + k * vb
            nb = c.dw // 8
            got = int.from_bytes(dut[lo:lo + nb], "little")
            exp = int.from_bytes(model.data[lo:lo + nb], "little")
            rest = [a for a in range(lo + nb, lo + vb)
                    if dut[a] != model.data[a] and a not in model.unspecified]
            if got != exp and not any(a in model.unspecified for a in range(lo, lo + nb)):
                ok = self.check(False, f"{c.describe()}: result 0x{got:0{2 * nb}x}, "
                                       f"expected 0x{exp:0{2 * nb}x}")
            if rest:
                offs = [a - lo for a in rest]
                w0 = lo + (offs[0] // 8) * 8
                got_w = int.from_bytes(dut[w0:w0 + 8], "little")
                exp_w = int.from_bytes(model.data[w0:w0 + 8], "little")
                ok = self.check(False, f"{c.describe()}: {len(rest)} bytes of the "
                                       f"destination beyond element 0 differ (register bytes "
                                       f"{offs[0]}..{offs[-1]}; the lane word at byte "
                                       f"{w0 - lo}: 0x{got_w:016x}, expected 0x{exp_w:016x})")
        return ok

    async def run_cases(self, cases, rng, name="cases"):
        """Run cases in batches of eight; returns the number of failing batches."""
        bad = 0
        for n in range(0, len(cases), 8):
            batch = cases[n:n + 8]
            frames, res = self.batch_frames(batch, rng, n // 8)
            await self.send(frames)
            await self.drain()
            if not self.check_results(batch, res):
                bad += 1
        self.logger.info(f"{name}: {len(cases)} reductions in {(len(cases) + 7) // 8} "
                         f"batches, {bad} batches with a wrong result")
        return bad
