`verilator_config
// scrub_pause is the quiesce sequencer's pause of the register-file scrubber,
// which this build does not have (clock gating chapter, Scrubber pause
// contract); the scrubber is its receiver.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*scrub_pause*"
// The VRF's injection acknowledgement is for its own testbench; the safety
// manager's request is one-shot and needs no acknowledgement.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*vrf_inj_applied*"
// The residue-injection fields (pipe, block, sub) of the injection request
// have no consumer until the FMA residue checkers are built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*'inject'*"
