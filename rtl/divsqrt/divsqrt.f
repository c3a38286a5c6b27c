// Divide and square-root unit (paths from the repository root). Needs the
// packages, the common cells and the floating-point helpers (rtl/fma/lane.f)
// ahead of these files.
rtl/divsqrt/ogv_div_tab_pkg.sv
rtl/divsqrt/ogv_div_pkg.sv
rtl/divsqrt/ogv_div_step.sv
rtl/divsqrt/ogv_div_prep.sv
rtl/divsqrt/ogv_div_res_chk.sv
rtl/divsqrt/ogv_div_lane.sv
