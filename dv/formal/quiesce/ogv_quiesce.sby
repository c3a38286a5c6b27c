[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang ogv_quiesce.sv ogv_quiesce_formal.sv --top ogv_quiesce_formal
prep -flatten -top ogv_quiesce_formal

[files]
../../../rtl/top/ogv_quiesce.sv
ogv_quiesce_formal.sv
