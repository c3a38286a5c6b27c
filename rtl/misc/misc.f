// Misc and convert pipe (paths from the repository root). Needs
// rtl/pkg/ogv_pkg.sv, the common cells and the floating-point helpers of
// rtl/fma/lane.f (ogv_fpu_pkg, ogv_fp_unpack, ogv_fp_add_pp, ogv_fp_round)
// ahead of these files.
rtl/misc/ogv_misc_pkg.sv
rtl/misc/ogv_misc_fp8_unpack.sv
rtl/misc/ogv_misc_cvt_slot.sv
rtl/misc/ogv_misc_cvt.sv
rtl/misc/ogv_misc_elem.sv
rtl/misc/ogv_misc_lane.sv
rtl/misc/ogv_misc_seq.sv
rtl/misc/ogv_misc.sv
