"""Testbench configuration: geometry of the configuration under test, seeds,
back-pressure and latency knobs, memory map of the test."""

import os
import random
from dataclasses import dataclass, field

from model.model import Geometry


def pause_gen(rng, prob):
    """Pause generator for cocotbext-axi channels: pauses with probability prob."""
    while True:
        yield prob > 0 and rng.random() < prob


@dataclass
class TbCfg:
    config_id: int = 0
    seed: int = 1
    cmd_gap: float = 0.2      # probability of a pause cycle on s_cmd
    rsp_bp: float = 0.2       # probability of TREADY low on m_rsp
    ar_bp: float = 0.2        # ready low on AR / AW / W, valid gap on R / B
    r_bp: float = 0.2
    aw_bp: float = 0.2
    w_bp: float = 0.2
    b_bp: float = 0.2
    rd_latency: int = 4       # cycles from AR to the first R beat
    rd_jitter: int = 8        # extra random cycles per burst
    # testbench memory order: "reorder" (read bursts and B responses of
    # different IDs out of order, R beats of different IDs interleaved) or
    # "in_order" (AR order; the axpy figure's fixed-latency memory)
    mem_order: str = "reorder"
    # testbench memory AW/W dependency: "none" (AW and W accepted
    # independently), "aw_after_w" (AWREADY only with a W beat offered or
    # held), "w_after_aw" (WREADY only after the burst's AW was accepted)
    wr_dep: str = "none"
    mem_size: int = 1 << 18
    dump_base: int = 0x3F000  # end-of-test VRF dump area (4 KB)
    check_base: int = 0x3E000  # VRF dump area of the checks during a test (4 KB)
    watchdog_cycles: int = 20000   # cycles without progress before a hang is declared
    max_cycles: int = 2_000_000    # absolute cycle limit of one test
    units: frozenset = field(
        default_factory=lambda: frozenset({"FMA", "DIV", "MISC", "LOAD", "STORE"}))
    ls_functs: frozenset = field(default_factory=lambda: frozenset({0}))
    test_name: str = ""
    clk_ps: int = 2500
    pclk_ps: int = 10000

    @property
    def geom(self):
        return Geometry.of_config(self.config_id)

    def rng(self, salt):
        """A random generator of its own for each agent, derived from the seed."""
        return random.Random(f"{self.seed}:{self.test_name}:{salt}")

    def quiet(self):
        """No back-pressure, no gaps, fixed latency (performance measurements)."""
        self.cmd_gap = self.rsp_bp = 0.0
        self.ar_bp = self.r_bp = self.aw_bp = self.w_bp = self.b_bp = 0.0
        self.rd_jitter = 0
        return self

    @staticmethod
    def from_env():
        """Configuration from the environment set by run.py (OGV_CONFIG, OGV_SEED,
        OGV_UNITS, OGV_LS_FUNCTS)."""
        c = TbCfg()
        c.config_id = int(os.environ.get("OGV_CONFIG", "0"))
        c.seed = int(os.environ.get("OGV_SEED", "1"))
        units = os.environ.get("OGV_UNITS")
        if units is not None:
            c.units = frozenset(u for u in units.split(",") if u)
        ls = os.environ.get("OGV_LS_FUNCTS")
        if ls is not None:
            c.ls_functs = frozenset(int(x) for x in ls.split(",") if x)
        return c
