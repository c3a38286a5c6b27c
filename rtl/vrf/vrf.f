// Vector register file (paths from the repository root). Needs the shared
// package and interfaces (rtl/pkg) and the common cells (rtl/common/common.f);
// the safety-monitor configuration also needs rtl/common/macro_models.f.
rtl/vrf/ogv_vrf_pkg.sv
rtl/vrf/ogv_vrf_bank_if.sv
rtl/vrf/ogv_vrf_bank.sv
rtl/vrf/ogv_vrf_scrub.sv
rtl/vrf/ogv_vrf_ue_mark.sv
rtl/vrf/ogv_vrf_ue_report.sv
rtl/vrf/ogv_vrf.sv
