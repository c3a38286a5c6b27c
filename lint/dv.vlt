`verilator_config
// Waivers for the protocol checkers in dv/assert. None are needed: with the
// design and its bound checkers (rtl/ogv_top.f, rtl/ogv_chk.f) and the
// dv/assert files in the order of dv/tests/top/run.py, verilator --lint-only
// -Wall and slang are clean in both configurations. Add a waiver here only
// with the file, the rule and the reason.
