`verilator_config

// Waivers for the shipped builds, each with its reason

// The cross-lane combiner that consumes the decoder's segment order is not
// in the RTL yet, so the order stream ends at the top level.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_spmv_top.v" -match "*'order_*"

// Bank sleep is not in the RTL yet, so CTRL.SLEEP_EN drives nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_spmv_top.v" -match "*'sleep_en'*"

// The x buffer has no SECDED ports yet, and the sequencer takes no y error
// entry yet, so these end at the top level.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_spmv_top.v" -match "*'xecc_inject'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_spmv_top.v" -match "*'yecc_err_entry'*"
