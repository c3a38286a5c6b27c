[tasks]
p53
p24

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
p53: read_slang -G PREC=53 ogv_pkg.sv ogv_fpu_pkg.sv ogv_residue15.sv ogv_fp_res_chk.sv ogv_fma_res_path.sv ogv_fma_res_far_formal.sv --top ogv_fma_res_far_formal
p24: read_slang -G PREC=24 ogv_pkg.sv ogv_fpu_pkg.sv ogv_residue15.sv ogv_fp_res_chk.sv ogv_fma_res_path.sv ogv_fma_res_far_formal.sv --top ogv_fma_res_far_formal
prep -flatten -top ogv_fma_res_far_formal

[files]
../../../rtl/pkg/ogv_pkg.sv
../../../rtl/fpu_common/ogv_fpu_pkg.sv
../../../rtl/common/ogv_residue15.sv
../../../rtl/fpu_common/ogv_fp_res_chk.sv
../../../rtl/fma/ogv_fma_res_path.sv
ogv_fma_res_far_formal.sv
