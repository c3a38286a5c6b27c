"""Quiesce monitor: samples, every core clock cycle, ``quiesce_req_i``,
``quiesce_ack_o``, the command port, the AXI manager's channels and the
responses, and checks the quiesce handshake of the clock gating chapter
(Quiesce handshake) and the integration guide:

- the acknowledge rises only while the request is held, and at its rise
  every accepted command (every frame whose TLAST beat was taken on s_cmd)
  has its response (none of them is still expected by the scoreboard, no
  BUS_ERROR of them is outstanding), every AW burst has its B response and
  every AR burst its last R beat;
- while the acknowledge is high: no s_cmd beat is accepted and no AR, AW or
  W is valid;
- the acknowledge falls in the cycle after the request falls (the chapter;
  one sampled cycle of slack) and never rises while the request is low.

Counts restart after a reset. Errors are collected in ``errors``; each
rise and fall is recorded in ``acks`` as [rise cycle, fall cycle, frames
accepted at the rise]."""

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


class OgvQuiesceMon(uvm_component):
    def __init__(self, name, parent, dut, cfg, env):
        super().__init__(name, parent)
        self.dut = dut
        self.cfg = cfg
        self.env = env  # its scoreboard is built in the environment's build phase
        self.errors = []
        self.acks = []
        self.cycle = 0
        self.missing = None
        self.reset_counts()

    def reset_counts(self):
        self.frames = 0      # frames accepted (TLAST beats)
        self.beats = 0       # s_cmd beats accepted
        self.aw = 0
        self.b = 0
        self.ar = 0
        self.rlast = 0
        self.first_beat = None  # cycle of the first beat of a frame not yet complete

    def error(self, msg):
        if len(self.errors) < 20:
            self.logger.error(msg)
        self.errors.append(msg)

    def rsp_problems(self, frames):
        """Responses of the first `frames` accepted commands still expected."""
        out = []
        pend = [e for e, _ in self.env.sb.expected if e.seq < frames]
        if pend:
            out.append(f"{len(pend)} accepted commands without a response (first "
                       f"{pend[0]})")
        pend_a = [e for e in self.env.sb.expected_async if e.seq < frames]
        if pend_a:
            out.append(f"{len(pend_a)} BUS_ERROR responses outstanding")
        return out

    def drain_problems(self):
        """What is not drained now on the buses (empty list: drained)."""
        out = []
        if self.aw != self.b:
            out.append(f"{self.aw} AW bursts, {self.b} B responses")
        if self.ar != self.rlast:
            out.append(f"{self.ar} AR bursts, {self.rlast} last R beats")
        if self.first_beat is not None:
            out.append(f"a command frame half accepted (first beat at {self.first_beat})")
        return out

    async def run_phase(self):
        d = self.dut
        try:
            req, ack = d.quiesce_req_i, d.quiesce_ack_o
        except AttributeError as exc:
            self.missing = f"quiesce monitor: ports not visible ({exc})"
            return
        ack_prev = False
        req_low_for = 0
        deferred = []  # (cycle, frames accepted at the rise)
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle
            if not _hi(d.rst_ni):
                self.reset_counts()
                ack_prev = False
                continue
            a = _hi(ack)
            r = _hi(req)
            req_low_for = 0 if r else req_low_for + 1
            if a and not ack_prev:
                if not r:
                    self.error(f"cycle {c}: quiesce_ack_o rose with quiesce_req_i low")
                probs = self.drain_problems()
                if probs:
                    self.error(f"cycle {c}: quiesce_ack_o rose before the drain ended: "
                               + "; ".join(probs))
                self.acks.append([c, None, self.frames])
                # the response monitor hands a response to the scoreboard a few
                # cycles after its beat; none may come after the rise (below)
                deferred.append((c + 6, self.frames))
            for due, n in list(deferred):
                if c >= due:
                    deferred.remove((due, n))
                    probs = self.rsp_problems(n)
                    if probs:
                        self.error(f"cycle {c}: at the quiesce acknowledge of cycle {due - 6}: "
                                   + "; ".join(probs))
            if not a and ack_prev and self.acks:
                self.acks[-1][1] = c
            if a and req_low_for >= 2:
                self.error(f"cycle {c}: quiesce_ack_o still high {req_low_for} cycles after "
                           f"the request fell")
            if _hi(d.s_cmd_tvalid) and _hi(d.s_cmd_tready):
                if a:
                    self.error(f"cycle {c}: s_cmd beat accepted while quiesced")
                self.beats += 1
                if self.first_beat is None:
                    self.first_beat = c
                if _hi(d.s_cmd_tlast):
                    self.frames += 1
                    self.first_beat = None
            if a:
                for name in ("arvalid", "awvalid", "wvalid"):
                    if _hi(getattr(d, f"m_axi_{name}")):
                        self.error(f"cycle {c}: m_axi_{name} high while quiesced")
                if _hi(d.m_rsp_tvalid):
                    self.error(f"cycle {c}: a response offered on m_rsp while quiesced "
                               f"(the drain sends every response first)")
                if _hi(d.m_axi_bvalid) or _hi(d.m_axi_rvalid):
                    self.error(f"cycle {c}: an AXI B or R beat while quiesced (a transaction "
                               f"was still in flight)")
            if _hi(d.m_axi_awvalid) and _hi(d.m_axi_awready):
                self.aw += 1
            if _hi(d.m_axi_bvalid) and _hi(d.m_axi_bready):
                self.b += 1
            if _hi(d.m_axi_arvalid) and _hi(d.m_axi_arready):
                self.ar += 1
            if _hi(d.m_axi_rvalid) and _hi(d.m_axi_rready) and _hi(d.m_axi_rlast):
                self.rlast += 1
            ack_prev = a
