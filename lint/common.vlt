`verilator_config
// ogv_common_pkg holds tables for all cells; a unit that compiles the package
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ogv_common_pkg.sv"
