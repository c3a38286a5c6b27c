"""Directed conversions from the case tables, back to back, one input a cycle."""

import cocotb

import case_table
import cvt_config as cfg
from cvt_harness import CvtHarness


@cocotb.test()
async def cvt_directed(dut):
    """Every line of every case table, expanded over its types, modes and slots."""
    items = case_table.load_dir(cfg.CASES_DIR)
    h = CvtHarness(dut)
    await h.start()
    for it in items:
        await h.step(it)
    await h.drain()
    cfg.finish(dut, "cvt_directed", h.stats)
