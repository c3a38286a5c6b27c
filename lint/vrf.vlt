`verilator_config
// Unused outputs of common cells (grant vector or index) are left open on
// purpose where only the other form of the grant is needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/vrf/ogv_vrf.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/wb/ogv_wb.sv"
// The decoder syndrome is not needed by the VRF (ce/ue carry the status).
lint_off -rule UNUSEDSIGNAL -file "*rtl/vrf/ogv_vrf_bank.sv" -match "*syndrome*"
// Client and operand index names are for the units that connect to the VRF.
lint_off -rule UNUSEDPARAM -file "*rtl/vrf/ogv_vrf_pkg.sv"
