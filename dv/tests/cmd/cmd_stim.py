"""Random command frames for the front-end tests.

Commands are drawn near the legality boundary: most fields legal for the
current configuration, each rule broken now and then, and frames of the wrong
length at a low rate. FMA functions 0 to 16 are drawn (the reductions 12 to
15 with unaligned seed and destination registers, FDOT4 with its FP8 format
bits), loads and stores segmented now and then, and, when the caller asks,
fault-only-first loads (the environment then broadcasts their VL). No FP8
conversion (MISC CVT with F8CVT) is drawn: bits 46 and 47 stay clear on a
MISC command. The generator only needs the configuration to bias the draw;
expected values come from cmd_model.
"""

from cmd_consts import (
    BIT_F8A, BIT_F8B, CLS_CFG, CLS_DIV, CLS_FMA, CLS_LOAD, CLS_MISC, CLS_STORE, FMA_FDOT4,
    FMA_REDUSUM, FP16, FP32, FP64, BF16, LS_INDEXED, LS_STRIDED, LS_UNIT, SETVL,
)
from cmd_model import FrontEndModel

# at SEW 8 no FMT matches (loads and stores do not check it)
FMT_OF_SEW = {64: [FP64], 32: [FP32], 16: [FP16, BF16], 8: [FP64, FP32, FP16, BF16]}


def _reg(rng, grp):
    if rng.random() < 0.85:
        return rng.randrange(0, 32, grp)
    return rng.randrange(32)


def cfg_word(rng, fn=None):
    fn = rng.choice([0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 9]) if fn is None else fn
    w = CLS_CFG | (fn << 4)
    if fn == SETVL:
        sew = rng.choice([1, 2, 3, 1, 2, 3, 0]) if rng.random() < 0.97 else 0
        avl = rng.choice([0, 1, 2, 3, 7, 8, 15, 16, 17, 31, 32, 33, 63, 64, 65, 127, 128,
                          129, 255, 256, 257, 0xFFFF, rng.randrange(1 << 16)])
        w |= (sew << 10) | (rng.randrange(4) << 12) | (avl << 16)
    elif fn == 1:
        w |= rng.choice([0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 5, 6, 7]) << 10
    elif fn == 2:
        w |= rng.randrange(32) << 10
    if rng.random() < 0.04:
        w |= 1 << rng.randrange(10, 48)  # possibly a reserved bit
    return w


def vec_word(rng, model: FrontEndModel, cls, fof_rate=0.0):
    grp = model.lmul
    w = cls
    fn_max = {CLS_FMA: 16, CLS_LOAD: 2, CLS_STORE: 2, CLS_DIV: 2, CLS_MISC: 12}.get(cls, 3)
    fn = rng.randrange(fn_max + 1) if rng.random() < 0.95 else rng.randrange(64)
    if cls == CLS_FMA and rng.random() < 0.25:
        fn = rng.choice([12, 13, 14, 15, FMA_FDOT4])  # second-release functions
    red = cls == CLS_FMA and FMA_REDUSUM <= fn <= FMA_REDUSUM + 3
    widen = 1 if (cls == CLS_FMA and rng.random() < 0.15) or rng.random() < 0.02 else 0
    vscal = 1 if (cls in (CLS_FMA, CLS_DIV, CLS_MISC) and rng.random() < (0.05 if red else 0.3)) \
        or rng.random() < 0.02 else 0
    dgrp = 2 * grp if widen else grp
    vd, vs1, vs2 = _reg(rng, dgrp), _reg(rng, grp), _reg(rng, grp)
    if red and rng.random() < 0.5:
        vd, vs1 = rng.randrange(32), rng.randrange(32)  # single registers
    fof = cls == CLS_LOAD and rng.random() < fof_rate
    if fof and rng.random() < 0.9:
        fn = LS_UNIT
    nf = 0
    if cls in (CLS_LOAD, CLS_STORE) and rng.random() < (0.5 if fof else 0.2):
        # segmented: mostly within 8 registers and below register 32
        top = max(1, 8 // grp) if rng.random() < 0.9 else 8
        nf = rng.randrange(1, top) if top > 1 else rng.randrange(1, 8)
        if rng.random() < 0.9:
            fn = rng.choice([LS_UNIT, LS_STRIDED]) if not fof or rng.random() < 0.1 else LS_UNIT
            span = (nf + 1) * grp
            if span <= 32 and rng.random() < 0.9:
                vd = rng.randrange(0, 32 - span + 1, grp)
        elif fn != LS_INDEXED and rng.random() < 0.5:
            fn = LS_INDEXED
    rm = rng.choice([0, 1, 2, 3, 4, 7, 7]) if rng.random() < 0.95 else rng.choice([5, 6])
    fmt = rng.choice(FMT_OF_SEW[model.sew]) if rng.random() < 0.9 else rng.randrange(4)
    w |= (fn << 4) | (vd << 10) | (vs1 << 15) | (vs2 << 20) | (rm << 25) | (fmt << 28)
    w |= (vscal << 30) | (widen << 31) | (rng.randrange(64) << 34)
    w |= (nf << 40) | (int(fof) << 43)
    if cls == CLS_FMA and fn == FMA_FDOT4:
        w |= (rng.randrange(2) << BIT_F8A) | (rng.randrange(2) << BIT_F8B)
    if rng.random() < 0.03:
        # a reserved bit, or a field used out of place; a fault-only-first
        # load (bit 43) only at the caller's rate, since it holds the decode
        # until its VL is broadcast; never F8CVT or SAT on a MISC command
        bits = [b for b in range(40, 48)
                if not (b == 43 and cls == CLS_LOAD) and not (b >= 46 and cls == CLS_MISC)]
        w |= 1 << rng.choice(bits)
    return w


def frame(rng, model: FrontEndModel, bad_len_rate=0.05, fof_rate=0.0):
    """One frame (list of beats) drawn for the model's current configuration;
    fof_rate is the share of loads drawn fault-only-first."""
    r = rng.random()
    if r < 0.30:
        w = cfg_word(rng)
    elif r < 0.95:
        cls = rng.choice([CLS_FMA] * 6 + [CLS_LOAD] * 2 + [CLS_STORE] * 2 + [CLS_DIV, CLS_MISC])
        w = vec_word(rng, model, cls, fof_rate)
    else:
        w = rng.randrange(6, 16) | (rng.randrange(1 << 60) << 4)
    w |= rng.randrange(1 << 16) << 48  # host tag
    w |= (rng.random() < 0.2) << 32 | (rng.random() < 0.2) << 33
    n = FrontEndModel.scalars_needed(w)
    if rng.random() < bad_len_rate:
        n = rng.choice([x for x in range(5) if x != n])
    beats = [w]
    for i in range(n):
        if field_cls(w) in (CLS_LOAD, CLS_STORE) and i == 0 and rng.random() < 0.95:
            beats.append(rng.randrange(1 << 32))
        elif field_cls(w) in (CLS_LOAD, CLS_STORE) and i == 1 and \
                (w >> 4) & 63 == LS_STRIDED:
            beats.append(rng.randrange(1 << 64))
        else:
            beats.append(rng.randrange(1 << 64))
    return beats


def field_cls(w):
    return w & 15
