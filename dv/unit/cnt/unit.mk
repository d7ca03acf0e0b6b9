# Counter unit test

include dv/unit/bench.mk

CNT_TEST_DIR := $(BUILD)/test-cnt
CNT_TEST_SRC := dv/unit/cnt/tb_cnt.sv rtl/mw_cmd_cnt.v dv/chk/mw_cmd_chk.sv

.PHONY: test-cnt
test-cnt:
	$(call unit_sv_bench,test-cnt,tb_cnt,$(CNT_TEST_DIR)/obj,$(CNT_TEST_DIR)/,$(CNT_TEST_SRC),-j 2)
