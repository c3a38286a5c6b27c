// Load-store unit (paths from the repository root). Needs rtl/pkg and
// rtl/common/common.f first.
rtl/lsu/ogv_lsu_pkg.sv
rtl/lsu/ogv_lsu_rot.sv
rtl/lsu/ogv_lsu_mpu.sv
rtl/lsu/ogv_lsu_scan.sv
rtl/lsu/ogv_lsu_ld_eaq.sv
rtl/lsu/ogv_lsu_ld_ar.sv
rtl/lsu/ogv_lsu_ld_carry.sv
rtl/lsu/ogv_lsu_ld_slots.sv
rtl/lsu/ogv_lsu_ld_ctl.sv
rtl/lsu/ogv_lsu_xpose.sv
rtl/lsu/ogv_lsu_ld_seg.sv
rtl/lsu/ogv_lsu_ld_data.sv
rtl/lsu/ogv_lsu_idx.sv
rtl/lsu/ogv_lsu_rd_share.sv
rtl/lsu/ogv_lsu_st_fwd.sv
rtl/lsu/ogv_lsu_st_seg.sv
rtl/lsu/ogv_lsu_st_ctl.sv
rtl/lsu/ogv_lsu_st_axi.sv
rtl/lsu/ogv_lsu.sv
