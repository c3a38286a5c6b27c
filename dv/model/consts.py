"""Field positions and encodings of the programming model (command and response words).

The values mirror the programming model chapter of the specification; they are
typed in from its tables, not read from the RTL package.
"""

# Command classes
CLS_CFG, CLS_FMA, CLS_DIV, CLS_MISC, CLS_LOAD, CLS_STORE = range(6)

# Configuration functions
SETVL, SETRM, SETTRAP, CLRTRAP, FENCE, GETFLAGS, CLRFLAGS = range(7)

# FMA functions
(ADD, SUB, RSUB, MUL, MACC, NMACC, MSAC, NMSAC, MADD, NMADD, MSUB, NMSUB) = range(12)
FMA_NAMES = ["ADD", "SUB", "RSUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC",
             "MADD", "NMADD", "MSUB", "NMSUB"]

# DIV functions
DIV, RDIV, SQRT = range(3)

# MISC functions
(MIN, MAX, SGNJ, SGNJN, SGNJX, FEQ, FLT, FLE, CLASS, MVVF, MVVV, MVFS, CVT) = range(13)

# Load/store functions
LS_UNIT, LS_STRIDED, LS_INDEXED = range(3)

# Rounding modes (command RM field)
RNE, RTZ, RDN, RUP, RMM = range(5)
RM_DYN = 7
RM_NAMES = ["RNE", "RTZ", "RDN", "RUP", "RMM"]

# FP formats (command FMT field)
FP64, FP32, FP16, BF16 = range(4)
FMT_NAMES = ["FP64", "FP32", "FP16", "BF16"]
FMT_WIDTH = {FP64: 64, FP32: 32, FP16: 16, BF16: 16}

# Element types (DTYPE/STYPE)
T_FP64, T_FP32, T_FP16, T_BF16, T_I32, T_U32, T_I64, T_U64 = range(8)
TYPE_WIDTH = {T_FP64: 64, T_FP32: 32, T_FP16: 16, T_BF16: 16,
              T_I32: 32, T_U32: 32, T_I64: 64, T_U64: 64}

# SETVL SEW and LMUL encodings
SEW_ENC = {1: 16, 2: 32, 3: 64}
SEW_CODE = {16: 1, 32: 2, 64: 3}
LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3}

# Flags: bit positions of {NV, DZ, OF, UF, NX} in bits 4:0
NX, UF, OF, DZ, NV = 1, 2, 4, 8, 16

# Response status
ST_OK, ST_TRAP, ST_MCHECK, ST_FLUSHED, ST_BUS_ERROR = range(5)
ST_NAMES = ["OK", "TRAP", "MCHECK", "FLUSHED", "BUS_ERROR"]

# Causes
(C_NONE, C_ILLEGAL, C_FP, C_LOAD_PERM, C_STORE_PERM, C_MISALIGNED, C_LOAD_SLVERR,
 C_LOAD_DECERR, C_STORE_SLVERR, C_STORE_DECERR, C_ECC_UE, C_RESIDUE, C_WATCHDOG,
 C_AXI_TIMEOUT, C_LANE_CMP) = range(15)

# AXI responses
RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = range(4)

# Register map (AXI4-Lite byte addresses) and identification values
REG_ID = 0x000
REG_VERSION = 0x004
REG_CFG0 = 0x008
REG_CFG1 = 0x00C
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_IRQ_EN = 0x018
REG_IRQ_STATUS = 0x01C
REG_MPU_BASE0 = 0x100
MPU_STRIDE = 16
OGV_ID = 0x4F475646
OGV_VERSION = 0x00010000
REG_WDOG_LIMIT = 0x020
REG_AXI_TIMEOUT = 0x024
REG_SAF_SYND = 0x200
REG_SAF_FIRST = 0x204
REG_SAF_LEVEL = 0x208
REG_SAF_INJECT = 0x20C
REG_SAF_CNT0 = 0x240
REG_SAF_RCNT0 = 0x2C0  # residue block b at +4*b
MPU_LIMIT_OFF, MPU_ATTR_OFF = 4, 8
MPU_EN, MPU_RD, MPU_WR = 1, 2, 4
CTRL_SHADOW_APPLY = 1
# STATUS bits
(STAT_IDLE, STAT_TRAPPED, STAT_SHADOW_PEND, STAT_WATCHDOG, STAT_AXI_TIMEOUT, STAT_ECC_CE,
 STAT_ECC_UE) = (1, 2, 4, 8, 16, 32, 64)
IRQ_DONE, IRQ_FAULT = 1, 2

# Fault sources (SAF_SYND bits, SAF_CNT index, SAF_FIRST.SRC) and their levels
FS_RESIDUE, FS_ECC_CE, FS_ECC_UE, FS_WATCHDOG, FS_AXI_TMO, FS_LANE_CMP = range(6)
FS_LEVEL = {FS_RESIDUE: 2, FS_ECC_CE: 1, FS_ECC_UE: 2, FS_WATCHDOG: 3, FS_AXI_TMO: 3,
            FS_LANE_CMP: 2}
# SAF_INJECT fields
INJ_ARM = 1
INJ_RESIDUE, INJ_ECC_SINGLE, INJ_ECC_DOUBLE, INJ_LANE_DATA = range(4)
# Lane-compare diagnostic
REG_LC_CTRL = 0x280
REG_LC_STATUS = 0x284
LC_ARM = 1
LC_BUSY, LC_DONE, LC_MISMATCH, LC_NOT_DIAG = 1, 2, 4, 8
SAF_FIRST_VALID = 1 << 31
SAF_PIPE_LSB, SAF_LANE_LSB, SAF_BLOCK_LSB, SAF_SUB_LSB = 4, 8, 12, 16  # SAF_INJECT, SAF_FIRST
# Residue block codes (SAF_INJECT.BLOCK, SAF_FIRST.BLOCK, SAF_RCNT index)
(BLK_FORMAT, BLK_ALIGN, BLK_MUL, BLK_ADD, BLK_NORM, BLK_ROUND, BLK_DIV, BLK_CVT, BLK_ALIGN2,
 BLK_LZA, BLK_CVT_NORM, BLK_CVT_INT) = range(12)
NRBLK = 12
BLK_FMA = (BLK_FORMAT, BLK_ALIGN, BLK_ALIGN2, BLK_MUL, BLK_ADD, BLK_LZA, BLK_NORM, BLK_ROUND)
