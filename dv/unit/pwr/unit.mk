# Unit test of mw_pwr: `make test-pwr` builds in $(BUILD)/test-pwr and runs;
# the run prints PASS or FAIL and exits non-zero on failure.

VERILATOR ?= verilator
BUILD ?= build

PWR_TEST_DIR := $(BUILD)/test-pwr
PWR_TEST_SRC := dv/unit/pwr/tb_pwr.sv rtl/mw_pwr.v rtl/mw_sync.v rtl/mw_clk_gate.v \
	dv/chk/mw_pwr_chk.sv dv/chk/mw_pwr_q_chk.sv dv/chk/mw_sync_chk.sv dv/chk/mw_clk_gate_chk.sv dv/chk/mw_en_probe.sv

.PHONY: test-pwr
test-pwr:
	@mkdir -p $(PWR_TEST_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		-Irtl --top-module tb_pwr -Mdir $(PWR_TEST_DIR)/obj -o tb_pwr \
		$(PWR_TEST_SRC) > $(PWR_TEST_DIR)/build.log 2>&1 \
		|| { cat $(PWR_TEST_DIR)/build.log; echo FAIL; exit 1; }
	@$(PWR_TEST_DIR)/obj/tb_pwr > $(PWR_TEST_DIR)/run.log 2>&1; rc=$$?; \
		cat $(PWR_TEST_DIR)/run.log; \
		if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(PWR_TEST_DIR)/run.log \
			|| grep -q -e '^FAIL' -e '%Error' $(PWR_TEST_DIR)/run.log; then \
			echo FAIL; exit 1; fi
