"""Encodings of the programming model used by the front-end tests.

Typed in from the programming model chapter of the specification.
"""

CLS_CFG, CLS_FMA, CLS_DIV, CLS_MISC, CLS_LOAD, CLS_STORE = range(6)
SETVL, SETRM, SETTRAP, CLRTRAP, FENCE, GETFLAGS, CLRFLAGS = range(7)
FMA_NMSAC, FMA_NMSUB = 7, 11
# reductions (programming model, Reductions) and the four-way dot product
FMA_REDUSUM, FMA_REDOSUM, FMA_REDMAX, FMA_REDMIN, FMA_FDOT4 = 12, 13, 14, 15, 16
MISC_FLE, MISC_MVVF, MISC_MVFS, MISC_CVT = 7, 9, 11, 12
DIV_SQRT = 2
LS_UNIT, LS_STRIDED, LS_INDEXED = range(3)
FP64, FP32, FP16, BF16 = range(4)
RM_DYN = 7
# FP8 fields of the command word (programming model, Command word)
BIT_F8A, BIT_F8B, BIT_F8CVT, BIT_SAT = 44, 45, 46, 47

UNIT_NONE, UNIT_FMA, UNIT_DIV, UNIT_MISC, UNIT_LOAD, UNIT_STORE = range(6)
ST_OK, ST_TRAP, ST_MCHECK, ST_FLUSHED, ST_BUS_ERROR = range(5)
CAUSE_NONE, CAUSE_ILLEGAL = 0, 1
CAUSE_WATCHDOG = 12

SEW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
SEW_OF_CODE = {0: 8, 1: 16, 2: 32, 3: 64}
LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3}
LMUL_OF_CODE = {0: 1, 1: 2, 2: 4, 3: 8}
FMT_WIDTH = {FP64: 64, FP32: 32, FP16: 16, BF16: 16}
# MISC CVT element types: 0 FP64, 1 FP32, 2 FP16, 3 BF16, 4 int32, 5 uint32,
# 6 int64, 7 uint64 (width in bits; types 4 and above are integers)
TYPE_WIDTH = {0: 64, 1: 32, 2: 16, 3: 16, 4: 32, 5: 32, 6: 64, 7: 64}
TYPE_I32 = 4

# Shipped configurations: (VLEN, lanes, command queue entries)
CONFIGS = {0: (512, 4, 16), 1: (128, 1, 4)}


def field(word, lsb, w):
    return (word >> lsb) & ((1 << w) - 1)
