`verilator_config

// Waivers for the shipped builds, each with its reason

// Bank sleep is not in the RTL yet, so CTRL.SLEEP_EN drives nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_spmv_top.v" -match "*'sleep_en'*"

