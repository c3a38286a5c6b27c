"""Random command mix on a fixed seed: SETVL (random SEW, LMUL, AVL), SETRM,
SETTRAP (occasionally enabling a trap), FMA-class operations of the current SEW
(random function, form, rounding mode, operands from memory with special
values), unit-stride loads and stores at random unaligned addresses, FENCE,
GETFLAGS, CLRFLAGS, CLRTRAP, suppressed responses; random back-pressure
everywhere. OGV_ITER sets the number of commands (run.py --long raises it)."""

import os

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_stim import pack, rand_fp
from model import consts as C
from model import encode as E

FMT_OF = {16: (C.FP16, C.BF16), 32: (C.FP32,), 64: (C.FP64,)}


@pyuvm.test()
class TestRandomMix(OgvBaseTest):
    async def body(self):
        rng = self.cfg.rng("mix")
        g = self.g
        n_cmd = int(os.environ.get("OGV_ITER", "400"))
        # operand pool with special values and subnormals
        for sew in (16, 32, 64):
            fmts = FMT_OF[sew]
            vals = [rand_fp(rng.choice(fmts), rng) for _ in range(0x2000 * 8 // sew)]
            self.set_memory(0x2000 * (sew // 16), pack(vals, sew))
        sew, lmul = 32, 1
        frames = [E.setvl(8, 32, 1)]
        for n in range(n_cmd):
            r = rng.random()
            supp = int(rng.random() < 0.1)
            if r < 0.08:
                sew, lmul = rng.choice((16, 32, 64)), rng.choice((1, 2, 4, 8))
                vlmax = lmul * g.vlen // sew
                frames.append(E.setvl(rng.choice((vlmax, rng.randint(0, vlmax + 3))),
                                      sew, lmul, htag=n, supp=supp))
            elif r < 0.12:
                frames.append(E.setrm(rng.randrange(5), htag=n, supp=supp))
            elif r < 0.14:
                frames.append(E.settrap(rng.choice((0, 0, 0, C.OF, C.NV, C.DZ)), htag=n))
            elif r < 0.50:
                fmt = rng.choice(FMT_OF[sew])
                regs = list(range(0, 32, lmul))
                scalar = rand_fp(fmt, rng) if rng.random() < 0.3 else None
                frames.append(E.fma(rng.randrange(12), rng.choice(regs), rng.choice(regs),
                                    rng.choice(regs), fmt=fmt,
                                    rm=rng.choice((0, 1, 2, 3, 4, 7)), scalar=scalar,
                                    htag=n, supp=supp))
            elif r < 0.70:
                reg = rng.randrange(0, 32, lmul)
                frames.append(E.load(reg, rng.randrange(0x2000, 0x9000), sew=sew, htag=n,
                                     supp=supp))
            elif r < 0.85:
                reg = rng.randrange(0, 32, lmul)
                frames.append(E.store(reg, rng.randrange(0x10000, 0x30000), sew=sew,
                                      htag=n, supp=supp))
            elif r < 0.87:
                frames.append(E.fence(htag=n))
            elif r < 0.89:
                frames.append(E.getflags(htag=n))
            elif r < 0.90:
                frames.append(E.clrflags(htag=n, supp=supp))
            else:
                frames.append(E.clrtrap(htag=n))
        await self.send(frames)
