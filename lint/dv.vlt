`verilator_config
// Waivers for the protocol checkers in dv/assert. None are needed: the
// checkers are clean under -Wall in both configurations. Add a waiver here only
// with the file, the rule and the reason.
