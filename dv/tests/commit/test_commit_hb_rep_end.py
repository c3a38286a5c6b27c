"""The report of the restore's last write (commit chapter, History buffer:
restore; Trap sequence). The decision on a restore write is made in the
cycle after it, when ``rst_rep`` arrives; the restore stays busy in that
cycle, so the report of the last restore write is made although the
restore then ends and the retirement clears the buffer at once. Each round
(hb_lane_round, ``last``): the only uncorrectable lane word is in the
oldest entry of one bank, restored last in that bank, and that bank
restores at least as many entries as the other (bank 0: in some rounds one
more, an odd number of beats), so its restore write is the restore's last.
The lane word is unmarked (saving write left it unwritten and ``rst_rep``
clear, or wrote it with ``push_rep`` clear while ``rst_rep`` is set) or
marked (unwritten with ``rst_rep`` set and ``push_rep`` clear, or written
with ``push_rep`` set and ``rst_rep`` clear), on a random lane, with a trap
head (the writer) or a machine-check head (an FMA that saves nothing,
RESIDUE report or watchdog expiry; the writer is younger). Expected: one
hb_ue report naming that lane two cycles after the last restore write
exactly when the lane word is unmarked, none otherwise; the head's MCHECK
response no earlier than two cycles after the last restore write."""

import cocotb

from hb_env import HbEnv
from hb_lane_round import lane_round, setup

# (we, rep, rst_rep) of the damaged lane word: two unmarked, two marked
MECH = ((0, 1, 0), (1, 0, 1), (0, 0, 1), (1, 1, 0))


@cocotb.test()
async def commit_hb_rep_end(dut):
    env = HbEnv(dut, seed=83)
    await env.start()
    await env.cycles(5)
    setup(env)
    rng = env.rng
    rnd = 0
    for rep_round in range(2):
        for we, rep, rst in MECH:
            for head in ("trap", "mcheck"):
                for bank in (0, 1):
                    lane = rng.randrange(env.nl)
                    odd = bank == 0 and (rnd // 2 + rep_round) % 2 == 1
                    mc = "watchdog" if (rnd // 2) % 2 else "residue"
                    label = (f"round {rnd} (lane {lane}, bank {bank}{', odd' if odd else ''}, "
                             f"we {we}, rep {rep}, rst_rep {rst}, {head} head)")
                    await lane_round(env, label, lane, bank, we, rep, rst, head=head,
                                     last=True, odd=odd, mc=mc)
                    rnd += 1
    env.finish("commit_hb_rep_end")
