"""Strided loads and stores: SEW 16/32/64, LMUL 1..8, full, partial and unit VL;
strides positive, negative, zero (a store of stride zero leaves the last
element), element-sized (dense), large (one element per 4 KB page and more)
and a negative stride that wraps the 32-bit address space; strided and
unit-stride accesses mixed on overlapping ranges (memory ordering); under
random AXI back-pressure and read latency. Destinations are preloaded so that
tail-undisturbed elements are visible. Misaligned element addresses (base,
or stride not a multiple of SEW/8) trap with cause MISALIGNED and the lowest
misaligned element; the store writes nothing and younger commands (a store)
are FLUSHED until CLRTRAP and never reach memory. Expected responses, memory
and VRF come from the model."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from model import consts as C
from model import encode as E

LO, HI = 0x1000, 0x3E000  # test data lies here (the VRF dump area is above)


@pyuvm.test()
class TestLdstStrided(OgvBaseTest):
    def configure(self, cfg):
        cfg.rd_latency = 6
        cfg.rd_jitter = 20
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED})

    def pick_stride(self, rng, nb):
        kind = rng.choice(("dense", "neg", "zero", "small", "page", "large", "negpage"))
        return {"dense": nb, "neg": -nb * rng.randint(1, 4), "zero": 0,
                "small": nb * rng.randint(2, 9), "page": 0x1000 + nb * rng.randint(0, 3),
                "large": nb * rng.randint(600, 1500),
                "negpage": -(0x1000 + nb * rng.randint(1, 5))}[kind]

    def place(self, rng, vl, stride, nb):
        """A base so that every element of the access lies in [LO, HI), or None."""
        span = (vl - 1) * abs(stride) + nb if vl else nb
        if span > HI - LO:
            return None
        lo = LO + ((vl - 1) * -stride if stride < 0 and vl else 0)
        hi = HI - span + (lo - LO)
        base = rng.randrange(lo, hi + 1)
        return base - base % nb

    async def body(self):
        rng = self.cfg.rng("strided")
        g = self.g
        frames = []
        n_acc = 0
        while n_acc < 40:
            sew = rng.choice((16, 32, 64))
            nb = sew // 8
            lmul = rng.choice((1, 2, 4, 8))
            vlmax = lmul * g.vlen // sew
            vl = rng.choice((vlmax, vlmax, rng.randint(1, vlmax), 1))
            ld_stride = self.pick_stride(rng, nb)
            st_stride = self.pick_stride(rng, nb)
            src = self.place(rng, vl, ld_stride, nb)
            dst = self.place(rng, vl, st_stride, nb)
            if src is None or dst is None:
                continue
            n_acc += 1
            reg = rng.randrange(0, 32, lmul)
            frames.append(E.setvl(vlmax, sew, lmul))
            frames.append(E.load(reg, rng.randrange(0x20000, 0x28000), sew=sew))  # old value
            frames.append(E.setvl(vl, sew, lmul))
            frames.append(E.load(reg, src, sew=sew, funct=C.LS_STRIDED, stride=ld_stride))
            frames.append(E.store(reg, dst, sew=sew, funct=C.LS_STRIDED, stride=st_stride))
            if n_acc % 5 == 0:  # read back what was stored, unit stride, overlapping
                frames.append(E.load((reg + lmul) % 32 // lmul * lmul, dst, sew=sew))
            if n_acc % 8 == 7:
                frames.append(E.fence())
        # a negative stride from a low base: element 1 and later wrap below address 0
        frames += [E.setvl(4, 32, 1),
                   E.load(3, 0x40, sew=32, funct=C.LS_STRIDED, stride=-0x100)]
        # misaligned element addresses: the lowest misaligned element traps
        for n, (sew, base_off, stride) in enumerate(((32, 2, 8), (64, 0, 4), (16, 0, 3),
                                                     (64, 0, 0x1004), (32, 0, -6),
                                                     (16, 1, 2), (64, 4, 8))):
            nb = sew // 8
            base = 0x9000 + 0x400 * n + base_off
            unit = E.load if n % 2 == 0 else E.store
            frames += [E.setvl(8, sew, 1),
                       unit(4, base, sew=sew, funct=C.LS_STRIDED, stride=stride,
                            htag=0x70 + n),
                       E.store(4, 0xA000 + 0x100 * n, sew=sew),  # younger: never written
                       E.clrtrap(),
                       E.store(4, 0xB000 + 0x100 * n, sew=sew, funct=C.LS_STRIDED,
                               stride=nb * 3)]
        await self.send(frames)
