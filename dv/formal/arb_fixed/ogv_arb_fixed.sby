[tasks]
n1
n5
n8

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 ogv_arb_fixed.sv ogv_arb_fixed_formal.sv --top ogv_arb_fixed_formal
n5: read_slang -G N=5 ogv_arb_fixed.sv ogv_arb_fixed_formal.sv --top ogv_arb_fixed_formal
n8: read_slang -G N=8 ogv_arb_fixed.sv ogv_arb_fixed_formal.sv --top ogv_arb_fixed_formal
prep -top ogv_arb_fixed_formal

[files]
../../../rtl/common/ogv_arb_fixed.sv
ogv_arb_fixed_formal.sv
