// Commit unit (paths from the repository root). Needs rtl/pkg and
// rtl/common/common.f first.
rtl/commit/ogv_commit_pkg.sv
rtl/commit/ogv_commit_cq.sv
rtl/commit/ogv_commit_hb_bank.sv
rtl/commit/ogv_commit_hb.sv
rtl/commit/ogv_commit.sv
