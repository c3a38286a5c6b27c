`verilator_config
// Misc and convert pipe.
// The converter reads no subnormal bit of the operand class (the unpacked
// exponent and significand carry it), and a 32-bit slot reads only the low
// half of its rounder's result (the upper half is zero by construction).
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_cvt_slot.sv" -match "*'cls2_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_cvt_slot.sv" -match "*'rnd_res'*"
