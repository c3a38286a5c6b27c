// Bound checkers of the safety manager (paths from the repository root).
rtl/safety/ogv_safety_chk.sv
