// Divide and square-root unit bound checkers (simulation only; after divsqrt.f).
rtl/divsqrt/ogv_divsqrt_chk.sv
rtl/divsqrt/ogv_divsqrt_bind.sv
