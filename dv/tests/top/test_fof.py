"""Fault-only-first loads (programming model, Fault-only-first loads), NF 1
to 8, SEW 8 to 64:

1. A fault on a later segment trims: an MPU permission fault (the trim is at
   the lowest element of the first bus beat holding a byte not permitted,
   so elements that share that beat are trimmed too), SLVERR and DECERR;
   no trap, the OK response carries the new VL in RESULT, the elements at
   and above it keep their old values in every field group.
2. The VL seen by the next SETVL-free commands: an FMA, an ordinary store, a
   strided store, a MISC move, a segmented store and a second
   fault-only-first load with no fault (RESULT = the trimmed VL) all run on
   the trimmed VL; SETVL sets it again.
3. A fault on segment 0 traps as any load (cause, ELEM), the destination
   keeps its old value and VL is unchanged after CLRTRAP.
4. No fault: RESULT is the VL in effect; VL = 0: RESULT 0; a suppressed OK
   still trims VL.
5. A trap of an older command (an FP trap of an FMA) flushes a trimming
   load: VL stays the one before it.
6. An AXI read timeout during a fault-only-first load stays a machine check
   (MCHECK, cause AXI_TIMEOUT), VL unchanged.

Every RESULT and trap is worked out here from the addresses and checked
against the model (which checks the design); the register file is compared
with the model after each part."""

import pyuvm

from env.ogv_fault_mon import OgvFaultMon
from env.ogv_seg_base import OgvSegBase
from model import consts as C
from model import encode as E

RW = C.MPU_EN | C.MPU_RD | C.MPU_WR
FB = 0x1FFF4  # the first byte not permitted, inside a bus beat in both configurations
REGIONS = [(0x00000, FB - 1, RW), (0x21000, 0x3FFFF, RW)]
TMO = 300
SLOW = 1500


@pyuvm.test()
class TestFof(OgvSegBase):
    def configure(self, cfg):
        super().configure(cfg)
        cfg.rd_latency = 6
        cfg.rd_jitter = 16

    def check_results(self, frames, want, label):
        """want: host tag -> (status, result or cause, elem or None)."""
        got = {r.htag: r for r in self.predict(frames) if r is not None and r.htag in want}
        for htag, (status, val, elem) in want.items():
            r = got.get(htag)
            ok = r is not None and r.status == status and (
                r.result == val if status == C.ST_OK else (r.cause, r.elem) == (val, elem))
            self.expect(ok, f"{label} 0x{htag:x}: model gives {r}, worked out "
                            f"{(status, val, elem)}")

    def trim_of(self, base, first_bad, nb, nf):
        """Segment of the lowest element of the bus beat holding first_bad."""
        bb = self.g.beat_bytes
        beat = first_bad - first_bad % bb
        return (max(0, beat - base) // nb) // nf

    async def body(self):
        rng = self.cfg.rng("fof")
        g = self.g
        bb = g.beat_bytes
        await self.mpu_write(REGIONS)
        await self.shadow_apply()
        self.sb.model.mpu = self.mpu_model_regions(REGIONS)
        await self.send(self.preload_frames())
        area = 0x2000
        # ---- 1 and 2: trims at a later segment, then SETVL-free commands
        for k in range(21):
            nf = 1 + k % 8
            sew = (8, 16, 32, 64)[k % 4]
            nb = sew // 8
            lmul = rng.choice(self.lmuls_for(nf))
            vd = rng.choice(self.vds_for(nf, lmul))
            vl = self.vlmax(sew, lmul)
            nbytes = vl * nf * nb
            kind = ("mpu", "slverr", "decerr")[k % 3]
            if kind == "mpu":
                # the bus beat holding the first byte not permitted starts
                # inside segment j > 0: the trim is at j
                seg_b = nf * nb
                fbeat = FB - FB % bb
                for _ in range(50):
                    j = rng.randrange(1, vl)
                    base = fbeat - j * seg_b - rng.randrange(seg_b)
                    if base + nbytes > FB:
                        break
                trim = self.trim_of(base, FB, nb, nf)
            else:
                base = area + rng.randrange(bb)
                area += 0x1000
                off = base % bb
                nbus = (off + nbytes - 1) // bb + 1
                kmin = -(-(off + nf * nb) // bb)  # a beat from segment 1 on
                kb = rng.randrange(kmin, nbus)
                beat = base - off + kb * bb
                self.set_read_error(beat, C.RESP_SLVERR if kind == "slverr"
                                    else C.RESP_DECERR)
                trim = self.trim_of(base, beat, nb, nf)
            self.expect(0 < trim < vl, f"case {k}: trim {trim} of VL {vl}")
            h = 0x800 + 0x10 * k
            frames = [self.setvl(vl, sew, lmul),
                      self.seg_load(vd, base, sew, nf, fof=1, htag=h)]
            want = {h: (C.ST_OK, trim, None)}
            # SETVL-free commands on the trimmed VL
            spare = [r for r in range(0, 32, lmul) if r + lmul <= 32
                     and not set(range(r, r + lmul)) & set(range(vd, vd + nf * lmul))]
            dst = 0x14000 + 0x400 * k + rng.randrange(bb)
            frames.append(E.seg_store(vd, dst, sew=sew, nf=1, htag=h + 1))
            frames.append(E.seg_store(vd, 0x1C000 + 0x200 * k, sew=sew, nf=1,
                                      funct=C.LS_STRIDED, stride=-2 * nb, htag=h + 2))
            if nf > 1:
                frames.append(self.seg_store(vd, 0x18000 + 0x400 * k + 1, sew, nf,
                                             htag=h + 3))
            if sew in (16, 32, 64) and spare:
                fmt = {16: C.FP16, 32: C.FP32, 64: C.FP64}[sew]
                frames.append(E.fma(C.ADD, spare[0], vd, vd, fmt=fmt, htag=h + 4))
                frames.append(E.misc(C.MVVV, spare[-1], 0, vd, fmt=fmt, htag=h + 5))
            frames.append(self.seg_load(vd, 0x30000 + 0x100 * k, sew, nf, fof=1, htag=h + 6))
            want[h + 6] = (C.ST_OK, trim, None)
            frames.append(self.setvl(vl, sew, lmul, htag=h + 7))
            want[h + 7] = (C.ST_OK, vl, None)
            self.check_results(frames, want, f"trim {kind} NF {nf} SEW {sew}")
            await self.send(frames)
            if k % 4 == 3:
                await self.drain()
                await self.check_vrf_now(f"after trim case {k}")
        # ---- 3: a fault on segment 0 traps; VL unchanged after CLRTRAP
        for k, (sew, nf, kind) in enumerate(((32, 1, "mpu"), (16, 4, "slverr"),
                                             (8, 8, "decerr"), (64, 2, "mpu"))):
            nb = sew // 8
            h = 0x900 + 0x10 * k
            vl = min(6, self.vlmax(sew, 1))
            if kind == "mpu":
                base = FB - 1 if k == 0 else FB + 0x80
                cause, elem = C.C_LOAD_PERM, 0
            else:
                base = area + 3
                area += 0x1000
                self.set_read_error(base - base % bb, C.RESP_SLVERR if kind == "slverr"
                                    else C.RESP_DECERR)
                cause = C.C_LOAD_SLVERR if kind == "slverr" else C.C_LOAD_DECERR
                elem = 0
            frames = [self.setvl(vl, sew, 1),
                      self.seg_load(8, base, sew, nf, fof=1, htag=h),
                      E.store(16, 0x1F000, sew=32),           # FLUSHED
                      E.clrtrap(),
                      E.seg_store(8, 0x1E000 + 0x100 * k, sew=sew, nf=1, htag=h + 1),
                      self.seg_load(8, 0x1000, sew, nf, fof=1, htag=h + 2)]
            self.check_results(frames, {h: (C.ST_TRAP, cause, elem),
                                        h + 2: (C.ST_OK, vl, None)},
                               f"segment-0 {kind} NF {nf} SEW {sew}")
            await self.send(frames)
            await self.drain()
            await self.check_vrf_now(f"after segment-0 fault {k}")
        # segment 0 is in the first faulting beat, but the first byte not
        # permitted is in element 2: a trap at its segment (1)
        frames = [self.setvl(16, 32, 2), self.seg_load(8, FB - 8, 32, 2, fof=1, htag=0x980)]
        self.check_results(frames, {0x980: (C.ST_TRAP, C.C_LOAD_PERM, 1)},
                           "first beat faulting, later element")
        await self.send(frames + [E.clrtrap()])
        # ---- 4: no fault, VL = 0, suppressed OK
        base = FB - FB % bb - 12  # elements 3 and up share the beat of FB
        frames = [self.setvl(5, 16, 1), self.seg_load(4, 0x31001, 16, 3, fof=1, htag=0xA00),
                  self.setvl(0, 32, 1), self.seg_load(4, FB, 32, 2, fof=1, htag=0xA01),
                  self.setvl(16, 32, 2),  # VL 16 (8 in the safety-monitor configuration)
                  self.seg_load(4, base, 32, 1, fof=1, supp=1, htag=0xA02),
                  E.store(4, 0x1D000, sew=32, htag=0xA03),
                  self.seg_load(4, 0x31000, 32, 1, fof=1, htag=0xA04)]
        self.check_results(frames, {0xA00: (C.ST_OK, 5, None), 0xA01: (C.ST_OK, 0, None),
                                    0xA04: (C.ST_OK, 3, None)},
                           "no fault / VL 0 / suppressed")
        await self.send(frames)
        await self.drain()
        # ---- 5: an older FMA's FP trap flushes the trimming load; VL stays
        frames = [E.settrap(C.DZ | C.NV | C.OF), self.setvl(8, 32, 2),
                  E.misc(C.MVVF, 20, 0, 0, fmt=C.FP32, scalar=0x7F800000),   # +inf
                  E.fma(C.SUB, 22, 20, 20, fmt=C.FP32, htag=0xB00),          # inf - inf: NV
                  self.seg_load(4, FB - 8, 32, 1, fof=1, htag=0xB01),        # FLUSHED
                  E.clrtrap(), E.settrap(0),
                  E.store(4, 0x1D800, sew=32, htag=0xB02),
                  self.seg_load(4, 0x31000, 32, 1, fof=1, htag=0xB03)]
        self.check_results(frames, {0xB00: (C.ST_TRAP, C.C_FP, 0),
                                    0xB03: (C.ST_OK, 8, None)}, "older trap")
        await self.send(frames)
        await self.drain()
        await self.check_vrf_now("after the older trap")
        # ---- 6: AXI timeout stays a machine check
        mon = OgvFaultMon(self.dut, self.probe, ["tmo_fault"])
        if mon.missing:
            self.fail(f"cannot run: report probes {mon.missing} of ogv_top not visible")
            return
        mon.start()
        await self.reg_write(C.REG_AXI_TIMEOUT, TMO)
        await self.shadow_apply()
        await self.send([self.setvl(8, 32, 2)])
        await self.drain()
        self.env.mem.rd.latency = SLOW
        self.env.mem.rd.jitter = 0
        await self.send([self.seg_load(6, 0x31800, 32, 2, fof=1, htag=0xC00)])
        seq = (self.sb.model.seq - 1) & 0xFFFF
        mon.on_report["tmo_fault"] = lambda c: self.sb.machine_check(seq, C.C_AXI_TIMEOUT)
        t0 = self.probe.cycle
        while not mon.reports["tmo_fault"] and self.probe.cycle - t0 < SLOW:
            await self.cycles(1)
        self.check(len(mon.reports["tmo_fault"]) == 1,
                   f"{len(mon.reports['tmo_fault'])} timeout reports, expected 1")
        self.env.mem.rd.latency = self.cfg.rd_latency
        self.env.mem.rd.jitter = self.cfg.rd_jitter
        await self.drain()
        await self.cycles(SLOW)
        self.expect(self.sb.model.vl == 8, f"VL after the machine check {self.sb.model.vl}")
        frames = [E.clrtrap(), self.seg_load(6, 0x31800, 32, 2, fof=1, htag=0xC01)]
        self.check_results(frames, {0xC01: (C.ST_OK, 8, None)}, "after the timeout")
        await self.send(frames)
        await self.drain()
        # the machine-checked destination is unspecified: write it again
        await self.send([self.seg_load(6, 0x31800, 32, 2), E.fence()])
        await self.reg_write(C.REG_AXI_TIMEOUT, 0)
        await self.shadow_apply()
        await self.mpu_write([])
        await self.shadow_apply()
        self.sb.model.mpu = []
