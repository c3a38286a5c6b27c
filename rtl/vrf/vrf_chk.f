// Bound assertion checker of the vector register file (simulation only).
rtl/vrf/ogv_vrf_chk.sv
rtl/vrf/ogv_vrf_scrub_chk.sv
rtl/vrf/ogv_vrf_ue_mark_chk.sv
rtl/vrf/ogv_vrf_ue_report_chk.sv
rtl/vrf/ogv_vrf_bind.sv
