`verilator_config
// The register-block and safety packages define every register field of the
// map; a given configuration or unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/ogv_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/safety/ogv_safety_pkg.sv"
