"""Random command mix (the body of the top-level random-mix tests): SETVL
(random SEW, LMUL, AVL), SETRM, SETTRAP (trap enables drawn from
TRAP_ENABLES), FMA-class operations of the current SEW (random function,
form, rounding mode, operands from memory with special values), unit-stride
loads and stores at random unaligned addresses, FENCE, GETFLAGS, CLRFLAGS,
CLRTRAP, suppressed responses; random back-pressure everywhere. OGV_ITER sets
the number of commands (run.py --long raises it). A test class sets
TRAP_ENABLES and may override after_frame() to add frames behind a command.

The register file is compared with the model after every trap: the generator
runs a copy of the reference model on the frames it produces, and right
behind the CLRTRAP that ends each trapped stretch (after the trapping command
and the FLUSHED ones behind it) it adds a register dump to the check area and
a SETVL that restores the configuration; the body waits for the dump and
compares it with the model before it sends the rest."""

import copy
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
        """The whole mix as one frame list (the chunks of mix_chunks joined)."""
        return [f for chunk, _ in self.mix_chunks() for f in chunk]

    def mix_chunks(self):
        """The mix cut after each post-trap register dump: a list of (frames,
        label), label naming the trap when the chunk ends with a dump, else
        None."""
        frames = self._mix_frames()
        shadow = copy.deepcopy(self.sb.model)
        chunks, cur, trap = [], [], None
        for f in frames:
            was = shadow.trapped
            out = shadow.execute(f)
            cur.append(f)
            if not was and shadow.trapped:
                r = out.rsp
                trap = (f"trap of seq {r.seq} (htag 0x{r.htag:x}, status {r.status}, "
                        f"cause {r.cause}, element {r.elem})") if r is not None else "trap"
            elif was and not shadow.trapped:
                vl, sew, lmul = shadow.vl, shadow.sew, shadow.lmul
                extra = self.vrf_dump_frames(self.cfg.check_base, htag=0xC000)
                extra.append(E.setvl(vl, sew, lmul, htag=0xC010))
                for x in extra:
                    shadow.execute(x)
                cur += extra
                chunks.append((cur, f"after the {trap}"))
                cur, trap = [], None
        chunks.append((cur, None))
        return chunks

    def _mix_frames(self):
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
        chunks = self.mix_chunks()
        ntrap = sum(1 for _, label in chunks if label)
        self.logger.info(f"mix: {sum(len(c) for c, _ in chunks)} frames, {ntrap} traps, "
                         f"register file compared after each")
        for n, (frames, label) in enumerate(chunks):
            await self.send(frames)
            if label:
                await self.drain()
                self.check_dump(self.cfg.check_base, f"mix trap {n}: {label}")
