[tasks]
edge
safety

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
edge: read_slang -G CONFIG=0 ogv_pkg.sv ogv_vrf_pkg.sv ogv_vrf_scrub.sv ogv_vrf_scrub_formal.sv --top ogv_vrf_scrub_formal
safety: read_slang -G CONFIG=1 ogv_pkg.sv ogv_vrf_pkg.sv ogv_vrf_scrub.sv ogv_vrf_scrub_formal.sv --top ogv_vrf_scrub_formal
prep -flatten -top ogv_vrf_scrub_formal

[files]
../../../rtl/pkg/ogv_pkg.sv
../../../rtl/vrf/ogv_vrf_pkg.sv
../../../rtl/vrf/ogv_vrf_scrub.sv
ogv_vrf_scrub_formal.sv
