// Ogive-VFU design sources for simulation and elaboration (paths from the
// repository root). Packages and interfaces first, then the units, then the
// top level. Synthesis leaves out the macro simulation models.
rtl/pkg/ogv_pkg.sv
rtl/pkg/ogv_axis_if.sv
rtl/pkg/ogv_axi_if.sv
rtl/pkg/ogv_axil_if.sv
rtl/pkg/ogv_uop_if.sv
rtl/pkg/ogv_alloc_if.sv
rtl/pkg/ogv_cpl_if.sv
rtl/pkg/ogv_ctl_if.sv
rtl/pkg/ogv_fault_if.sv
rtl/pkg/ogv_vrf_rd_if.sv
rtl/pkg/ogv_vrf_wr_if.sv
rtl/pkg/ogv_fwd_if.sv
rtl/pkg/ogv_sb_if.sv
rtl/pkg/ogv_regs_if.sv
rtl/pkg/ogv_scrub_if.sv
rtl/pkg/ogv_wr_evt_if.sv
rtl/pkg/ogv_buserr_if.sv
rtl/pkg/ogv_hb_if.sv
rtl/pkg/ogv_fof_if.sv
-f rtl/common/common.f
-f rtl/common/macro_models.f
-f rtl/fma/lane.f
-f rtl/fma/pipe.f
-f rtl/misc/misc.f
-f rtl/issue/issue.f
-f rtl/vrf/vrf.f
-f rtl/wb/wb.f
-f rtl/lsu/lsu.f
-f rtl/cmd/cmd.f
-f rtl/commit/commit.f
-f rtl/regs/regs.f
-f rtl/divsqrt/divsqrt.f
-f rtl/divsqrt/unit.f
rtl/top/ogv_perf.sv
rtl/top/ogv_cg_region.sv
rtl/top/ogv_quiesce.sv
rtl/top/ogv_cg.sv
rtl/top/ogv_top.sv
