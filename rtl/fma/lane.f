// FMA lane and the floating-point helpers (paths from the repository root).
// Needs rtl/pkg/ogv_pkg.sv and rtl/common/ogv_lzc.sv (rtl/common/common.f)
// ahead of these files.
rtl/fpu_common/ogv_fpu_pkg.sv
rtl/fpu_common/ogv_fp_unpack.sv
rtl/fpu_common/ogv_fp_add_pp.sv
rtl/fpu_common/ogv_fp_round_core.sv
rtl/fpu_common/ogv_fp_round_rchk.sv
rtl/fpu_common/ogv_fp_round.sv
rtl/fpu_common/ogv_fp_res_chk.sv
rtl/fma/ogv_fma_lane_pkg.sv
rtl/fma/ogv_fma_format.sv
rtl/fma/ogv_fma_dot_fmt.sv
rtl/fma/ogv_fma_booth_enc.sv
rtl/fma/ogv_fma_mul_pp.sv
rtl/fma/ogv_fma_csa_tree.sv
rtl/fma/ogv_fma_mul.sv
rtl/fma/ogv_fma_dot_sum.sv
rtl/fma/ogv_fma_dot_zero.sv
rtl/fma/ogv_fma_align.sv
rtl/fma/ogv_fma_lza.sv
rtl/fma/ogv_fma_add.sv
rtl/fma/ogv_fma_norm_amt.sv
rtl/fma/ogv_fma_norm.sv
rtl/fma/ogv_fma_res_mulop.sv
rtl/fma/ogv_fma_res_path.sv
rtl/fma/ogv_fma_res_dot.sv
rtl/fma/ogv_fma_res_ctl.sv
rtl/fma/ogv_fma_lane_fmt.sv
rtl/fma/ogv_fma_lane_mul.sv
rtl/fma/ogv_fma_lane_add.sv
rtl/fma/ogv_fma_lane_rnd.sv
rtl/fma/ogv_fma_lane_res.sv
rtl/fma/ogv_fma_lane.sv
