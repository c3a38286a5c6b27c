"""Front-end reference: the programming model's decode of one command frame.

Written from the programming model chapter (command stream, command word,
legality, configuration commands, trapped state, reductions, FP8 and the
four-way dot product, segmented accesses, fault-only-first loads) and the
command front end chapter (decode, fault-only-first hold), with the register
use and beat counts of a reduction from the issue chapter (Reductions).
decode() returns the expected value of every uop field the front end fills
for that frame and updates the configuration and trapped state as the
specification says; fof_commit() applies the VL that commit broadcasts after
a fault-only-first load.
"""

from cmd_consts import (
    BF16, BIT_F8A, BIT_F8B, CAUSE_ILLEGAL, CAUSE_NONE, CLRTRAP, CLS_CFG, CLS_DIV, CLS_FMA,
    CLS_LOAD, CLS_MISC, CLS_STORE, DIV_SQRT, FMA_FDOT4, FMA_NMSAC, FMA_NMSUB, FMA_REDMIN,
    FMA_REDOSUM, FMA_REDUSUM, FP32, FMT_WIDTH, FP16, LMUL_CODE,
    LMUL_OF_CODE, LS_INDEXED, LS_STRIDED, LS_UNIT, MISC_CVT, MISC_FLE, MISC_MVFS, MISC_MVVF,
    RM_DYN, SETRM, SETTRAP, SETVL, SEW_CODE, SEW_OF_CODE, ST_FLUSHED, ST_OK, ST_TRAP, TYPE_I32,
    TYPE_WIDTH, UNIT_DIV, UNIT_FMA, UNIT_LOAD, UNIT_MISC, UNIT_NONE, UNIT_STORE, field,
)

M64 = (1 << 64) - 1


class FrontEndModel:
    """Vector configuration, trapped state and sequence number of the front end."""

    def __init__(self, vlen, nlanes):
        self.vlen = vlen
        self.beat_bits = 64 * nlanes
        self.vl, self.sew, self.lmul, self.rm, self.trap_en = 0, 32, 1, 0, 0
        self.committed = (0, 32, 1, 0, 0)
        self.flushing = False
        self.seq = 0

    # -- derived quantities---------------------------------------------------------
    def vlmax(self, sew, lmul):
        return lmul * self.vlen // sew

    def beats(self, n_elems, width):
        return -(-(n_elems * width) // self.beat_bits)

    @staticmethod
    def scalars_needed(word):
        cls, fn, vscal = field(word, 0, 4), field(word, 4, 6), field(word, 30, 1)
        if cls == CLS_FMA:
            return vscal
        if cls == CLS_DIV:
            return 0 if fn == DIV_SQRT else vscal
        if cls == CLS_MISC:
            if fn <= MISC_FLE:
                return vscal
            return 1 if fn == MISC_MVVF else 0
        if cls in (CLS_LOAD, CLS_STORE):
            return 2 if fn == LS_STRIDED else 1
        return 0

    def vcfg(self):
        return (self.vl, self.sew, self.lmul, self.rm, self.trap_en)

    def set_committed(self, vl, sew, lmul, rm, trap_en):
        self.committed = (vl, sew, lmul, rm, trap_en)

    def _stamp(self, exp):
        exp.update(vl=self.vl, sew=SEW_CODE[self.sew], lmul=LMUL_CODE[self.lmul],
                   trap_en=self.trap_en)

    # -- legality -----------------------------------------------------------
    def _cfg_legal(self, w):
        fn = field(w, 4, 6)
        if fn > 6 or field(w, 34, 14):
            return False
        allowed = {SETVL: (0xF << 10) | (0xFFFF << 16), SETRM: 0x7 << 10,
                   SETTRAP: 0x1F << 10}.get(fn, 0)
        if (w & (((1 << 22) - 1) << 10)) & ~allowed:
            return False
        if fn == SETRM and field(w, 10, 3) > 4:
            return False
        return True

    def _vec_legal(self, w, scalars):
        cls, fn = field(w, 0, 4), field(w, 4, 6)
        vd, vs1, vs2 = field(w, 10, 5), field(w, 15, 5), field(w, 20, 5)
        rm, fmt = field(w, 25, 3), field(w, 28, 2)
        vscal, widen = field(w, 30, 1), field(w, 31, 1)
        ls = cls in (CLS_LOAD, CLS_STORE)
        fdot4 = cls == CLS_FMA and fn == FMA_FDOT4
        # LOAD and STORE use bits 42:40 (NF - 1) and 43 (FOF), FDOT4 bits 44
        # (F8A) and 45 (F8B); the rest of 47:40 is reserved. F8CVT (46) and
        # SAT (47) are not drawn by this bench on a MISC command.
        rsvd = 0xF0 if ls else 0xFF
        if fdot4:
            rsvd &= ~((1 << (BIT_F8A - 40)) | (1 << (BIT_F8B - 40)))
        if field(w, 40, 8) & rsvd or rm in (5, 6):
            return False
        if cls == CLS_MISC:
            return self._misc_legal(w)
        if FMT_WIDTH[fmt] != self.sew and not (ls and self.sew == 8):
            return False
        grp = self.lmul
        if cls == CLS_FMA and FMA_REDUSUM <= fn <= FMA_REDMIN:
            # Reductions: no VSCALAR; WIDEN only on the two sums, from FP16
            # or BF16 at LMUL up to 4 (FMT against SEW is checked above);
            # vs2 aligned to LMUL; vs1 (the seed) and vd are single registers
            if vscal:
                return False
            if widen and (fn > FMA_REDOSUM or fmt not in (FP16, BF16) or grp > 4):
                return False
            return vs2 % grp == 0
        if fdot4:
            # FMT FP32 at SEW 32 (checked above), no WIDEN, groups aligned
            if fmt != FP32 or widen:
                return False
            return not (vd % grp or vs2 % grp or (not vscal and vs1 % grp))
        if cls == CLS_FMA:
            if fn > FMA_NMSUB:
                return False
            dgrp = 2 * grp if widen else grp
            if vd % dgrp or vs2 % grp or (not vscal and vs1 % grp):
                return False
            if widen:
                if fn > FMA_NMSAC or fmt not in (FP16, BF16) or grp > 4:
                    return False
                dst = set(range(vd, vd + dgrp))
                if dst & set(range(vs2, vs2 + grp)):
                    return False
                if not vscal and dst & set(range(vs1, vs1 + grp)):
                    return False
            return True
        if cls in (CLS_LOAD, CLS_STORE):
            # indexed accesses read VS2, aligned to the group
            if fn > LS_INDEXED or vscal or widen:
                return False
            if vd % grp or (fn == LS_INDEXED and vs2 % grp):
                return False
            nf, fof = field(w, 40, 3) + 1, field(w, 43, 1)
            if nf > 1 and (fn == LS_INDEXED or nf * grp > 8 or vd + nf * grp > 32):
                return False
            if fof and (cls != CLS_LOAD or fn != LS_UNIT):
                return False
            return (scalars[0] >> 32) == 0
        if cls == CLS_DIV:
            # DIV, RDIV, SQRT; VSCALAR only for DIV and RDIV; no widening
            if fn > DIV_SQRT or widen or (vscal and fn == DIV_SQRT):
                return False
            rd_vs1 = not vscal and fn != DIV_SQRT
            return not (vd % grp or vs2 % grp or (rd_vs1 and vs1 % grp))
        return False  # other classes unknown

    @staticmethod
    def misc_dst_width(w, sew):
        return TYPE_WIDTH[field(w, 34, 3)] if field(w, 4, 6) == MISC_CVT else sew

    @staticmethod
    def misc_usage(w):
        """(reads vs1, reads vs2, writes vd) of a MISC command."""
        fn, vscal = field(w, 4, 6), field(w, 30, 1)
        return (fn <= MISC_FLE and not vscal, fn != MISC_MVVF, fn != MISC_MVFS)

    def _misc_legal(self, w):
        # programming model, Legality, and the misc and convert pipe chapter
        # (Destination group and legality)
        fn = field(w, 4, 6)
        vd, vs1, vs2 = field(w, 10, 5), field(w, 15, 5), field(w, 20, 5)
        fmt, vscal, widen = field(w, 28, 2), field(w, 30, 1), field(w, 31, 1)
        dtype, stype = field(w, 34, 3), field(w, 37, 3)
        grp = self.lmul
        if fn > MISC_CVT or widen:
            return False
        if vscal and fn > MISC_FLE and fn != MISC_MVVF:
            return False
        if fn == MISC_CVT:
            if TYPE_WIDTH[stype] != self.sew:
                return False
            if stype >= TYPE_I32 and dtype >= TYPE_I32:
                return False
        elif FMT_WIDTH[fmt] != self.sew:
            return False
        dw = self.misc_dst_width(w, self.sew)
        dgrp = max(1, grp * dw // self.sew)
        if dgrp > 8:
            return False
        rd_vs1, rd_vs2, wr_vd = self.misc_usage(w)
        if (wr_vd and vd % dgrp) or (rd_vs1 and vs1 % grp) or (rd_vs2 and vs2 % grp):
            return False
        big = max(dgrp, grp)
        if fn == MISC_CVT and dw != self.sew and vd // big == vs2 // big:
            return False
        return True

    # -- decode -------------------------------------------------------------
    def decode(self, beats):
        """Expected uop fields for one frame (list of 64-bit beats)."""
        w = beats[0]
        scalars = list(beats[1:3]) + [0] * (3 - len(beats))
        cls, fn = field(w, 0, 4), field(w, 4, 6)
        malformed = (len(beats) - 1) != self.scalars_needed(w)
        if cls == CLS_CFG:
            legal = not malformed and self._cfg_legal(w)
        else:
            legal = not malformed and self._vec_legal(w, scalars)
        exp = dict(seq=self.seq, host_tag=field(w, 48, 16), suppress=field(w, 32, 1),
                   irq=field(w, 33, 1), cls=cls, funct=fn, tag=0, par_vd=0, par_vs1=0,
                   par_vs2=0, unit=UNIT_NONE, rd_vd=0, rd_vs1=0, rd_vs2=0, wr_vd=0,
                   pre_result=0, pre_cause=CAUSE_NONE)
        self.seq = (self.seq + 1) & 0xFFFF
        is_clrtrap = legal and cls == CLS_CFG and fn == CLRTRAP
        if self.flushing and not is_clrtrap:
            self._stamp(exp)
            exp.update(pre_status=ST_FLUSHED, rm=self.rm)
            return exp
        if is_clrtrap:
            self.flushing = False
        if not legal:
            self._stamp(exp)
            exp.update(pre_status=ST_TRAP, pre_cause=CAUSE_ILLEGAL, rm=self.rm)
            return exp
        if cls == CLS_CFG:
            if fn == SETVL:
                self.sew = SEW_OF_CODE[field(w, 10, 2)]
                self.lmul = LMUL_OF_CODE[field(w, 12, 2)]
                self.vl = min(field(w, 16, 16), self.vlmax(self.sew, self.lmul))
                exp["pre_result"] = self.vl
            elif fn == SETRM:
                self.rm = field(w, 10, 3)
            elif fn == SETTRAP:
                self.trap_en = field(w, 10, 5)
            self._stamp(exp)
            exp.update(pre_status=ST_OK, rm=self.rm)
            return exp
        # legal FMA, DIV, MISC, LOAD or STORE
        vscal, widen, rm = field(w, 30, 1), field(w, 31, 1), field(w, 25, 3)
        self._stamp(exp)
        nb = self.beats(self.vl, self.sew)
        exp.update(pre_status=ST_OK, fmt=field(w, 28, 2), widen=widen, vscalar=vscal,
                   rm=self.rm if rm == RM_DYN else rm, vd=field(w, 10, 5),
                   vs1=field(w, 15, 5), vs2=field(w, 20, 5), src_beats=nb,
                   dst_beats=self.beats(self.vl, 32) if widen else nb,
                   scalar=0, addr=0, stride=0)
        if cls == CLS_FMA and FMA_REDUSUM <= fn <= FMA_REDMIN:
            # issue chapter, Reductions: the seed register and the source
            # group are read, only beat 0 of vd is written (none at VL 0);
            # the source beats are those of SEW (16-bit beats when widening)
            exp.update(unit=UNIT_FMA, rd_vs1=1, rd_vs2=1, wr_vd=1, rd_vd=0,
                       src_beats=nb, dst_beats=1 if self.vl else 0)
        elif cls == CLS_FMA:
            # FDOT4 reads vd as its addend like the accumulate forms; VL counts
            # FP32 dot products, so its beats are those of SEW 32
            exp.update(unit=UNIT_FMA, rd_vs1=1 - vscal, rd_vs2=1, wr_vd=1,
                       rd_vd=1 if fn >= 4 else 0)
            if fn == FMA_FDOT4:
                exp.update(f8a=field(w, BIT_F8A, 1), f8b=field(w, BIT_F8B, 1))
            if vscal:
                exp["scalar"] = scalars[0] & ((1 << self.sew) - 1)
        elif cls == CLS_MISC:
            rd_vs1, rd_vs2, wr_vd = self.misc_usage(w)
            exp.update(unit=UNIT_MISC, rd_vs1=int(rd_vs1), rd_vs2=int(rd_vs2),
                       wr_vd=int(wr_vd), rd_vd=0, stype=field(w, 37, 3),
                       dtype=field(w, 34, 3))
            if vscal or fn == MISC_MVVF:
                exp["scalar"] = scalars[0] & ((1 << self.sew) - 1)
            if fn == MISC_MVFS:
                exp.update(src_beats=1, dst_beats=0)
            else:
                exp["dst_beats"] = self.beats(self.vl, self.misc_dst_width(w, self.sew))
        elif cls == CLS_DIV:
            exp.update(unit=UNIT_DIV, rd_vs1=0 if (vscal or fn == DIV_SQRT) else 1,
                       rd_vs2=1, wr_vd=1, rd_vd=0)
            if vscal:
                exp["scalar"] = scalars[0] & ((1 << self.sew) - 1)
        else:
            exp.update(unit=UNIT_LOAD if cls == CLS_LOAD else UNIT_STORE,
                       rd_vs2=1 if fn == LS_INDEXED else 0,
                       wr_vd=1 if cls == CLS_LOAD else 0,
                       rd_vd=1 if cls == CLS_STORE else 0, addr=scalars[0] & M64,
                       stride=scalars[1] if fn == LS_STRIDED else 0,
                       nf=field(w, 40, 3), fof=field(w, 43, 1))
            if field(w, 40, 3) and nb:
                # segmented: the register span of NF field groups
                span = field(w, 40, 3) * self.lmul * self.vlen // self.beat_bits + nb
                exp.update(src_beats=span, dst_beats=span)
        return exp

    @staticmethod
    def vl_dependent(word):
        """Held behind a fault-only-first load (command front end chapter,
        Fault-only-first hold): every command of a vector class, and SETVL."""
        cls = field(word, 0, 4)
        return CLS_FMA <= cls <= CLS_STORE or (cls == CLS_CFG and field(word, 4, 6) == SETVL)

    @staticmethod
    def holds_decode(exp):
        """A decoded uop that sets the fault-only-first hold: a legal, not
        FLUSHED fault-only-first load."""
        return exp["pre_status"] == ST_OK and exp["unit"] == UNIT_LOAD and exp.get("fof") == 1

    def fof_commit(self, vl):
        """Commit broadcasts the VL after a fault-only-first load: both the
        speculative and the committed configuration take it, the rest of
        each unchanged."""
        self.vl = vl
        self.committed = (vl,) + tuple(self.committed[1:])

    def flush(self, held_exp):
        """A flush arrives. held_exp is the expectation of the uop then held in
        the front end's output stage (or None); returns its new expectation."""
        vl, sew, lmul, rm, trap = self.committed
        self.vl, self.sew, self.lmul, self.rm, self.trap_en = vl, sew, lmul, rm, trap
        keep = (held_exp is not None and held_exp["pre_status"] == ST_OK
                and held_exp["cls"] == CLS_CFG and held_exp["funct"] == CLRTRAP)
        self.flushing = not keep
        if held_exp is None:
            return None
        new = dict(held_exp)
        if keep:
            self._stamp(new)
            new["rm"] = self.rm
        else:
            new.update(unit=UNIT_NONE, rd_vd=0, rd_vs1=0, rd_vs2=0, wr_vd=0,
                       pre_status=ST_FLUSHED, pre_cause=CAUSE_NONE, pre_result=0)
        return new
