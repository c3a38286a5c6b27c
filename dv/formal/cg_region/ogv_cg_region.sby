[tasks]
h8
h2
h3

[options]
mode prove
h8: depth 12
h2: depth 6
h3: depth 6

[engines]
smtbmc yices

[script]
h8: read_slang ogv_pkg.sv ogv_clk_gate.sv ogv_cg_region.sv ogv_cg_region_formal.sv --top ogv_cg_region_formal
h2: read_slang -G HOLD=2 ogv_pkg.sv ogv_clk_gate.sv ogv_cg_region.sv ogv_cg_region_formal.sv --top ogv_cg_region_formal
h3: read_slang -G HOLD=3 ogv_pkg.sv ogv_clk_gate.sv ogv_cg_region.sv ogv_cg_region_formal.sv --top ogv_cg_region_formal
prep -flatten -top ogv_cg_region_formal

[files]
../../../rtl/pkg/ogv_pkg.sv
../../../rtl/common/ogv_clk_gate.sv
../../../rtl/top/ogv_cg_region.sv
ogv_cg_region_formal.sv
