"""Traps on a load with a chained FMA and store behind it (the programming
model's trap rules): the load faults on an element in its last beats by
SLVERR, DECERR, an MPU permission check (a forbidden 256-byte hole between
two read-write regions) or a misaligned element (strided, stride not a
multiple of SEW/8: element 1). An FMA that reads the load's destination and
a store of the FMA's destination chain behind it. Expected: TRAP with the
load's cause and the lowest faulting element (model); the FMA and the store
FLUSHED until CLRTRAP; the store never reaches AW or W; the load's and the
FMA's destinations hold their old values (a register dump right after each
trap and the end-of-test dump compared with the model). Precondition, on the
VRF write ports: for the bus and permission faults the load wrote a beat of
its destination before the TRAP response (the restore has work to do); the
FMA's writes before the response are counted in the log."""

import pyuvm

from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
HOLE = 0x0C000  # 256 forbidden bytes
REGIONS = [(0x00000, HOLE - 1, RW), (HOLE + 0x100, 0x3FFFF, RW)]
KINDS = ("SLVERR", "DECERR", "MPU", "MISALIGNED")


@pyuvm.test()
class TestTrapLoadChain(OgvTrapBase):
    def configure(self, cfg):
        cfg.ls_functs = frozenset({C.LS_UNIT, C.LS_STRIDED})

    async def body(self):
        rng = self.cfg.rng("ldchain")
        g = self.g
        bb = g.beat_bytes
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        vd, vf = 8, 16
        n = 0
        for rnd in range(2):
            for kind in KINDS:
                sew = rng.choice((32, 64))
                lmul = rng.choice((4, 8)) if rnd == 0 else rng.choice((2, 4, 8))
                nb = sew // 8
                vlmax = lmul * g.vlen // sew
                nbytes = vlmax * nb
                k = vlmax - 1 - rng.randrange(max(1, vlmax // 4))
                src = 0x4000 + n * 0x800
                kw = {}
                if kind in ("SLVERR", "DECERR"):
                    a = src + k * nb
                    self.set_read_error(a - a % bb, C.RESP_SLVERR if kind == "SLVERR"
                                        else C.RESP_DECERR)
                elif kind == "MPU":
                    src = HOLE - k * nb  # element k is the first in the hole
                else:
                    kw = dict(funct=C.LS_STRIDED, stride=nb + 1)
                st = 0x20000 + n * 0x1000
                htag = 0x100 + n
                await self.send([E.setvl(vlmax, sew, lmul),
                                 E.load(vd, 0x12000 + n * 0x400, sew=sew),  # old values
                                 E.load(vf, 0x16000 + n * 0x400, sew=sew),
                                 E.fence()])
                await self.drain()
                frames = [E.load(vd, src, sew=sew, htag=htag, **kw),  # TRAP
                          E.fma(C.MUL, vf, vd, vd, fmt=C.FP32 if sew == 32 else C.FP64,
                                htag=htag + 0x100),                   # FLUSHED
                          E.store(vf, st, sew=sew, htag=htag + 0x200),  # FLUSHED
                          E.clrtrap()]
                self.watch.clear()
                await self.send(frames)
                await self.drain()
                elem = 1 if kind == "MISALIGNED" else k
                label = f"round {n} ({kind}, SEW {sew}, LMUL {lmul}, element {elem})"
                self.check_not_written(st, nbytes, f"{label}: FLUSHED store")
                t_rsp = self.watch.rsp_cycle(htag)
                ld_w = self.watch.writes_to(set(self.group_slots(vd, lmul)), hi=t_rsp)
                fma_w = self.watch.writes_to(set(self.group_slots(vf, lmul)), hi=t_rsp)
                if kind != "MISALIGNED":
                    self.check_precondition(t_rsp is not None and ld_w,
                                            f"{label}: the load wrote no beat of v{vd} "
                                            f"before its TRAP response")
                self.logger.info(f"{label}: before the TRAP response {len(ld_w)} load and "
                                 f"{len(fma_w)} FMA register-beat writes")
                await self.check_vrf_now(label)
                n += 1
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
