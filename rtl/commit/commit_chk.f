// Bound checkers of the commit unit (paths from the repository root).
rtl/commit/ogv_commit_chk.sv
rtl/commit/ogv_commit_hb_chk.sv
rtl/commit/ogv_commit_hb_ctl_chk.sv
