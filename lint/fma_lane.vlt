`verilator_config
// FMA lane and the floating-point helpers.
// The operand class record also carries the subnormal bit for the classify
// and convert users; the FMA formatter folds subnormals into the significand.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_format.sv" -match "*'cls_*"
// Bits that are zero or meaningless by construction: the sign position of
// r = prod + ~add is read from the +1 sum; the transfer bit below the LSB
// has no position below it; the group propagate of the prefix adder's top
// bit has no carry position above it; the top bit of the rounder's shifted
// significand is always zero; the biased exponent is formed at the internal
// width and only its field bits are packed (out-of-range values give the
// overflow encodings).
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_add.sv" -match "*'sum0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lza.sv" -match "*'tr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu_common/ogv_fp_add_pp.sv" -match "*'grp_p_top'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu_common/ogv_fp_round_core.sv" -match "*'shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu_common/ogv_fp_round_core.sv" -match "*'exp_biased'*"
// The lane's product bits above the high 32-bit product, the upper halves of
// the 32-bit rounders' results (always zero), the control fields a later
// stage no longer needs are left unread; synthesis removes their registers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lane_mul.sv" -match "*'prod_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lane_add.sv" -match "*'res_lo_s5'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lane_add.sv" -match "*'res_hi_s5'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lane_res.sv" -match "*'ctl_n_s5_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fma/ogv_fma_lane_res.sv" -match "*'ctl_w_s5_i'*"
