// Issue unit: scoreboard, issue, FMA sequencers (paths from the repository
// root). Needs rtl/pkg and the common cells (rtl/common/common.f) ahead of it,
// and rtl/fma/pipe.f (ogv_fma_beat_if) in the same compilation.
rtl/issue/ogv_issue_pkg.sv
rtl/issue/ogv_issue_sb.sv
rtl/issue/ogv_issue_dec.sv
rtl/issue/ogv_fma_red_seq.sv
rtl/issue/ogv_fma_seq.sv
rtl/issue/ogv_issue_pick.sv
rtl/issue/ogv_issue_cg.sv
rtl/issue/ogv_issue.sv
