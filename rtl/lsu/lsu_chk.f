// Load-store unit bound checkers (simulation only; after lsu.f).
rtl/lsu/ogv_lsu_ld_chk.sv
rtl/lsu/ogv_lsu_st_chk.sv
rtl/lsu/ogv_lsu_port_chk.sv
rtl/lsu/ogv_lsu_wr_chk.sv
rtl/lsu/ogv_lsu_buf_chk.sv
rtl/lsu/ogv_lsu_idx_chk.sv
rtl/lsu/ogv_lsu_carry_chk.sv
rtl/lsu/ogv_lsu_fwd_chk.sv
rtl/lsu/ogv_lsu_seg_ld_chk.sv
rtl/lsu/ogv_lsu_seg_st_chk.sv
rtl/lsu/ogv_lsu_seg_gather_chk.sv
rtl/lsu/ogv_lsu_bind.sv
