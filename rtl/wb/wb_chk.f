// Bound assertion checker of the writeback network (simulation only).
rtl/wb/ogv_wb_chk.sv
rtl/wb/ogv_wb_scrub_chk.sv
rtl/wb/ogv_wb_bind.sv
