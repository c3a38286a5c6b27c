"""Base of the top-level machine-check rollback tests (commit chapter, Machine
checks and History buffer: save decision; the programming model's machine
checks: younger work is flushed and a FLUSHED instruction leaves no trace
in the registers). A case gives old values to the younger instructions'
destinations, sends the machine-checked command and, right behind it,
younger independent writers, and then checks:

- the timing precondition: every younger writer wrote at least one beat of
  its destination on the VRF write ports before ``ctl.flush`` (bus watch),
  so the case tests a rollback and not a write the flush cut off;
- the responses (MCHECK for the machine-checked command, FLUSHED behind it:
  the scoreboard against the model);
- after CLRTRAP, the register file against the model (``check_vrf_now``)
  and every younger destination against the old value the model keeps for
  a FLUSHED instruction. The model holds these bytes unspecified after a
  machine check (its rule from before the restore), so the register dump
  alone does not compare them; ``check_rollback`` compares the dumped bytes
  with the model's register contents directly. The machine-checked
  command's own destination stays unspecified and is not compared;
- that the safety manager counted the fault source once, and clears it.

Old values are random FP32 patterns with the exponent field of [8, 16) and
the younger writers compute 1 + 1 or 1 x 1 or load patterns of [16, 32), so
a write that is not rolled back always changes the register."""

from env.ogv_residue_base import OgvResidueTest
from env.ogv_stim import pack
from env.ogv_trap_base import OgvTrapBase
from model import consts as C
from model import encode as E

ONE32 = 0x3F800000
OLD_EXP, NEW_EXP = 0x41000000, 0x41800000  # [8, 16) and [16, 32)


class OgvMcheckRollback(OgvResidueTest, OgvTrapBase):
    def patterns(self, n, exp, salt):
        rng = self.cfg.rng(salt)
        return [exp | rng.getrandbits(23) for _ in range(n)]

    async def give_old(self, groups, lmul, addr, salt):
        """Load random old values (exponent field [8, 16)) into every group
        [(register, ...)] of LMUL registers from addr on, and ONE32 into v12 and
        v13 (the younger FMAs' sources); leaves VL = VLMAX at SEW 32, LMUL 1."""
        vb = self.g.vreg_bytes
        frames = [E.setvl(lmul * self.g.vlen // 32, 32, lmul)]
        for k, reg in enumerate(groups):
            a = addr + k * lmul * vb
            self.set_memory(a, pack(self.patterns(lmul * vb // 4, OLD_EXP, f"{salt}{k}"), 32))
            frames.append(E.load(reg, a))
        self.set_memory(addr - 2 * vb, pack([ONE32] * (vb // 2), 32))
        frames += [E.setvl(self.g.vlen // 32, 32, 1), E.load(12, addr - 2 * vb),
                   E.load(13, addr - 2 * vb), E.fence()]
        await self.send(frames)
        await self.drain()

    def new_data(self, addr, nbytes, salt):
        """Memory that a younger load reads: patterns of [16, 32)."""
        self.set_memory(addr, pack(self.patterns(nbytes // 4, NEW_EXP, salt), 32))

    def check_wrote_before_flush(self, label, writers, required=None):
        """writers: {name: (register, registers)}. Each writer named in
        required (default: all) wrote a beat of its destination before the
        first ctl.flush since the last watch.clear()."""
        fl = self.watch.flushes
        if not self.check_precondition(len(fl) == 1, f"{label}: {len(fl)} ctl.flush pulses, "
                                                     f"expected 1"):
            return
        late = [name for name, (reg, n) in writers.items()
                if (required is None or name in required)
                and not self.watch.writes_to(set(self.group_slots(reg, n)), hi=fl[0])]
        counts = {name: len(self.watch.writes_to(set(self.group_slots(r, n)), hi=fl[0]))
                  for name, (r, n) in writers.items()}
        self.logger.info(f"{label}: flush in cycle {fl[0]}; beats written before it {counts}")
        self.check_precondition(not late, f"{label}: younger writers {late} wrote no "
                                          f"destination beat before the flush")

    def check_rollback(self, label, writers, base=None):
        """After check_vrf_now(base): the dumped bytes of every younger
        destination equal the model's register contents (the old values)."""
        base = self.cfg.check_base if base is None else base
        vb = self.g.vreg_bytes
        dut = self.env.mem.mem
        model = self.sb.model.vrf
        bad = []
        for name, (reg, n) in writers.items():
            for r in range(reg, reg + n):
                got = bytes(dut[base + r * vb:base + (r + 1) * vb])
                if got != bytes(model[r * vb:(r + 1) * vb]):
                    bad.append(f"v{r} ({name})")
        return self.check(not bad, f"{label}: younger destinations not rolled back to their "
                                   f"old values: {', '.join(bad)}")

    async def source_once(self, label, src):
        """The safety manager counted source src once; its syndrome bit, count
        and the fault interrupt status are cleared."""
        n = await self.reg_read(C.REG_SAF_CNT0 + 4 * src)
        self.check(n == 1, f"{label}: SAF_CNT({src}) {n}, expected 1")
        await self.reg_write(C.REG_SAF_SYND, 1 << src)
        await self.reg_write(C.REG_SAF_CNT0 + 4 * src, 0)
        await self.reg_write(C.REG_IRQ_STATUS, C.IRQ_FAULT)

    async def rollback_case(self, label, head, younger, writers, required=None):
        """Send head (ending with the machine-checked command) and younger
        right behind it, wait for the responses, check the precondition (the
        writers in required, default all), run after_mcheck(), then compare
        the registers and the rollback of every writer."""
        self.watch.clear()
        await self.send(head)
        self.head_sent()
        await self.send(younger)
        await self.drain()
        self.check_wrote_before_flush(label, writers, required)
        await self.after_mcheck(label)
        await self.check_vrf_now(label)
        self.check_rollback(label, writers)

    def head_sent(self):
        """Called between the machine-checked command and the younger ones
        (a test arranges a machine check the model cannot know here)."""

    async def after_mcheck(self, label):
        """Called after the responses, before the register dump (override)."""
