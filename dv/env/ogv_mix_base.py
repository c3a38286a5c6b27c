"""Random command mix (the body of the top-level random-mix tests): SETVL
(random SEW, LMUL, AVL), SETRM, SETTRAP (trap enables drawn from
TRAP_ENABLES), FMA-class operations of the current SEW (random function,
form, rounding mode, operands from memory with special values), unit-stride
loads and stores at random unaligned addresses, FENCE, GETFLAGS, CLRFLAGS,
CLRTRAP, suppressed responses; random back-pressure everywhere. OGV_ITER sets
the number of commands (run.py --long raises it). A test class sets
TRAP_ENABLES and may override after_frame() to add frames behind a command."""

import os

from model import consts as C
from model import encode as E

from .ogv_base_test import OgvBaseTest
from .ogv_stim import pack, rand_fp

FMT_OF = {16: (C.FP16, C.BF16), 32: (C.FP32,), 64: (C.FP64,)}


class OgvMixBase(OgvBaseTest):
    TRAP_ENABLES = (0, 0, 0, C.OF, C.NV, C.DZ)  # one is drawn per SETTRAP

    def after_frame(self, n, frame):
        """Frames to send right behind command n (override); none by default."""
        return []

    def mix_frames(self):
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
                f = E.setvl(rng.choice((vlmax, rng.randint(0, vlmax + 3))), sew, lmul,
                            htag=n, supp=supp)
            elif r < 0.12:
                f = E.setrm(rng.randrange(5), htag=n, supp=supp)
            elif r < 0.14:
                f = E.settrap(rng.choice(self.TRAP_ENABLES), htag=n)
            elif r < 0.50:
                fmt = rng.choice(FMT_OF[sew])
                regs = list(range(0, 32, lmul))
                scalar = rand_fp(fmt, rng) if rng.random() < 0.3 else None
                f = E.fma(rng.randrange(12), rng.choice(regs), rng.choice(regs),
                          rng.choice(regs), fmt=fmt, rm=rng.choice((0, 1, 2, 3, 4, 7)),
                          scalar=scalar, htag=n, supp=supp)
            elif r < 0.70:
                reg = rng.randrange(0, 32, lmul)
                f = E.load(reg, rng.randrange(0x2000, 0x9000), sew=sew, htag=n, supp=supp)
            elif r < 0.85:
                reg = rng.randrange(0, 32, lmul)
                f = E.store(reg, rng.randrange(0x10000, 0x30000), sew=sew, htag=n,
                            supp=supp)
            elif r < 0.87:
                f = E.fence(htag=n)
            elif r < 0.89:
                f = E.getflags(htag=n)
            elif r < 0.90:
                f = E.clrflags(htag=n, supp=supp)
            else:
                f = E.clrtrap(htag=n)
            frames.append(f)
            frames += self.after_frame(n, f)
        return frames

    async def body(self):
        await self.send(self.mix_frames())
