`verilator_config
// Reductions. The step program reads the queue record field by field, and
// a step's fields only where its kind needs them (the element's beat, the
// level-1 add index); the pipe's reduction operand stage reads the C1 and C8
// records field by field (the partial-hold write fields at C8, the operand
// fields at C1).
lint_off -rule UNUSEDSIGNAL -file "*rtl/issue/ogv_fma_red_seq.sv" -match "*'u'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/issue/ogv_fma_red_seq.sv" -match "*'bt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/issue/ogv_fma_red_seq.sv" -match "*'a'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_red.sv" -match "*'c8_red_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_red.sv" -match "*'r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_red.sv" -match "*'i'*"
// The flag units of a reduction step are decoded for RED_MAX_NU units from
// the step record's flag-limit fields; a configuration uses its own NU units
// and only those two fields of the record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_red_pkg.sv" -match "*'r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_pipe.sv" -match "*'c8_fen'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_red.sv" -match "*'fen'*"
