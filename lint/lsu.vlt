`verilator_config
// Load-store unit. Records (uop, access descriptor) are read field by field;
// the fields a sub-unit does not need are intentionally left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_ld_ctl.sv" -match "*'lq_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_st_ctl.sv" -match "*'uop_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_st_ctl.sv" -match "*'rdsc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_ld_data.sv" -match "*'rd_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_ld_data.sv" -match "*'wd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_st_axi.sv" -match "*'ad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_st_axi.sv" -match "*'wd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_scan.sv" -match "*'in_desc_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_ld_ar.sv" -match "*'desc_i'*"
// The sizing functions read one or two fields of the configuration record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/ogv_lsu_pkg.sv" -match "*function variable*"
