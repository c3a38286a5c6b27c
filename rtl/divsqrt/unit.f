// Divide and square-root unit shell (paths from the repository root). Needs
// rtl/divsqrt/divsqrt.f (the lane core), the interfaces of rtl/pkg and the
// safety manager's package (rtl/regs/regs.f) ahead of it.
rtl/divsqrt/ogv_div_wbuf.sv
rtl/divsqrt/ogv_divsqrt.sv
