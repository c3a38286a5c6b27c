`verilator_config
// The command queue's occupancy output is not needed: the front end only uses
// its full and empty flags.
lint_off -rule PINCONNECTEMPTY -file "*rtl/cmd/ogv_cmd.sv" -match "*count_o*"
// Likewise the response FIFO's occupancy: commit only needs full and empty.
lint_off -rule PINCONNECTEMPTY -file "*rtl/commit/ogv_commit.sv" -match "*count_o*"
