// Bound assertion checkers of the issue unit and the FMA pipes, and their bind
// statements (simulation only). Compile after issue.f and pipe.f.
rtl/issue/ogv_issue_chk.sv
rtl/issue/ogv_issue_sb_chk.sv
rtl/fma/ogv_fma_pipe_chk.sv
rtl/fma/ogv_fma_lane_chk.sv
rtl/issue/ogv_fma_red_chk.sv
rtl/fma/ogv_fma_dot_chk.sv
rtl/issue/ogv_issue_bind.sv
rtl/issue/ogv_fma_red_bind.sv
