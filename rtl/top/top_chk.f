// Unit-boundary checkers of ogv_top and their bind statements (simulation
// only). Compile after the design.
rtl/top/ogv_top_uop_chk.sv
rtl/top/ogv_top_shrd_chk.sv
rtl/top/ogv_top_fma_rd_chk.sv
rtl/top/ogv_top_bnd_bind.sv
rtl/top/ogv_cg_chk.sv
rtl/top/ogv_cg_top_chk.sv
rtl/top/ogv_quiesce_chk.sv
rtl/top/ogv_cg_bind.sv
