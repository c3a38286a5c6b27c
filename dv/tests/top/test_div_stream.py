"""Streams of independent LMUL-8 DIV-class instructions, back to back in the
divide unit (divide and square root chapter, the overlapped schedule: beat
j + 1 prepared while beat j iterates, beat j written while beat j + 1
iterates), in every format (FP64, FP32, FP16, BF16). Per format the operand
groups mix beat classes (dv/env/ogv_div_stim.py): beats whose elements all
iterate, beats whose elements all take the early exit (zeros, infinities and
NaNs in the dividend / radicand group), and biased random beats, so that
early-exit beats sit between iterating ones and at the first and last beats
of the group. Each format runs a stream of DIV, SQRT, RDIV (vector-scalar),
DIV (vector-scalar) and SQRT with a different rounding mode each, their
destinations alternating between two groups, each stored by a chained store
behind it; the register groups are not shared between formats, so the
formats' streams follow each other with no dependence. Results and flags
are checked by the responses, the stored groups and the end-of-test
register dump against the reference model; response back-pressure 20%."""

import pyuvm

from env.ogv_base_test import OgvBaseTest
from env.ogv_div_stim import ELEM_W, group_bytes, group_operands, normal_value
from model import consts as C
from model import encode as E

FMTS = (C.FP64, C.FP32, C.FP16, C.BF16)
# beat classes of the 16 beats of an LMUL-8 group (two beats per register in
# both configurations): early exits first, last, alone and in runs
CLASSES = ["special", "iter", "iter", "special", "iter", "mixed", "special", "special",
           "iter", "iter", "mixed", "iter", "special", "iter", "iter", "special"]


@pyuvm.test()
class TestDivStream(OgvBaseTest):
    def configure(self, cfg):
        cfg.units = cfg.units | {"DIV"}
        cfg.cmd_gap = 0.0

    async def body(self):
        rng = self.cfg.rng("div_stream")
        g = self.g
        beats = 8 * g.vreg_bytes // g.beat_bytes
        self.check(beats == len(CLASSES), f"an LMUL-8 group has {beats} beats, the test "
                                          f"draws {len(CLASSES)}")
        frames = []
        out = 0x20000
        for n, fmt in enumerate(FMTS):
            sew = ELEM_W[fmt]
            vl = 8 * g.vlen // sew
            classes = CLASSES[:beats]
            a, b = group_operands(g, fmt, rng.sample(classes, len(classes)) if n % 2
                                  else classes, rng)
            src = 0x4000 + 0x2000 * n
            self.set_memory(src, group_bytes(a, fmt))
            self.set_memory(src + 0x1000, group_bytes(b, fmt))
            frames += [E.setvl(vl, sew, 8), E.load(8, src, sew=sew),
                       E.load(16, src + 0x1000, sew=sew)]
            rms = rng.sample(range(5), 5)
            stream = [E.div(C.DIV, 0, 8, 16, fmt=fmt, rm=rms[0]),
                      E.div(C.SQRT, 24, 0, 16, fmt=fmt, rm=rms[1]),
                      E.div(C.RDIV, 0, 8, 16, fmt=fmt, rm=rms[2],
                            scalar=normal_value(fmt, rng)),
                      E.div(C.DIV, 24, 8, 16, fmt=fmt, rm=rms[3],
                            scalar=normal_value(fmt, rng)),
                      E.div(C.SQRT, 0, 0, 8, fmt=fmt, rm=rms[4])]
            for k, instr in enumerate(stream):
                frames.append(instr)
                frames.append(E.store(0 if k % 2 == 0 else 24, out, sew=sew))
                out += 8 * g.vreg_bytes
        await self.send(frames)
