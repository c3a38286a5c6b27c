// Common cells of the history buffer for the commit unit bench (paths from
// the repository root): the package, the first-entry finders, the RAM
// wrapper and the SECDED decoder (with its encoder). ogv_fifo comes from the bench runner.
rtl/common/ogv_common_pkg.sv
rtl/common/ogv_arb_fixed.sv
rtl/common/ogv_ram_1wnr.sv
rtl/common/ogv_ram_1wnr_macro.sv
rtl/common/ogv_ram_1wnr_shape.sv
rtl/common/ogv_secded_enc.sv
rtl/common/ogv_secded_dec.sv
