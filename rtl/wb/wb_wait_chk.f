// Bounded-wait checker of the writeback network, bound at the unit level only
// (it needs the issue logic's bank hold; simulation only).
rtl/wb/ogv_wb_wait_chk.sv
rtl/wb/ogv_wb_wait_bind.sv
