"""Command frame encoder and response decoder, after the programming model's tables.

A frame is a list of 64-bit words: the command word, then 0 to 2 scalar beats.
"""

from dataclasses import dataclass

from . import consts as C

MASK64 = (1 << 64) - 1


def _field(val, lsb, width):
    if val < 0 or val >= (1 << width):
        raise ValueError(f"field value {val} does not fit {width} bits")
    return val << lsb


def common_word(cls, funct, htag=0, supp=0, irq=0):
    """Fields common to every class."""
    return (_field(cls, 0, 4) | _field(funct, 4, 6) | _field(supp, 32, 1)
            | _field(irq, 33, 1) | _field(htag, 48, 16))


def vector_word(cls, funct, vd=0, vs1=0, vs2=0, rm=0, fmt=0, vscal=0, widen=0,
                dtype=0, stype=0, htag=0, supp=0, irq=0):
    """Command word of a vector class (FMA, DIV, MISC, LOAD, STORE)."""
    return (common_word(cls, funct, htag, supp, irq) | _field(vd, 10, 5)
            | _field(vs1, 15, 5) | _field(vs2, 20, 5) | _field(rm, 25, 3)
            | _field(fmt, 28, 2) | _field(vscal, 30, 1) | _field(widen, 31, 1)
            | _field(dtype, 34, 3) | _field(stype, 37, 3))


# --- configuration class ------------------------------------------------------
def setvl(avl, sew=32, lmul=1, htag=0, supp=0, irq=0):
    w = common_word(C.CLS_CFG, C.SETVL, htag, supp, irq)
    w |= _field(C.SEW_CODE[sew], 10, 2) | _field(C.LMUL_CODE[lmul], 12, 2)
    w |= _field(avl, 16, 16)
    return [w]


def setvl_raw(sew_code, lmul_code, avl, htag=0):
    w = common_word(C.CLS_CFG, C.SETVL, htag)
    return [w | _field(sew_code, 10, 2) | _field(lmul_code, 12, 2) | _field(avl, 16, 16)]


def setrm(rm, htag=0, supp=0, irq=0):
    return [common_word(C.CLS_CFG, C.SETRM, htag, supp, irq) | _field(rm, 10, 3)]


def settrap(enables, htag=0, supp=0, irq=0):
    return [common_word(C.CLS_CFG, C.SETTRAP, htag, supp, irq) | _field(enables, 10, 5)]


def cfg_simple(funct, htag=0, supp=0, irq=0):
    return [common_word(C.CLS_CFG, funct, htag, supp, irq)]


def clrtrap(htag=0, supp=0, irq=0):
    return cfg_simple(C.CLRTRAP, htag, supp, irq)


def fence(htag=0, supp=0, irq=0):
    return cfg_simple(C.FENCE, htag, supp, irq)


def getflags(htag=0, supp=0, irq=0):
    return cfg_simple(C.GETFLAGS, htag, supp, irq)


def clrflags(htag=0, supp=0, irq=0):
    return cfg_simple(C.CLRFLAGS, htag, supp, irq)


# --- vector classes -------------------------------------------------------------
def fma(funct, vd, vs1, vs2, fmt=C.FP32, rm=C.RNE, scalar=None, widen=0, htag=0,
        supp=0, irq=0):
    """FMA-class command; scalar (an int bit pattern) selects the vector-scalar form."""
    vscal = 1 if scalar is not None else 0
    w = vector_word(C.CLS_FMA, funct, vd, vs1, vs2, rm, fmt, vscal, widen,
                    htag=htag, supp=supp, irq=irq)
    return [w] + ([scalar & MASK64] if vscal else [])


def reduction(funct, vd, vs1, vs2, fmt=C.FP32, rm=C.RNE, widen=0, htag=0, supp=0, irq=0):
    """Reduction (FMA functions 12 to 15): vd[0] = seed vs1[0] combined with
    the VL elements of the group vs2 (no scalar: VSCALAR is illegal)."""
    return [vector_word(C.CLS_FMA, funct, vd, vs1, vs2, rm, fmt, 0, widen, htag=htag,
                        supp=supp, irq=irq)]


def div(funct, vd, vs1, vs2, fmt=C.FP32, rm=C.RNE, scalar=None, htag=0, supp=0, irq=0):
    vscal = 1 if scalar is not None else 0
    w = vector_word(C.CLS_DIV, funct, vd, vs1, vs2, rm, fmt, vscal, htag=htag,
                    supp=supp, irq=irq)
    return [w] + ([scalar & MASK64] if vscal else [])


def misc(funct, vd, vs1, vs2, fmt=C.FP32, rm=C.RNE, scalar=None, dtype=0, stype=0,
         htag=0, supp=0, irq=0):
    vscal = 1 if (scalar is not None and funct != C.MVVF) else 0
    w = vector_word(C.CLS_MISC, funct, vd, vs1, vs2, rm, fmt, vscal, dtype=dtype,
                    stype=stype, htag=htag, supp=supp, irq=irq)
    return [w] + ([scalar & MASK64] if scalar is not None else [])


def load(vd, base, sew=32, funct=C.LS_UNIT, stride=0, vs2=0, htag=0, supp=0, irq=0):
    """Load; FMT is set to the format matching SEW (FP32 for 32, FP64 for 64, FP16 for 16)."""
    fmt = {64: C.FP64, 32: C.FP32, 16: C.FP16}[sew]
    w = vector_word(C.CLS_LOAD, funct, vd, 0, vs2, 0, fmt, htag=htag, supp=supp, irq=irq)
    frame = [w, base & MASK64]
    if funct == C.LS_STRIDED:
        frame.append(stride & MASK64)
    return frame


def store(vd, base, sew=32, funct=C.LS_UNIT, stride=0, vs2=0, htag=0, supp=0, irq=0):
    fmt = {64: C.FP64, 32: C.FP32, 16: C.FP16}[sew]
    w = vector_word(C.CLS_STORE, funct, vd, 0, vs2, 0, fmt, htag=htag, supp=supp, irq=irq)
    frame = [w, base & MASK64]
    if funct == C.LS_STRIDED:
        frame.append(stride & MASK64)
    return frame


# --- responses ------------------------------------------------------------------
@dataclass(frozen=True)
class Rsp:
    """One 128-bit response beat, decoded."""
    status: int
    flags: int = 0
    cause: int = 0
    htag: int = 0
    elem: int = 0
    seq: int = 0
    result: int = 0
    rsvd: int = 0

    def encode(self):
        return (self.status | (self.flags << 3) | (self.cause << 8) | (self.rsvd << 12)
                | (self.htag << 16) | (self.elem << 32) | (self.seq << 48)
                | (self.result << 64))

    def __str__(self):
        return (f"{C.ST_NAMES[self.status] if self.status < 5 else self.status}"
                f"(seq={self.seq} htag=0x{self.htag:04x} flags=0x{self.flags:02x} "
                f"cause={self.cause} elem={self.elem} result=0x{self.result:x}"
                + (f" rsvd=0x{self.rsvd:x}" if self.rsvd else "") + ")")


def decode_rsp(word):
    return Rsp(status=word & 7, flags=(word >> 3) & 0x1F, cause=(word >> 8) & 0xF,
               rsvd=(word >> 12) & 0xF, htag=(word >> 16) & 0xFFFF,
               elem=(word >> 32) & 0xFFFF, seq=(word >> 48) & 0xFFFF,
               result=(word >> 64) & MASK64)


# --- segmented and fault-only-first accesses -------------------------------------
LS_FMT = {64: C.FP64, 32: C.FP32, 16: C.FP16, 8: 0}  # FMT of a load or store per SEW
NF_LSB, FOF_BIT = 40, 43


def seg_load(vd, base, sew=32, nf=1, funct=C.LS_UNIT, stride=0, fof=0, htag=0, supp=0,
             irq=0):
    """Load with NF fields per segment (NF - 1 in bits 42:40) and the
    fault-only-first bit (43); NF = 1 and fof = 0 give an ordinary load."""
    w = vector_word(C.CLS_LOAD, funct, vd, 0, 0, 0, LS_FMT[sew], htag=htag, supp=supp,
                    irq=irq)
    w |= _field(nf - 1, NF_LSB, 3) | _field(fof, FOF_BIT, 1)
    frame = [w, base & MASK64]
    if funct == C.LS_STRIDED:
        frame.append(stride & MASK64)
    return frame


def seg_store(vd, base, sew=32, nf=1, funct=C.LS_UNIT, stride=0, fof=0, htag=0, supp=0,
              irq=0):
    """Store with NF fields per segment (fof only to build illegal commands)."""
    w = vector_word(C.CLS_STORE, funct, vd, 0, 0, 0, LS_FMT[sew], htag=htag, supp=supp,
                    irq=irq)
    w |= _field(nf - 1, NF_LSB, 3) | _field(fof, FOF_BIT, 1)
    frame = [w, base & MASK64]
    if funct == C.LS_STRIDED:
        frame.append(stride & MASK64)
    return frame


def setvl_any(avl, sew=32, lmul=1, htag=0, supp=0, irq=0):
    """SETVL of any element width, SEW 8 (code 0) included."""
    code = 0 if sew == 8 else C.SEW_CODE[sew]
    w = common_word(C.CLS_CFG, C.SETVL, htag, supp, irq)
    return [w | _field(code, 10, 2) | _field(C.LMUL_CODE[lmul], 12, 2) | _field(avl, 16, 16)]


# --- FDOT4 (FMA function 16) ------------------------------------------------------
FDOT4 = 16
F8A_LSB, F8B_LSB = 44, 45  # FP8 formats of a and b: 0 E4M3, 1 E5M2


def fdot4(vd, vs1, vs2, fa=0, fb=0, rm=C.RNE, scalar=None, htag=0, supp=0, irq=0):
    """FDOT4: vd[i] = vd[i] + sum of four FP8 products of word i of vs1 (or
    the scalar's low four bytes) and of vs2; FMT FP32, F8A and F8B the
    source formats."""
    fr = fma(FDOT4, vd, vs1, vs2, fmt=C.FP32, rm=rm, scalar=scalar, htag=htag, supp=supp,
             irq=irq)
    fr[0] |= _field(fa, F8A_LSB, 1) | _field(fb, F8B_LSB, 1)
    return fr
