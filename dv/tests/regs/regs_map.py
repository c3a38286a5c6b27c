"""Register map of the specification (doc/registers.rst), typed for the tests."""

ID = 0x000
VERSION = 0x004
CFG0 = 0x008
CFG1 = 0x00C
CTRL = 0x010
STATUS = 0x014
IRQ_EN = 0x018
IRQ_STATUS = 0x01C
WDOG_LIMIT = 0x020
AXI_TIMEOUT = 0x024
AXI_ATTR = 0x028
CG_CTRL = 0x038
PERF_CYCLES = 0x040
PERF_CMDS = 0x044
PERF_FMA = 0x048
PERF_RBEATS = 0x04C
PERF_STALL = 0x050
MPU_BASE0 = 0x100  # region i: BASE +16i, LIMIT +16i+4, ATTR +16i+8
SAF_SYND = 0x200
SAF_FIRST = 0x204
SAF_LEVEL = 0x208
SAF_INJECT = 0x20C
SAF_CNT0 = 0x240  # source i at +4i
SAF_RCNT0 = 0x2C0  # residue block b at +4b
NRBLK = 12  # residue block codes
LC_CTRL = 0x280
LC_STATUS = 0x284
LC_PASSCNT = 0x288
LC_RESULT = 0x28C
IRQ_DONE, IRQ_FAULT = 1, 2  # IRQ_EN and IRQ_STATUS bits
LC_BUSY, LC_DONE = 1, 2  # LC_STATUS bits

ID_VALUE = 0x4F47_5646  # "OGVF"
VERSION_VALUE = 0x0002_0000

# fault sources (syndrome bit, counter index)
SRC_RESIDUE, SRC_ECC_CE, SRC_ECC_UE, SRC_WATCHDOG, SRC_AXI_TMO, SRC_LANE_CMP = range(6)
SRC_LEVEL = {SRC_RESIDUE: 2, SRC_ECC_CE: 1, SRC_ECC_UE: 2, SRC_WATCHDOG: 3,
             SRC_AXI_TMO: 3, SRC_LANE_CMP: 2}

# the two shipped configurations (architecture, configurations table)
CONFIGS = {
    0: dict(nlanes=4, nfma=2, vlen=512, cmdq=16, cq=16, nrd=16, nwr=8, nmpu=8),
    1: dict(nlanes=1, nfma=1, vlen=128, cmdq=4, cq=4, nrd=4, nwr=2, nmpu=2),
}
