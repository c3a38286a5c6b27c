// Checkers of the common cells and their bind statements (paths from the
// repository root). Compile after common.f.
rtl/common/chk/ogv_fifo_chk.sv
rtl/common/chk/ogv_arb_chk.sv
rtl/common/chk/ogv_credit_chk.sv
rtl/common/chk/ogv_sync_pulse_chk.sv
rtl/common/chk/ogv_sync_handshake_chk.sv
rtl/common/chk/common_bind.sv
