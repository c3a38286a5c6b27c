"""Every legality rule of the programming model, one directed command each,
next to a legal neighbour: reserved fields, rounding modes, FMT against SEW,
group alignment of the registers read, VSCALAR and WIDEN rules, the base
address, unknown classes and functions, the MISC rules (VSCALAR, CVT types,
destination group and overlap), DIV, indexed LOAD/STORE, reductions,
FDOT4, segmented and fault-only-first accesses, configuration reserved
bits and values, early and late TLAST."""

import cocotb

from cmd_consts import (BF16, CLS_CFG, CLS_DIV, CLS_FMA, CLS_LOAD, CLS_MISC, CLS_STORE,
                        FP16, FP32, FP64, LMUL_CODE, SETVL, SEW_CODE)
from cmd_env import CmdEnv
from cmd_model import FrontEndModel


def vec(cls, fn, vd=0, vs1=0, vs2=0, rm=0, fmt=FP32, vscal=0, widen=0, extra=0):
    return (cls | (fn << 4) | (vd << 10) | (vs1 << 15) | (vs2 << 20) | (rm << 25)
            | (fmt << 28) | (vscal << 30) | (widen << 31) | extra)


def setvl(sew, lmul, avl):
    return CLS_CFG | (SETVL << 4) | (SEW_CODE[sew] << 10) | (LMUL_CODE[lmul] << 12) | (avl << 16)


A = 0x2000  # a legal base address

# (frame, legal, note); the configuration commands among them are executed
CASES = [
    ([setvl(32, 2, 10)], True, "SEW 32, LMUL 2"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6)], True, "MACC baseline"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, extra=1 << 40)], False, "reserved bit 40"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, extra=1 << 47)], False, "reserved bit 47"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, extra=(1 << 48) | (3 << 32))], True,
     "host tag, SUPP, IRQ"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, rm=5)], False, "RM 5"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, rm=6)], False, "RM 6"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, rm=7)], True, "RM dynamic"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, rm=4)], True, "RM RMM"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, fmt=FP64)], False, "FP64 at SEW 32"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6, fmt=FP16)], False, "FP16 at SEW 32"),
    ([vec(CLS_FMA, 4, vd=3, vs1=2, vs2=6)], False, "VD not aligned"),
    ([vec(CLS_FMA, 4, vd=4, vs1=3, vs2=6)], False, "VS1 not aligned"),
    ([vec(CLS_FMA, 4, vd=4, vs1=3, vs2=6, vscal=1), 0x3F80_0000], True,
     "VS1 not read with VSCALAR"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=7)], False, "VS2 not aligned"),
    ([vec(CLS_FMA, 11, vd=4, vs1=2, vs2=6)], True, "NMSUB"),
    ([vec(CLS_FMA, 17, vd=4, vs1=2, vs2=6)], False, "FMA function 17"),
    ([vec(CLS_FMA, 0, vd=4, vs1=2, vs2=6, widen=1)], False, "WIDEN at SEW 32"),
    ([vec(CLS_FMA, 0, vd=4, vs1=2, vs2=6, vscal=1)], False, "VSCALAR without its beat"),
    ([vec(CLS_FMA, 0, vd=4, vs1=2, vs2=6), 5], False, "scalar beat without VSCALAR"),
    ([vec(CLS_LOAD, 0, vd=2), A], True, "unit-stride load"),
    ([vec(CLS_LOAD, 0, vd=3), A], False, "load VD not aligned"),
    ([vec(CLS_LOAD, 0, vd=2, vs1=1, vs2=1), A], True, "load VS1/VS2 not read"),
    ([vec(CLS_LOAD, 0, vd=2, vscal=1), A], False, "load with VSCALAR"),
    ([vec(CLS_LOAD, 0, vd=2, widen=1), A], False, "load with WIDEN"),
    ([vec(CLS_LOAD, 0, vd=2), A | (1 << 32)], False, "base address bit 32"),
    ([vec(CLS_LOAD, 0, vd=2), A | (1 << 63)], False, "base address bit 63"),
    ([vec(CLS_LOAD, 0, vd=2, fmt=FP64), A], False, "load FMT against SEW"),
    ([vec(CLS_LOAD, 2, vd=2, vs2=4), A], True, "indexed load"),
    ([vec(CLS_LOAD, 2, vd=2, vs2=5), A], False, "indexed VS2 not aligned"),
    ([vec(CLS_LOAD, 1, vd=2), A, (1 << 64) - 8], True, "strided load"),
    ([vec(CLS_LOAD, 1, vd=2), A], False, "strided load without its stride beat"),
    ([vec(CLS_LOAD, 0, vd=2), A, 8], False, "unit-stride load with a stride beat"),
    ([vec(CLS_LOAD, 0, vd=2)], False, "load without its address beat"),
    ([vec(CLS_LOAD, 3, vd=2), A], False, "load function 3"),
    ([vec(CLS_STORE, 0, vd=6), A], True, "unit-stride store"),
    ([vec(CLS_STORE, 0, vd=7), A], False, "store data group not aligned"),
    ([vec(CLS_STORE, 2, vd=6, vs2=4), A], True, "indexed store"),
    ([vec(CLS_STORE, 2, vd=6, vs2=3), A], False, "indexed store VS2 not aligned"),
    ([vec(CLS_STORE, 1, vd=6), A, 64], True, "strided store"),
    ([vec(CLS_DIV, 0, vd=4, vs1=2, vs2=6)], True, "DIV"),
    ([vec(CLS_DIV, 1, vd=4, vs1=2, vs2=6)], True, "RDIV"),
    ([vec(CLS_DIV, 2, vd=4, vs2=6)], True, "SQRT"),
    ([vec(CLS_DIV, 0, vd=4, vs2=6, vscal=1), 1], True, "DIV vector-scalar"),
    ([vec(CLS_DIV, 2, vd=4, vs2=6, vscal=1), 1], False, "SQRT with VSCALAR"),
    ([vec(CLS_DIV, 0, vd=4, vs1=2, vs2=6, widen=1)], False, "DIV with WIDEN"),
    ([vec(CLS_DIV, 3, vd=4, vs1=2, vs2=6)], False, "DIV function 3"),
    ([vec(CLS_MISC, 9, vd=4), 1], True, "MVVF"),
    ([vec(CLS_MISC, 9, vd=4)], False, "MVVF without its scalar beat"),
    ([vec(CLS_MISC, 6, vd=4, vs1=2, vs2=6)], True, "FLT"),
    ([vec(CLS_MISC, 6, vd=4, vs1=3, vs2=6)], False, "FLT VS1 not aligned"),
    ([vec(CLS_MISC, 8, vd=4, vs2=6, vscal=1), 1], False, "CLASS with VSCALAR"),
    ([vec(CLS_MISC, 11, vd=5, vs2=6)], True, "MVFS (VD not written, not checked)"),
    ([vec(CLS_MISC, 13, vd=4, vs2=6)], False, "MISC function 13"),
    ([vec(CLS_MISC, 12, vd=4, vs2=6)], False, "CVT STYPE FP64 at SEW 32"),
    ([vec(CLS_MISC, 12, vd=4, vs2=0, fmt=FP64, extra=(1 << 37))], True,
     "CVT FP32 to FP64 (FMT not checked)"),
    ([vec(CLS_MISC, 12, vd=2, vs2=0, extra=(1 << 37))], False,
     "CVT FP32 to FP64, VD not aligned to 4"),
    ([vec(CLS_MISC, 12, vd=4, vs2=6, extra=(1 << 37))], False,
     "CVT FP32 to FP64, groups overlap"),
    ([vec(CLS_MISC, 12, vd=4, vs2=6, extra=(1 << 37) | (4 << 34))], True,
     "CVT FP32 to int32, groups overlap with equal widths"),
    ([vec(CLS_MISC, 12, vd=4, vs2=6, extra=(4 << 37) | (6 << 34))], False,
     "CVT int32 to int64"),
    ([vec(6, 0)], False, "class 6"),
    ([vec(15, 0)], False, "class 15"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=6), 1, 2, 3, 4], False, "five-beat frame"),
    ([CLS_CFG | (7 << 4)], False, "configuration function 7"),
    ([CLS_CFG | (1 << 4) | (4 << 10)], True, "SETRM RMM"),
    ([CLS_CFG | (1 << 4) | (5 << 10)], False, "SETRM 5"),
    ([CLS_CFG | (1 << 4) | (7 << 10)], False, "SETRM dynamic"),
    ([CLS_CFG | (1 << 4) | (1 << 13)], False, "SETRM bit 13"),
    ([CLS_CFG | (2 << 4) | (0x1F << 10)], True, "SETTRAP all"),
    ([CLS_CFG | (2 << 4) | (1 << 15)], False, "SETTRAP bit 15"),
    ([CLS_CFG | (3 << 4) | (1 << 10)], False, "CLRTRAP bit 10"),
    ([CLS_CFG | (4 << 4) | (1 << 31)], False, "FENCE bit 31"),
    ([CLS_CFG | (5 << 4) | (1 << 34)], False, "GETFLAGS bit 34"),
    ([CLS_CFG | (6 << 4) | (1 << 47)], False, "CLRFLAGS bit 47"),
    ([CLS_CFG | (6 << 4) | (0xFFFF << 48) | (3 << 32)], True, "CLRFLAGS host tag"),
    ([CLS_CFG | (5 << 4), 0], False, "GETFLAGS with a beat"),
    ([setvl(32, 2, 10) & ~(3 << 10)], True, "SETVL SEW 8 (loads, stores and FP8 only)"),
    ([setvl(32, 2, 10) | (1 << 14)], False, "SETVL bit 14"),
    ([setvl(32, 2, 10) | (1 << 15)], False, "SETVL bit 15"),
    ([setvl(16, 2, 20)], True, "SEW 16, LMUL 2"),
    ([vec(CLS_FMA, 4, vd=4, vs1=2, vs2=0, fmt=FP16, widen=1)], True, "widening MACC"),
    ([vec(CLS_FMA, 7, vd=4, vs1=2, vs2=0, fmt=BF16, widen=1)], True, "widening NMSAC BF16"),
    ([vec(CLS_FMA, 8, vd=4, vs1=2, vs2=0, fmt=FP16, widen=1)], False, "widening MADD"),
    ([vec(CLS_FMA, 0, vd=2, vs1=0, vs2=6, fmt=FP16, widen=1)], False,
     "widening VD not aligned to 2 x LMUL"),
    ([vec(CLS_FMA, 0, vd=4, vs1=0, vs2=6, fmt=FP16, widen=1)], False,
     "widening VS2 overlaps VD"),
    ([vec(CLS_FMA, 0, vd=4, vs1=4, vs2=0, fmt=FP16, widen=1)], False,
     "widening VS1 overlaps VD"),
    ([vec(CLS_FMA, 0, vd=4, vs1=4, vs2=0, fmt=FP16, widen=1, vscal=1), 0x3C00], True,
     "widening VS1 not read"),
    ([setvl(16, 4, 20)], True, "SEW 16, LMUL 4"),
    ([vec(CLS_FMA, 3, vd=8, vs1=0, vs2=4, fmt=FP16, widen=1)], True, "widening MUL LMUL 4"),
    ([setvl(16, 8, 20)], True, "SEW 16, LMUL 8"),
    ([vec(CLS_FMA, 3, vd=16, vs1=0, vs2=8, fmt=FP16, widen=1)], False, "widening LMUL 8"),
    ([vec(CLS_FMA, 3, vd=16, vs1=0, vs2=8, fmt=FP16)], True, "MUL LMUL 8"),
    ([setvl(64, 1, 3)], True, "SEW 64"),
    ([vec(CLS_FMA, 3, vd=1, vs1=3, vs2=5, fmt=FP64)], True, "FP64 any register"),
    ([vec(CLS_FMA, 3, vd=1, vs1=3, vs2=5, fmt=BF16)], False, "BF16 at SEW 64"),
    # segmented and fault-only-first accesses (NF - 1 in bits 42:40, FOF bit 43)
    ([setvl(32, 2, 10)], True, "SEW 32, LMUL 2"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(3 << 40)), A], True, "segmented load NF 4, LMUL 2"),
    ([vec(CLS_STORE, 1, vd=8, extra=(1 << 40)), A, 24], True, "strided segmented store NF 2"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(4 << 40)), A], False, "NF 5 x LMUL 2 above 8"),
    ([vec(CLS_LOAD, 0, vd=30, extra=(1 << 40)), A], False, "VD + NF x LMUL above 32"),
    ([vec(CLS_LOAD, 0, vd=28, extra=(1 << 40)), A], True, "VD + NF x LMUL = 32"),
    ([vec(CLS_LOAD, 2, vd=0, vs2=4, extra=(1 << 40)), A], False, "indexed with NF 2"),
    ([vec(CLS_LOAD, 0, vd=2, extra=(7 << 40) | (1 << 43)), A], False,
     "fault-only-first NF 8 x LMUL 2"),
    ([vec(CLS_STORE, 0, vd=2, extra=(1 << 43)), A], False, "fault-only-first store"),
    ([vec(CLS_LOAD, 1, vd=2, extra=(1 << 43)), A, 8], False, "fault-only-first strided"),
    ([vec(CLS_LOAD, 0, vd=2, extra=(1 << 44)), A], False, "LOAD bit 44"),
    ([vec(CLS_FMA, 3, vd=2, vs1=4, vs2=6, extra=(1 << 40))], False, "FMA bit 40"),
    ([setvl(8, 1, 64)], True, "SEW 8"),
    ([vec(CLS_LOAD, 0, vd=1, fmt=0), A], True, "SEW 8 load, FMT not checked"),
    ([vec(CLS_STORE, 1, vd=3, fmt=2, extra=(7 << 40)), A, 8], True,
     "SEW 8 strided segmented store NF 8"),
    ([vec(CLS_FMA, 3, vd=1, vs1=3, vs2=5, fmt=FP16)], False, "FMA at SEW 8"),
    ([setvl(32, 8, 64)], True, "SEW 32, LMUL 8"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(1 << 40)), A], False, "NF 2 x LMUL 8"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(7 << 40)), A], False, "NF 8 x LMUL 8"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(7 << 40) | (1 << 43)), A], False,
     "fault-only-first NF 8 x LMUL 8"),
    ([vec(CLS_STORE, 1, vd=8, extra=(3 << 40)), A, 64], False, "strided store NF 4 x LMUL 8"),
    ([setvl(32, 4, 64)], True, "SEW 32, LMUL 4"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(1 << 40)), A], True, "NF 2 x LMUL 4"),
    ([vec(CLS_LOAD, 0, vd=0, extra=(3 << 40)), A], False, "NF 4 x LMUL 4"),
    ([vec(CLS_LOAD, 0, vd=28, extra=(1 << 40)), A], False, "NF 2 x LMUL 4 from v28"),
    # reductions (FMA 12 to 15) and FDOT4 (FMA 16)
    ([setvl(32, 2, 10)], True, "SEW 32, LMUL 2"),
    ([vec(CLS_FMA, 12, vd=3, vs1=5, vs2=6)], True, "REDUSUM, vd and vs1 unaligned"),
    ([vec(CLS_FMA, 13, vd=6, vs1=6, vs2=6)], True, "REDOSUM, vd overlaps the sources"),
    ([vec(CLS_FMA, 14, vd=1, vs1=1, vs2=4, rm=7)], True, "REDMAX"),
    ([vec(CLS_FMA, 15, vd=31, vs1=0, vs2=30)], True, "REDMIN"),
    ([vec(CLS_FMA, 12, vd=3, vs1=5, vs2=7)], False, "REDUSUM vs2 not aligned"),
    ([vec(CLS_FMA, 13, vd=3, vs2=6, vscal=1), 5], False, "REDOSUM with VSCALAR"),
    ([vec(CLS_FMA, 14, vd=3, vs1=5, vs2=6, fmt=FP64)], False, "REDMAX FP64 at SEW 32"),
    ([vec(CLS_FMA, 12, vd=3, vs1=5, vs2=6, widen=1)], False, "widening REDUSUM at SEW 32"),
    ([vec(CLS_FMA, 12, vd=3, vs1=5, vs2=6, extra=1 << 40)], False, "REDUSUM bit 40"),
    ([vec(CLS_FMA, 12, vd=3, vs1=5, vs2=6, extra=1 << 44)], False, "REDUSUM with F8A"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=6)], True, "FDOT4 E4M3 x E4M3"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=6, extra=3 << 44)], True, "FDOT4 E5M2 x E5M2"),
    ([vec(CLS_FMA, 16, vd=2, vs1=3, vs2=6, vscal=1, extra=1 << 45), 0x3840_3C38],
     True, "FDOT4 vector-scalar, VS1 not read"),
    ([vec(CLS_FMA, 16, vd=3, vs1=4, vs2=6)], False, "FDOT4 VD not aligned"),
    ([vec(CLS_FMA, 16, vd=2, vs1=5, vs2=6)], False, "FDOT4 VS1 not aligned"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=7)], False, "FDOT4 VS2 not aligned"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=6, extra=1 << 46)], False, "FDOT4 bit 46"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=6, extra=1 << 47)], False, "FDOT4 bit 47"),
    ([vec(CLS_FMA, 16, vd=2, vs1=4, vs2=6, extra=1 << 43)], False, "FDOT4 bit 43"),
    ([vec(CLS_FMA, 16, vd=4, vs1=0, vs2=8, widen=1)], False, "FDOT4 with WIDEN"),
    ([vec(CLS_FMA, 3, vd=2, vs1=4, vs2=6, extra=1 << 44)], False, "MUL with F8A"),
    ([setvl(16, 4, 40)], True, "SEW 16, LMUL 4"),
    ([vec(CLS_FMA, 12, vd=5, vs1=7, vs2=4, fmt=FP16, widen=1)], True, "widening REDUSUM"),
    ([vec(CLS_FMA, 13, vd=4, vs1=4, vs2=4, fmt=BF16, widen=1)], True,
     "widening REDOSUM BF16, vd overlaps"),
    ([vec(CLS_FMA, 14, vd=5, vs1=7, vs2=4, fmt=FP16, widen=1)], False, "widening REDMAX"),
    ([vec(CLS_FMA, 15, vd=5, vs1=7, vs2=4, fmt=FP16)], True, "REDMIN FP16"),
    ([vec(CLS_FMA, 16, vd=4, vs1=8, vs2=12, fmt=FP16)], False, "FDOT4 FMT FP16"),
    ([vec(CLS_FMA, 16, vd=4, vs1=8, vs2=12)], False, "FDOT4 at SEW 16"),
    ([setvl(16, 8, 40)], True, "SEW 16, LMUL 8"),
    ([vec(CLS_FMA, 12, vd=5, vs1=7, vs2=8, fmt=FP16, widen=1)], False,
     "widening REDUSUM LMUL 8"),
    ([setvl(64, 1, 3)], True, "SEW 64, LMUL 1"),
    ([vec(CLS_FMA, 16, vd=4, vs1=8, vs2=12, fmt=FP64)], False, "FDOT4 at SEW 64"),
    ([vec(CLS_FMA, 12, vd=4, vs1=8, vs2=12, fmt=FP64)], True, "REDUSUM FP64"),
    ([setvl(8, 1, 64)], True, "SEW 8"),
    ([vec(CLS_FMA, 12, vd=4, vs1=8, vs2=12, fmt=FP64)], False, "REDUSUM at SEW 8"),
    ([vec(CLS_FMA, 16, vd=4, vs1=8, vs2=12)], False, "FDOT4 at SEW 8"),
    ([setvl(32, 2, 10)], True, "SEW 32, LMUL 2"),
    # last: a legal fault-only-first load holds the decode of the vector
    # commands behind it until commit broadcasts its VL (test_cmd_fof)
    ([vec(CLS_LOAD, 0, vd=2, extra=(1 << 43)), A], True, "fault-only-first load"),
]


@cocotb.test()
async def cmd_legality(dut):
    env = CmdEnv(dut, seed=16)
    env.valid_prob, env.ready_prob = 0.9, 0.8
    # commit's VL broadcast after a fault-only-first load that was issued,
    # so that a load decoded legal against the model does not stop the run
    env.fof_auto = True
    await env.start()
    # The intended verdict of each case is typed in; the model must agree
    # with it, and the design with the model.
    probe = FrontEndModel(env.model.vlen, env.model.beat_bits // 64)
    wrong = []
    for beats, legal, note in CASES:
        exp = probe.decode(beats)
        if (exp["pre_status"] == 0) != legal:
            wrong.append(note)
        env.send(beats)
    assert not wrong, f"model disagrees with the intended verdict: {wrong}"
    await env.drain()
    env.finish("cmd_legality")
