[tasks]
n3
n4
n5

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
n3: read_slang -G N=3 ogv_arb_fixed.sv ogv_arb_rr.sv ogv_arb_rr_formal.sv --top ogv_arb_rr_formal
n4: read_slang -G N=4 ogv_arb_fixed.sv ogv_arb_rr.sv ogv_arb_rr_formal.sv --top ogv_arb_rr_formal
n5: read_slang -G N=5 ogv_arb_fixed.sv ogv_arb_rr.sv ogv_arb_rr_formal.sv --top ogv_arb_rr_formal
prep -top ogv_arb_rr_formal

[files]
../../../rtl/common/ogv_arb_fixed.sv
../../../rtl/common/ogv_arb_rr.sv
ogv_arb_rr_formal.sv
