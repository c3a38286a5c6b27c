// Common cells (paths from the repository root). The package comes first.
rtl/common/ogv_common_pkg.sv
rtl/common/ogv_fifo.sv
rtl/common/ogv_fifo_ram.sv
rtl/common/ogv_arb_fixed.sv
rtl/common/ogv_arb_rr.sv
rtl/common/ogv_credit.sv
rtl/common/ogv_sync_bit.sv
rtl/common/ogv_sync_pulse.sv
rtl/common/ogv_sync_handshake.sv
rtl/common/ogv_rst_sync.sv
rtl/common/ogv_ram_1rw.sv
rtl/common/ogv_ram_1rw_macro.sv
rtl/common/ogv_ram_1rw_shape.sv
rtl/common/ogv_ram_1wnr.sv
rtl/common/ogv_ram_1wnr_macro.sv
rtl/common/ogv_ram_1wnr_shape.sv
rtl/common/ogv_clk_gate.sv
rtl/common/ogv_secded_enc.sv
rtl/common/ogv_secded_dec.sv
rtl/common/ogv_residue15.sv
rtl/common/ogv_lzc.sv
