// FMA pipe shell and its launch interface (paths from the repository root).
// Needs rtl/issue/issue.f (ogv_issue_pkg) ahead of it, rtl/fma/lane.f
// (ogv_fma_lane) and rtl/safety/ogv_safety_pkg.sv (injection request) in the
// same compilation.
rtl/fma/ogv_fma_red_pkg.sv
rtl/fma/ogv_fma_beat_if.sv
rtl/fma/ogv_fma_widen_cvt.sv
rtl/fma/ogv_fma_opnd.sv
rtl/fma/ogv_fma_lcmp.sv
rtl/fma/ogv_fma_cpl.sv
rtl/fma/ogv_fma_red.sv
rtl/fma/ogv_fma_pipe.sv
