# Descriptor fetch unit test

include dv/unit/bench.mk

DSC_TEST_DIR := $(BUILD)/test-dsc
DSC_TEST_SRC := dv/unit/dsc/tb_dsc.sv rtl/mw_cmd_dsc.v dv/chk/mw_cmd_chk.sv

.PHONY: test-dsc
test-dsc:
	$(call unit_sv_bench,test-dsc,tb_dsc,$(DSC_TEST_DIR)/obj,$(DSC_TEST_DIR)/,$(DSC_TEST_SRC),-j 2)
