// Command front end (paths from the repository root). Needs rtl/pkg and
// rtl/common/common.f first.
rtl/cmd/ogv_cmd_pkg.sv
rtl/cmd/ogv_cmd_frame.sv
rtl/cmd/ogv_cmd_dec.sv
rtl/cmd/ogv_cmd_wdog.sv
rtl/cmd/ogv_cmd.sv
