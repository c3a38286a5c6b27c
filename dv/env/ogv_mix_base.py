"""Random command mix (the body of the top-level random-mix tests): SETVL
(random SEW, LMUL, AVL), SETRM, SETTRAP (trap enables drawn from
TRAP_ENABLES), FMA-class operations of the current SEW (random function,
form, rounding mode, operands from memory with special values), DIV and
MISC commands of the current SEW when the build under test has those units
(cfg.units: DIV, RDIV, SQRT; short operations and CVT to a legal
destination group), unit-stride loads and stores at random unaligned
addresses, gathers and scatters (the index group loaded from an index table
just before: duplicate, descending and 4 KB-spanning offsets), FENCE,
GETFLAGS, CLRFLAGS, CLRTRAP, suppressed responses; random back-pressure
everywhere. With REDUCTIONS set (off by default) some FMA-class draws are
reductions (red_frame). OGV_ITER sets the number of commands (run.py --long raises it).
A test class sets TRAP_ENABLES, may set IDX_FAULTS (index tables with
misaligned offsets and offsets into bus beats that answer SLVERR or DECERR,
so gathers race read errors against later misaligned elements) and may
override after_frame() to add frames behind a command.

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
SRC_TYPES = {16: (C.T_FP16, C.T_BF16), 32: (C.T_FP32, C.T_I32, C.T_U32),
             64: (C.T_FP64, C.T_I64, C.T_U64)}


class OgvMixBase(OgvBaseTest):
    TRAP_ENABLES = (0, 0, 0, C.OF, C.NV, C.DZ)  # one is drawn per SETTRAP
    IDX_FAULTS = False
    SEG_MIX = False  # segmented, fault-only-first and SEW 8 accesses (new tests only)
    IDX_TABLES = 0xA000  # two index tables per element width, 0x800 bytes apart
    GATHER_BASE, GATHER_SPAN = 0x2000, 0x7000  # gathers read the operand pool
    SCATTER_BASE, SCATTER_SPAN = 0x10000, 0x20000  # scatters write the store area

    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_INDEXED})

    def index_tables(self, rng):
        """Index tables per element width: aligned offsets (duplicates,
        descending runs, 4 KB-spanning neighbours) below the gather and
        scatter spans; with IDX_FAULTS some misaligned offsets, and a read
        error on the bus beat of one early entry of each table."""
        bb = self.g.beat_bytes
        for si, sew in enumerate((16, 32, 64)):
            nb = sew // 8
            n = 8 * self.g.vlen // sew
            for t in range(2):
                vals = []
                for i in range(n):
                    r = rng.random()
                    if vals and r < 0.15:
                        v = rng.choice(vals)
                    elif vals and r < 0.35:
                        v = max(0, vals[-1] - nb * rng.randint(1, 4))
                    elif r < 0.5:
                        v = 4096 * rng.randrange(1, self.GATHER_SPAN // 4096) - nb
                    else:
                        v = rng.randrange(self.GATHER_SPAN // nb) * nb
                    if self.IDX_FAULTS and rng.random() < 0.03:
                        v += nb // 2  # misaligned element
                    vals.append(v)
                if self.IDX_FAULTS:
                    # the beat of one early entry answers with an error, so
                    # gathers through this table meet it before later faults
                    a = self.GATHER_BASE + vals[rng.randrange(min(8, n))]
                    self.set_read_error(a - a % bb, C.RESP_SLVERR if t else C.RESP_DECERR)
                self.set_memory(self.IDX_TABLES + 0x1000 * si + 0x800 * t,
                                pack(vals, sew))

    # reductions among the FMA-class draws: off by default, so the mixes that
    # do not set it keep their command streams
    REDUCTIONS = False

    @staticmethod
    def red_frame(rng, fmt, sew, lmul, n, supp):
        """A reduction of the current SEW: any function, VD and VS1 any
        register, VS2 aligned to LMUL, the widening sums where legal (SEW 16,
        LMUL at most 4); one draw in 30 an illegal form (WIDEN with REDMAX or
        REDMIN, or VSCALAR)."""
        funct = rng.choice((12, 13, 14, 15))
        widen = int(sew == 16 and lmul <= 4 and funct <= 13 and rng.random() < 0.4)
        rm = rng.choice((0, 1, 2, 3, 4, 7))
        vd, vs1 = rng.randrange(32), rng.randrange(32)
        vs2 = rng.randrange(0, 32, lmul)
        if rng.random() < 1 / 30:
            if sew == 16 and rng.random() < 0.5:
                return E.reduction(rng.choice((14, 15)), vd, vs1, vs2, fmt=fmt, rm=rm, widen=1,
                                   htag=n, supp=supp)
            w = E.vector_word(C.CLS_FMA, funct, vd, vs1, vs2, rm, fmt, 1, 0, htag=n, supp=supp)
            return [w, rand_fp(fmt, rng)]
        return E.reduction(funct, vd, vs1, vs2, fmt=fmt, rm=rm, widen=widen, htag=n, supp=supp)

    def seg_mix_frame(self, rng, sew, lmul, n, supp, store):
        """A segmented or fault-only-first access of the current SEW and LMUL
        (SEG_MIX): NF 1 to 8 within the register limits (one in twenty
        beyond them: ILLEGAL), unit stride or strided (positive, negative,
        zero strides), fault-only-first on a third of the unit-stride loads;
        loads read the operand pool (whose read-error beats trim or trap
        them), stores write the store area."""
        nb = sew // 8
        nfs = [k for k in range(1, 9) if k * lmul <= 8]
        nf = rng.choice(nfs)
        vds = [v for v in range(0, 32, lmul) if v + nf * lmul <= 32]
        vd = rng.choice(vds)
        if rng.random() < 0.05:  # an illegal register range
            nf = rng.randint(2, 8)
            vd = rng.randrange(0, 32, lmul)
        strided = rng.random() < 0.3
        fof = int(not store and not strided and rng.random() < 0.35)
        stride = rng.choice((nf * nb, nf * nb + nb, -nf * nb, 0, 0x1000 + nb, nb * 3))
        lo, hi = (0x10000, 0x30000) if store else (0x2000, 0x9000)
        span = 8 * self.g.vreg_bytes * 8
        base = rng.randrange(lo + span, hi - span)
        if strided:
            base -= base % nb
        enc = E.seg_store if store else E.seg_load
        return enc(vd, base, sew=sew, nf=nf, funct=C.LS_STRIDED if strided else C.LS_UNIT,
                   stride=stride, fof=fof, htag=n, supp=supp)

    def after_frame(self, n, frame):
        """Frames to send right behind command n (override); none by default."""
        return []

    def pick_unit(self, rng):
        """FMA, or DIV / MISC when the build under test has them (cfg.units):
        the random draws are made only then, so a build without them gets the
        same command stream as before."""
        extra = [u for u in ("DIV", "MISC") if u in self.cfg.units]
        if not extra:
            return "FMA"
        u = rng.random()
        if u < 0.15 and "DIV" in extra:
            return "DIV"
        if u < 0.45 and "MISC" in extra:
            return "MISC"
        return "FMA"

    def fma_frame(self, rng, fmt, sew, lmul, n, supp):
        """An FMA-class command of the current SEW (a test may override it to
        add forms; these draws keep the other mixes' command streams)."""
        if self.REDUCTIONS and rng.random() < 0.6:
            return self.red_frame(rng, fmt, sew, lmul, n, supp)
        regs = list(range(0, 32, lmul))
        scalar = rand_fp(fmt, rng) if rng.random() < 0.3 else None
        return E.fma(rng.randrange(12), rng.choice(regs), rng.choice(regs), rng.choice(regs),
                     fmt=fmt, rm=rng.choice((0, 1, 2, 3, 4, 7)), scalar=scalar, htag=n,
                     supp=supp)

    @staticmethod
    def div_frame(rng, fmt, regs, n, supp):
        funct = rng.choice((C.DIV, C.RDIV, C.SQRT))
        scalar = rand_fp(fmt, rng) if funct != C.SQRT and rng.random() < 0.3 else None
        return E.div(funct, rng.choice(regs), rng.choice(regs), rng.choice(regs), fmt=fmt,
                     rm=rng.choice((0, 1, 2, 3, 4, 7)), scalar=scalar, htag=n, supp=supp)

    @staticmethod
    def misc_frame(rng, fmt, sew, lmul, n, supp):
        """A MISC command of the current SEW: a short operation, or a CVT whose
        source type has SEW bits to a destination type whose group is legal
        (at most 8 registers, aligned, not overlapping the source group when
        the widths differ)."""
        regs = list(range(0, 32, lmul))
        funct = rng.randrange(13)
        rm = rng.choice((0, 1, 2, 3, 4, 7))
        if funct != C.CVT:
            scalar = None
            if funct == C.MVVF or (funct <= C.FLE and rng.random() < 0.3):
                scalar = rand_fp(fmt, rng)
            return E.misc(funct, rng.choice(regs), rng.choice(regs), rng.choice(regs),
                          fmt=fmt, rm=rm, scalar=scalar, htag=n, supp=supp)
        stype = rng.choice(SRC_TYPES[sew])
        dtypes = [d for d in range(8) if (d < 4 or stype < 4)
                  and max(1, lmul * C.TYPE_WIDTH[d] // sew) <= 8]
        dtype = rng.choice(dtypes)
        dregs = max(1, lmul * C.TYPE_WIDTH[dtype] // sew)
        big = max(dregs, lmul)
        vs2 = rng.choice(regs)
        vds = [v for v in range(0, 32, dregs)
               if C.TYPE_WIDTH[dtype] == sew or v // big != vs2 // big]
        return E.misc(C.CVT, rng.choice(vds), 0, vs2, rm=rm, stype=stype, dtype=dtype,
                      htag=n, supp=supp)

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
                extra.append(E.setvl_any(vl, sew, lmul, htag=0xC010))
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
        self.index_tables(rng)
        sew, lmul = 32, 1
        frames = [E.setvl(8, 32, 1)]
        for n in range(n_cmd):
            r = rng.random()
            supp = int(rng.random() < 0.1)
            if r < 0.08:
                sew, lmul = rng.choice((16, 32, 64)), rng.choice((1, 2, 4, 8))
                if self.SEG_MIX and rng.random() < 0.2:
                    sew = 8
                vlmax = lmul * g.vlen // sew
                f = E.setvl_any(rng.choice((vlmax, rng.randint(0, vlmax + 3))), sew, lmul,
                                htag=n, supp=supp)
            elif r < 0.12:
                f = E.setrm(rng.randrange(5), htag=n, supp=supp)
            elif r < 0.14:
                f = E.settrap(rng.choice(self.TRAP_ENABLES), htag=n)
            elif r < 0.50 and sew == 8:  # only with SEG_MIX: no arithmetic at SEW 8
                f = self.seg_mix_frame(rng, sew, lmul, n, supp, rng.random() < 0.3)
            elif r < 0.50:
                unit = self.pick_unit(rng)
                fmt = rng.choice(FMT_OF[sew])
                regs = list(range(0, 32, lmul))
                if unit == "DIV":
                    f = self.div_frame(rng, fmt, regs, n, supp)
                elif unit == "MISC":
                    f = self.misc_frame(rng, fmt, sew, lmul, n, supp)
                else:
                    f = self.fma_frame(rng, fmt, sew, lmul, n, supp)
            elif r < 0.70:
                reg = rng.randrange(0, 32, lmul)
                if self.SEG_MIX and (sew == 8 or rng.random() < 0.5):
                    f = self.seg_mix_frame(rng, sew, lmul, n, supp, False)
                else:
                    f = E.load(reg, rng.randrange(0x2000, 0x9000), sew=sew, htag=n,
                               supp=supp)
            elif r < 0.80:
                reg = rng.randrange(0, 32, lmul)
                if self.SEG_MIX and (sew == 8 or rng.random() < 0.5):
                    f = self.seg_mix_frame(rng, sew, lmul, n, supp, True)
                else:
                    f = E.store(reg, rng.randrange(0x10000, 0x30000), sew=sew, htag=n,
                                supp=supp)
            elif r < 0.87 and sew == 8:  # only with SEG_MIX: no index tables at SEW 8
                f = self.seg_mix_frame(rng, sew, lmul, n, supp, rng.random() < 0.5)
            elif r < 0.87:
                # gather from the operand pool or scatter into the store area,
                # its index group loaded from a table just before
                regs = list(range(0, 32, lmul))
                ix, reg = rng.sample(regs, 2) if len(regs) > 1 else (0, 0)
                si = (16, 32, 64).index(sew)
                table = self.IDX_TABLES + 0x1000 * si + 0x800 * rng.randrange(2)
                frames.append(E.load(ix, table, sew=sew, htag=n, supp=1))
                if ix == reg or rng.random() < 0.5:
                    f = E.load(reg, self.GATHER_BASE, sew=sew, funct=C.LS_INDEXED, vs2=ix,
                               htag=n, supp=supp)
                else:
                    f = E.store(reg, self.SCATTER_BASE + rng.randrange(0, 0x8000, 0x1000),
                                sew=sew, funct=C.LS_INDEXED, vs2=ix, htag=n, supp=supp)
            elif r < 0.89:
                f = E.fence(htag=n)
            elif r < 0.90:
                f = E.getflags(htag=n)
            elif r < 0.91:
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
