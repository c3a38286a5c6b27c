"""Dense write hazards on the registered writers (misc and convert pipe,
load path, divide unit) against the FMA pipes: a random command stream over
three register groups only, so that nearly every command has a RAW, WAW or
WAR hazard on a beat another unit is still reading or writing. Misc short
operations and converts write group A while FMA MACCs and loads write and
read it (the misc write register waits behind FMA writes on its bank, is
forwarded to FMA steps and to the store-data reader, and its gather-stage
check meets a younger writer of the same beat); loads with VL not a multiple
of the beat (tail merge through the load write register) write groups that
misc, FMA and stores read; DIVs write and read the same groups. No trap is
enabled. Expected values: the reference model (every response, and the
register file and memory at the end)."""

import os

import pyuvm

from env.ogv_mix_base import FMT_OF, OgvMixBase
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

SRC = 0x2000  # operand pool (random values of every format)
STORE_AREA = 0x10000


@pyuvm.test()
class TestWrRegHazards(OgvMixBase):
    TRAP_ENABLES = (0,)

    def configure(self, cfg):
        super().configure(cfg)
        cfg.units = cfg.units | {"DIV", "MISC"}

    def _mix_frames(self):
        rng = self.cfg.rng("wrhaz")
        g = self.g
        n_cmd = int(os.environ.get("OGV_ITER", "400"))
        for sew in (16, 32, 64):
            fmts = FMT_OF[sew]
            vals = [rand_fp(rng.choice(fmts), rng, p_special=0.05)
                    for _ in range(0x2000 * 8 // sew)]
            self.set_memory(SRC * (sew // 16), pack(vals, sew))
        frames = [E.settrap(0), E.setvl(8, 32, 1)]
        sew, lmul = 32, 1
        n = 0
        while n < n_cmd:
            if n % 24 == 0:
                sew, lmul = rng.choice((32, 32, 16, 64)), rng.choice((1, 1, 2))
                vlmax = lmul * g.vlen // sew
                # mostly a partial tail (the load and misc tail merges)
                avl = vlmax if rng.random() < 0.3 else rng.randint(1, vlmax)
                frames.append(E.setvl(avl, sew, lmul, htag=n))
                n += 1
            regs = [8, 16, 24]
            fmt = rng.choice(FMT_OF[sew])
            r = rng.random()
            if r < 0.30:
                # misc: short operation, or a same-width convert
                if rng.random() < 0.75:
                    funct = rng.choice((C.MIN, C.MAX, C.SGNJ, C.SGNJX, C.MVVV, C.FLT))
                    f = E.misc(funct, rng.choice(regs), rng.choice(regs), rng.choice(regs),
                               fmt=fmt, htag=n)
                else:
                    pair = {16: (C.T_FP16, C.T_BF16), 32: (C.T_FP32, C.T_I32),
                            64: (C.T_FP64, C.T_I64)}[sew]
                    stype, dtype = pair if rng.random() < 0.5 else pair[::-1]
                    f = E.misc(C.CVT, rng.choice(regs), 0, rng.choice(regs), stype=stype,
                               dtype=dtype, rm=rng.choice((0, 1, 2, 3, 4)), htag=n)
            elif r < 0.62:
                funct = rng.choice((C.MACC, C.ADD, C.MUL, C.NMSAC))
                scalar = rand_fp(fmt, rng) if rng.random() < 0.3 else None
                f = E.fma(funct, rng.choice(regs), rng.choice(regs), rng.choice(regs),
                          fmt=fmt, scalar=scalar, htag=n)
            elif r < 0.80:
                f = E.load(rng.choice(regs), rng.randrange(SRC, SRC + 0x6000), sew=sew, htag=n)
            elif r < 0.92:
                f = E.store(rng.choice(regs), rng.randrange(STORE_AREA, STORE_AREA + 0x8000),
                            sew=sew, htag=n)
            else:
                f = self.div_frame(rng, fmt, regs, n, 0)
            frames.append(f)
            n += 1
        return frames
