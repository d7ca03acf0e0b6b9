# Power manager unit test

include dv/unit/bench.mk

PWR_TEST_DIR := $(BUILD)/test-pwr
PWR_TEST_SRC := dv/unit/pwr/tb_pwr.sv rtl/mw_pwr.v rtl/mw_sync.v rtl/mw_clk_gate.v \
	dv/chk/mw_pwr_chk.sv dv/chk/mw_pwr_q_chk.sv dv/chk/mw_sync_chk.sv dv/chk/mw_clk_gate_chk.sv dv/chk/mw_en_probe.sv

.PHONY: test-pwr
test-pwr:
	$(call unit_sv_bench,test-pwr,tb_pwr,$(PWR_TEST_DIR)/obj,$(PWR_TEST_DIR)/,$(PWR_TEST_SRC))
