[tasks]
d3
d4
d1

[options]
mode prove
d3: depth 6
d4: depth 6
d1: depth 4

[engines]
smtbmc yices

[script]
d3: read_slang -G DEPTH=3 ogv_fifo.sv ogv_fifo_formal.sv --top ogv_fifo_formal
d4: read_slang -G DEPTH=4 ogv_fifo.sv ogv_fifo_formal.sv --top ogv_fifo_formal
d1: read_slang -G DEPTH=1 ogv_fifo.sv ogv_fifo_formal.sv --top ogv_fifo_formal
prep -top ogv_fifo_formal

[files]
../../../rtl/common/ogv_fifo.sv
ogv_fifo_formal.sv
