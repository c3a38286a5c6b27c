"""Uncorrectable VRF error in the tail of a MISC destination (programming
model, Element layout and Machine checks; misc and convert pipe chapter,
gather and tail merge). A double-bit error is injected through SAF_INJECT
(TARGET 2) into lane word L of beat 0 of the destination (the first word
a clean load of that register writes in lane L). Then, with VL chosen so
that the last destination beat is partial and that lane word either holds
only elements at or above VL (edge-inference configuration, L of 1 to 3,
every writer) or is the partly active one (safety-monitor configuration,
every writer; edge-inference configuration, every third), one MISC writer
of that register: MVVV, MAX, MIN (FP16), SGNJ, SGNJX with a scalar, FLE, CLASS,
MVVF, MVVV (FP64), and CVT FP32 to FP32, FP64 to FP32, FP32 to FP64, FP32
to FP16, FP16 to FP32, FP32 to I32, FP32 to E4M3 and E4M3 to FP16. Right
behind it, the next full read of the register (MVVV at VL = VLMAX into
another register, then a STORE of that copy) and CLRTRAP.

The merge must not write the damaged word back under new check bits: the
writer completes MCHECK with cause ECC_UE (reference model), the reader and
the store behind it are FLUSHED, and the store never reaches AXI. Three
kinds of case check the other side of the rule: VL 0 (nothing is written)
and a widening destination whose damaged word is in its second register,
past the last beat (the word is not written: the writer completes OK and
the next full reader machine-checks); and a last beat written whole, or a
damaged lane word wholly active in the merged beat (main configuration; the
word is rewritten with new data: the reader and the store complete OK with
the model's data). The safety manager counts at least one
uncorrectable error per case with a read of a damaged word (SAF_CNT(2)).
Responses, the stored data and the final register file are compared with
the model."""

import pyuvm

from env.ogv_stim import pack, rand_fp
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E
from model.misc_class import f8_bits

DST, SRC_A, SRC_B, SRC_64, COPY = 4, 6, 7, 8, 10
SRC_AREA, DST_AREA, OUT_AREA = 0x3000, 0x4000, 0x20000
SCALAR = 0xC0490FDB  # -pi in FP32


def _cvt(stype, dtype, vs2=SRC_B, f8=False):
    def frame(vd, htag):
        fr = E.misc(C.CVT, vd, 0, vs2, fmt=0, stype=stype, dtype=dtype, htag=htag)
        if f8:
            fr[0] |= f8_bits(f8a=0, f8cvt=1)
        return fr
    return frame


def _op(funct, fmt=C.FP32, vs1=SRC_A, vs2=SRC_B, scalar=None):
    return lambda vd, htag: E.misc(funct, vd, vs1, vs2, fmt=fmt, scalar=scalar, htag=htag)


# name, SETVL SEW of the writer, destination element width, frame(vd, htag)
WRITERS = [
    ("MVVV", 32, 32, _op(C.MVVV, vs1=0)),
    ("MAX", 32, 32, _op(C.MAX)),
    ("MIN FP16", 16, 16, _op(C.MIN, fmt=C.FP16)),
    ("SGNJ", 32, 32, _op(C.SGNJ)),
    ("SGNJX.vs", 32, 32, _op(C.SGNJX, vs1=0, scalar=SCALAR)),
    ("FLE", 32, 32, _op(C.FLE)),
    ("CLASS", 32, 32, _op(C.CLASS, vs1=0)),
    ("MVVF", 32, 32, _op(C.MVVF, vs1=0, vs2=0, scalar=SCALAR)),
    ("MVVV FP64", 64, 64, _op(C.MVVV, fmt=C.FP64, vs1=0, vs2=SRC_64)),
    ("CVT FP32 to FP32", 32, 32, _cvt(C.T_FP32, C.T_FP32)),
    ("CVT FP64 to FP32", 64, 32, _cvt(C.T_FP64, C.T_FP32, vs2=SRC_64)),
    ("CVT FP32 to FP64", 32, 64, _cvt(C.T_FP32, C.T_FP64)),
    ("CVT FP32 to FP16", 32, 16, _cvt(C.T_FP32, C.T_FP16)),
    ("CVT FP16 to FP32", 16, 32, _cvt(C.T_FP16, C.T_FP32)),
    ("CVT FP32 to I32", 32, 32, _cvt(C.T_FP32, C.T_I32)),
    ("CVT FP32 to E4M3", 32, 8, _cvt(C.T_FP32, 0, f8=True)),
    ("CVT E4M3 to FP16", 8, 16, _cvt(0, C.T_FP16, f8=True)),
]


@pyuvm.test()
class TestMiscMergeUe(OgvTrapBase):
    def configure(self, cfg):
        cfg.units = cfg.units | {"MISC"}

    def case_list(self, rng):
        """(label, writer, VL, lane, damaged register, outcome) where outcome
        is "mcheck" (the writer), "unwritten" (the next reader) or "clean"."""
        nl = self.g.nlanes
        out = []
        for k, w in enumerate(WRITERS):
            name, sew, dw, _ = w
            per = 64 // dw  # destination elements per lane word
            vmax = self.g.vlen // sew
            if nl > 1:
                # every element of lane word `lane` at or above VL
                lane = rng.randint(1, nl - 1)
                out.append((f"{name}, lane word past VL", w,
                            rng.randint(1, min(lane * per, vmax)), lane, DST, "mcheck"))
            lanes = [ln for ln in range(nl) if ln * per + 1 <= vmax]
            if per > 1 and (nl == 1 or k % 3 == 0):
                # lane word `lane` holds the last element and elements past it
                # (main configuration: every third writer)
                lane = rng.choice(lanes)
                out.append((f"{name}, partly active lane word", w,
                            rng.randint(lane * per + 1, min(lane * per + per - 1, vmax)),
                            lane, DST, "mcheck"))
        mvvv, cvt64 = WRITERS[0], WRITERS[11]
        lane = rng.randrange(nl)
        out.append(("MVVV, VL 0", mvvv, 0, lane, DST, "unwritten"))
        # FP32 to FP64 with VL 1: the group's second register is not written
        out.append(("CVT FP32 to FP64, damaged word in the second register", cvt64, 1, lane,
                    DST + 1, "unwritten"))
        # a whole last beat: the damaged word is rewritten
        out.append(("MVVV, last beat whole", mvvv, 2 * nl, lane, DST, "clean"))
        if nl > 1:
            # the merged beat writes lane 0 whole: nothing of that word is kept
            out.append(("MVVV, lane word wholly active in the merged beat", mvvv, 3, 0, DST,
                        "clean"))
        return out

    def frames_of(self, n, case, area):
        label, (name, sew, dw, build), vl, lane, reg, outcome = case
        g = self.g
        vmax32 = g.vlen // 32
        setw = E.setvl_any(vl, sew, 1)
        # the writer, the next full read of the damaged register and CLRTRAP;
        # a word left damaged is loaded clean again (every word rewritten;
        # the next case's load rewrites the destination)
        frames = [setw, build(DST, 0x100 + n),
                  E.setvl(vmax32, 32, 1), E.misc(C.MVVV, COPY, 0, reg, htag=0x200 + n),
                  E.store(COPY, OUT_AREA + n * 0x100, sew=32, htag=0x300 + n),
                  E.clrtrap(), E.setvl(vmax32, 32, 1)]
        if outcome == "unwritten":
            frames.append(E.load(reg, area))
        return frames + [E.fence()]

    async def body(self):
        rng = self.cfg.rng("miscue")
        g = self.g
        vb = g.vreg_bytes
        vmax32, vmax64 = g.vlen // 32, g.vlen // 64
        self.set_memory(SRC_AREA, pack([rand_fp(C.FP32, rng) for _ in range(2 * vmax32)], 32))
        self.set_memory(SRC_AREA + 2 * vb, pack([rand_fp(C.FP64, rng) for _ in range(vmax64)],
                                                64))
        await self.send([E.setvl(vmax32, 32, 1), E.load(SRC_A, SRC_AREA),
                         E.load(SRC_B, SRC_AREA + vb), E.setvl(vmax64, 64, 1),
                         E.load(SRC_64, SRC_AREA + 2 * vb, sew=64), E.fence()])
        await self.drain()
        cases = self.case_list(rng)
        counts = {}
        for n, case in enumerate(cases):
            label, _, vl, lane, reg, outcome = case
            counts[outcome] = counts.get(outcome, 0) + 1
            area = DST_AREA + (n % 16) * vb
            self.set_memory(area, pack([rand_fp(C.FP32, rng) for _ in range(vmax32)], 32))
            await self.reg_write(C.REG_SAF_INJECT,
                                 (lane << 8) | (C.INJ_ECC_DOUBLE << 1) | C.INJ_ARM)
            # the load completes before the writer is sent: an independent
            # writer (a word past the last beat) must not take the injection
            await self.send([E.setvl(vmax32, 32, 1), E.load(reg, area), E.fence()])
            await self.drain()
            self.sb.model.inject_ecc_ue(reg, 0, lane)  # the first word the load wrote there
            self.watch.clear()
            self.logger.info(f"case {n}: {label}, VL {vl}, lane {lane}, damaged v{reg}: "
                             f"expected {outcome}")
            await self.send(self.frames_of(n, case, area))
            await self.drain()
            what = f"case {n} ({label}, VL {vl}, lane {lane})"
            if outcome != "clean":
                self.check_not_written(OUT_AREA + n * 0x100, vb, f"{what}: FLUSHED store")
        self.logger.info(f"{len(cases)} cases: {counts}")
        # one report per read of a damaged word at least (the merge read or
        # the next reader's); SAF_CNT saturates at 255
        reads = len(cases) - counts.get("clean", 0)
        cnt = await self.reg_read(C.REG_SAF_CNT0 + 4 * C.FS_ECC_UE)
        self.check(cnt >= min(reads, 255), f"SAF_CNT({C.FS_ECC_UE}) {cnt}: fewer reports "
                                           f"than the {reads} reads of a damaged word")
