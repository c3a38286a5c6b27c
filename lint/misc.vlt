`verilator_config
// Misc and convert pipe.
// The converter reads no subnormal bit of the operand class (the unpacked
// exponent and significand carry it), and a 32-bit slot reads only the low
// half of its rounder's result (the upper half is zero by construction).
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_cvt_slot.sv" -match "*'cls2_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_cvt_slot.sv" -match "*'rnd_res'*"
// The instruction queue's occupancy is not needed: ready is its full flag.
lint_off -rule PINCONNECTEMPTY -file "*rtl/misc/ogv_misc.sv" -match "*count_o*"
// Records read in part: the uop fields of other units (addresses, FMA
// fields), the pass fields the gather stage does not use, and the class bits
// of operand a that no function needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_seq.sv" -match "*'h'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc.sv" -match "*'g_pass'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/misc/ogv_misc_elem.sv" -match "*'ca'*"
// Latency figures of the specification, read by the benches.
lint_off -rule UNUSEDPARAM -file "*rtl/misc/ogv_misc_pkg.sv" -match "*CVT_WR_LAT*"
