// Register block and safety manager (paths from the repository root).
// Needs rtl/pkg (ogv_pkg, ogv_axil_if, ogv_regs_if, ogv_fault_if) and
// rtl/common/common.f.
rtl/safety/ogv_safety_pkg.sv
rtl/regs/ogv_regs_pkg.sv
rtl/safety/ogv_safety_regs_if.sv
rtl/regs/ogv_regs_axil.sv
rtl/regs/ogv_regs_file.sv
rtl/regs/ogv_regs.sv
rtl/safety/ogv_safety.sv
