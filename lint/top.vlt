`verilator_config
// test_en_i is the architecture's clock-gate test enable; the clock gates of
// idle pipes that would use it are not part of this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*test_en_i*"
// The VRF's injection acknowledgement is for its own testbench; the safety
// manager's request is one-shot and needs no acknowledgement.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*vrf_inj_applied*"
// The residue-injection fields (pipe, block, sub) of the injection request
// have no consumer until the FMA residue checkers are built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*'inject'*"
// The VRF scrubber's idle status is for the quiesce handshake (the scrubber
// pauses before the unit quiesces), which is not part of this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*scrub_idle*"
