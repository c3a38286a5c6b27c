"""Directed corner cases from the case tables, with random back-pressure."""

import cocotb

import case_table
import div_config as cfg
from div_harness import DivHarness


@cocotb.test()
async def div_directed(dut):
    """Every line of every case table, expanded over its modes and halves."""
    ops = case_table.load_dir(cfg.CASES_DIR)
    h = DivHarness(dut, p_ready=0.7)
    await h.start()
    await h.run(ops)
    h.check_pulses()
    cfg.finish(dut, "div_directed", h.stats)
