"""Directed corner cases from the case tables, back to back, one input a cycle."""

import cocotb

import case_table
import lane_config as cfg
from lane_harness import LaneHarness, LaneItem


@cocotb.test()
async def lane_directed(dut):
    """Every line of every case table, expanded over its modes and element slots."""
    cases = case_table.load_dir(cfg.CASES_DIR)
    items = [LaneItem(*c[:8], note=c[8]) for c in cases]
    h = LaneHarness(dut)
    await h.start()
    for item in items:
        await h.step(item)
    await h.drain()
    cfg.finish(dut, "lane_directed", h.stats)
