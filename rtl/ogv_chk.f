// Bound assertion checkers of the design (simulation and lint only).
-f rtl/common/chk/chk.f
-f rtl/issue/issue_chk.f
-f rtl/vrf/vrf_chk.f
-f rtl/wb/wb_chk.f
-f rtl/wb/wb_wait_chk.f
-f rtl/misc/misc_chk.f
-f rtl/lsu/lsu_chk.f
-f rtl/cmd/cmd_chk.f
-f rtl/commit/commit_chk.f
-f rtl/divsqrt/divsqrt_chk.f
-f rtl/regs/regs_chk.f
-f rtl/safety/safety_chk.f
-f rtl/top/top_chk.f
