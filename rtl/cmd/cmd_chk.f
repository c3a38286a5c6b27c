// Bound checkers of the command front end (paths from the repository root).
rtl/cmd/ogv_cmd_chk.sv
rtl/cmd/ogv_cmd_wdog_chk.sv
