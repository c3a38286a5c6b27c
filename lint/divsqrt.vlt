`verilator_config
// Divide and square-root unit.
// The queue occupancy count of the FIFO cell is not needed: the unit runs
// the head instruction and pops it at its completion.
lint_off -rule PINCONNECTEMPTY -file "*rtl/divsqrt/ogv_divsqrt.sv" -match "*count_o*"
// The head uop is read field by field; the fields of other classes (memory
// addresses, convert types, completion shortcuts) are intentionally unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/divsqrt/ogv_divsqrt.sv" -match "*'hd'*"
// The operand class record also carries the subnormal bit; the unpacker
// normalizes subnormals, so the special-case logic does not need it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/divsqrt/ogv_div_prep.sv" -match "*'?_cls'*"
// The upper 32 bits of the 32-bit rounder's packed result are always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/divsqrt/ogv_div_lane.sv" -match "*'rnd_res1'*"
