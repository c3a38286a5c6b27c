`verilator_config
// The VRF's injection acknowledgement is for its own testbench; the safety
// manager's request is one-shot and needs no acknowledgement.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ogv_top.sv" -match "*vrf_inj_applied*"
