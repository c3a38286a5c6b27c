"""Quiesce with AXI back-pressure (clock gating chapter, Quiesce handshake:
every accepted command completes, stores acknowledged on B, before the
acknowledge; no AXI transaction starts while quiesced).

Heavy random back-pressure on AR, R, AW, W and B (ready low or valid gaps
with probability 0.6 to 0.8), read latency 60 plus up to 40 cycles. A
stream of LMUL-4 loads, FMAs and stores (chained) is sent in rounds; in
each round the request is raised a random 5 to 120 cycles after the
round's first command, while bursts are in flight. Two directed rounds
stall a channel completely: the B channel (no write response for 600
cycles) and the R channel (no read data for 600 cycles) with stores or
loads outstanding, the round's commands sent while the channel stalls (the
block back-pressures s_cmd once its queues are full): the acknowledge must
not rise while the channel is stalled (the quiesce monitor's drain check at
the rise, and no rise seen during the stall), and rises after it is
released. The quiesce monitor checks every cycle as in the traffic test;
while quiesced the regions are all gated and the registers answer. Every
response and the register dump against the model."""

import cocotb
import pyuvm

from env.ogv_cg_base import OgvCgBase
from model import consts as C
from model import encode as E


@pyuvm.test()
class TestQuiesceAxiBp(OgvCgBase):
    def configure(self, cfg):
        cfg.ar_bp = 0.6
        cfg.r_bp = 0.6
        cfg.aw_bp = 0.6
        cfg.w_bp = 0.7
        cfg.b_bp = 0.8
        cfg.rd_latency = 60
        cfg.rd_jitter = 40

    def round_frames(self, rng, k):
        f = []
        for j in range(6):
            src = 0x2000 + 0x800 * rng.randrange(8)
            dst = 0x20000 + 0x1000 * ((6 * k + j) % 32)
            f += [E.load(8, src), E.load(12, src + 0x400),
                  E.fma(C.MACC, 16, 8, 12), E.store(16, dst)]
        return f

    async def stalled_round(self, rng, k, chan, label):
        ch = getattr(self.env.mem.wr if chan == "b" else self.env.mem.rd, f"{chan}_channel")
        ch.clear_pause_generator()
        ch.pause = True
        # The round is sent while the channel stalls, by a sender of its own:
        # with nothing returning, the block takes commands only while its
        # completion queue and command queue have room, then holds s_cmd_tready
        # low; the rest of the round is taken after the release.
        sender = cocotb.start_soon(self.send(self.round_frames(rng, k)))
        await self.cycles(150)
        acks = len(self.qmon.acks)
        self.dut.quiesce_req_i.value = 1
        for _ in range(6):
            await self.cycles(100)
            self.probe.last_progress = self.probe.cycle
        self.check(len(self.qmon.acks) == acks and int(self.dut.quiesce_ack_o.value) == 0,
                   f"{label}: quiesce acknowledged while the {chan.upper()} channel was stalled "
                   f"with transactions outstanding")
        self.env.mem.apply_backpressure()  # release the channel, random pauses again
        ch.pause = False
        await self.quiesce(label)
        await sender

    async def body(self):
        rng = self.cfg.rng("qbp")
        g = self.g
        await self.send([E.setvl(4 * g.vlen // 32, 32, 4), E.fence()])
        await self.drain()
        for k in range(6):
            await self.send(self.round_frames(rng, k)[:4])
            await self.cycles(rng.randint(5, 120))
            await self.quiesce(f"round {k}")
            await self.send(self.round_frames(rng, k)[4:])
        await self.drain()
        await self.stalled_round(rng, 10, "b", "B stalled")
        await self.drain()
        await self.stalled_round(rng, 11, "r", "R stalled")
        await self.drain()
        self.check(len(self.qmon.acks) >= 8, f"{len(self.qmon.acks)} acknowledges seen, "
                                             f"expected 8")
