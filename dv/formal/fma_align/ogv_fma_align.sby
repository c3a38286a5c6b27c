[tasks]
p53
p24

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
p53: read_slang -G PREC=53 ogv_pkg.sv ogv_fpu_pkg.sv ogv_lzc.sv ogv_fp_unpack.sv ogv_fp_add_pp.sv ogv_fma_format.sv ogv_fma_align.sv ogv_fma_align_formal.sv --top ogv_fma_align_formal
p24: read_slang -G PREC=24 ogv_pkg.sv ogv_fpu_pkg.sv ogv_lzc.sv ogv_fp_unpack.sv ogv_fp_add_pp.sv ogv_fma_format.sv ogv_fma_align.sv ogv_fma_align_formal.sv --top ogv_fma_align_formal
prep -top ogv_fma_align_formal

[files]
../../../rtl/pkg/ogv_pkg.sv
../../../rtl/fpu_common/ogv_fpu_pkg.sv
../../../rtl/common/ogv_lzc.sv
../../../rtl/fpu_common/ogv_fp_unpack.sv
../../../rtl/fpu_common/ogv_fp_add_pp.sv
../../../rtl/fma/ogv_fma_format.sv
../../../rtl/fma/ogv_fma_align.sv
ogv_fma_align_formal.sv
