`verilator_config
// The queue occupancy count of the FIFO cell is not needed: the pipe choice
// uses the queued lane cycles instead.
lint_off -rule PINCONNECTEMPTY -file "*rtl/issue/ogv_issue.sv" -match "*count_o*"
// The queue record keeps only the uop fields the FMA path needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/issue/ogv_issue_pkg.sv" -match "*'u'*"
// The lane valid outputs are checked against the pipe's stage records by the
// bound checker only; the pipe's own records decide every action.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_pipe.sv" -match "*'ln_*valid'*"
// The C7 and C8 step records are read field by field; not every field is
// needed at every stage.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_pipe.sv" -match "*'r7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_pipe.sv" -match "*'r8'*"
// A lane-data injection names pipe, lane and sub-datapath only: the residue
// block field of the request is for residue injections.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lcmp.sv" -match "*'inject_i'*"
