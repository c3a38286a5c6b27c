// Bound checkers of the register block (paths from the repository root).
rtl/regs/ogv_regs_file_chk.sv
