[tasks]
m5
m5i2
m8
m1

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
m5: read_slang -G MAX=5 ogv_credit.sv ogv_credit_formal.sv --top ogv_credit_formal
m5i2: read_slang -G MAX=5 -G INIT=2 ogv_credit.sv ogv_credit_formal.sv --top ogv_credit_formal
m8: read_slang -G MAX=8 ogv_credit.sv ogv_credit_formal.sv --top ogv_credit_formal
m1: read_slang -G MAX=1 ogv_credit.sv ogv_credit_formal.sv --top ogv_credit_formal
prep -top ogv_credit_formal

[files]
../../../rtl/common/ogv_credit.sv
ogv_credit_formal.sv
