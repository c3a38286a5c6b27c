"""The restore's mark of a lane word the saving write wrote (commit chapter,
History buffer: restore). An entry whose saving write wrote lane l
(``push_we`` set on lane l) holds an uncorrectable word on lane l: reads
after the save read the newer data, not the saved word, so the mark at the
save (``push_rep``) decides and the VRF's mark of the word the restore
overwrites (``rst_rep``) is ignored for that lane. Every lane, both banks,
both values of ``push_rep`` and of ``rst_rep`` on lane l, with a trap head
(the writer) and with a machine-check head (an FMA that saves nothing,
taking a RESIDUE report or a watchdog expiry; the writer is younger).
Expected per round (hb_lane_round): ``push_rep`` set: no hb_ue report;
clear: one report naming lane l, two cycles after the restore write; the
head completes MCHECK (a trap: cause ECC_UE with its element); in every
restore write cycle hb.rst_mark_we and hb.rst_mark are the entry's lane
enables and mark (lane l set in hb.rst_mark_we, push_rep in hb.rst_mark)."""

import cocotb

from hb_env import HbEnv
from hb_lane_round import lane_round, setup


@cocotb.test()
async def commit_hb_rep_we1(dut):
    env = HbEnv(dut, seed=79)
    await env.start()
    await env.cycles(5)
    setup(env)
    rnd = 0
    for lane, bank in ((ln, b) for ln in range(env.nl) for b in (0, 1)):
        for rep in (1, 0):
            for rst in (0, 1):
                head = "trap" if rnd % 3 != 2 else "mcheck"
                mc = "watchdog" if rnd % 2 else "residue"
                label = (f"round {rnd} (lane {lane}, bank {bank}, we 1, rep {rep}, rst_rep "
                         f"{rst}, {head} head)")
                await lane_round(env, label, lane, bank, 1, rep, rst, head=head, mc=mc)
                rnd += 1
    env.finish("commit_hb_rep_we1")
