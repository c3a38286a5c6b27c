`verilator_config
// The shared package defines the complete encoding set of the programming
// model; a given configuration or unit uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ogv_pkg.sv"
// Interfaces carry every field of a bundle; a given modport user reads only
// the fields it needs (e.g. a client ignores the scoreboard state of slots it
// never touches).
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ogv_*_if.sv"
// The geometry helpers take the whole configuration record and read only the
// fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ogv_pkg.sv" -match "*c*"
