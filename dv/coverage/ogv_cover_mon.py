"""Port monitor of the coverage mode: the one cover point the scoreboard cannot
count from the command frames and the responses, FENCE with write responses
outstanding (test plan, Cover points). Every core clock cycle it counts the
AXI write bursts opened (AW handshake) and closed (B handshake) and finds the
command word of every frame taken on s_cmd (the first beat after reset or
after a TLAST beat); a FENCE word calls CoverPoints.fence_accepted() with the
number of bursts still open. Started by the environment only when the
scoreboard counts cover points (OGV_COVER_FILE set)."""

from cocotb.triggers import RisingEdge

from model import consts as C


def _hi(sig):
    v = sig.value
    return v.is_resolvable and int(v) == 1


async def watch_fence(dut, cover):
    open_writes = 0
    first_beat = True
    while True:
        await RisingEdge(dut.clk)
        if not _hi(dut.rst_ni):
            open_writes = 0
            first_beat = True
            continue
        if _hi(dut.s_cmd_tvalid) and _hi(dut.s_cmd_tready):
            if first_beat:
                v = dut.s_cmd_tdata.value
                if v.is_resolvable:
                    w = int(v)
                    if w & 0xF == C.CLS_CFG and (w >> 4) & 0x3F == C.FENCE:
                        cover.fence_accepted(open_writes)
            first_beat = _hi(dut.s_cmd_tlast)
        if _hi(dut.m_axi_awvalid) and _hi(dut.m_axi_awready):
            open_writes += 1
        if _hi(dut.m_axi_bvalid) and _hi(dut.m_axi_bready):
            open_writes -= 1
