// Writeback network (paths from the repository root). Needs rtl/vrf/vrf.f
// (ogv_vrf_pkg, ogv_vrf_bank_if) and the common cells.
rtl/wb/ogv_wb.sv
