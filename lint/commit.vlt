`verilator_config
// Unused outputs of common cells are left open on purpose: the first-entry
// and first-lane finders need only the index, and the history-restore decode
// needs only the uncorrectable status (the word is written back as stored).
lint_off -rule PINCONNECTEMPTY -file "*rtl/commit/ogv_commit_hb_bank.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/commit/ogv_commit_hb.sv"
// The history-buffer control takes the whole allocated uop and reads only the
// fields of the save decision (unit, trap enables, pre-status, destination).
lint_off -rule UNUSEDSIGNAL -file "*rtl/commit/ogv_commit_hb.sv" -match "*alloc_uop_i*"
// Bit 0 of dst_beats + 1 is the parity of the bank-1 count, not a count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/commit/ogv_commit_hb.sv" -match "*dst_inc*"
