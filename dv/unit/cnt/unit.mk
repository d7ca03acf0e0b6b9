# Counter unit test

include dv/unit/bench.mk

CNT_TEST_DIR := $(BUILD)/test-cnt
CNT_TEST_SRC := dv/unit/cnt/tb_cnt.sv rtl/mw_cmd_cnt.v dv/chk/mw_cmd_chk.sv

# The bench reads the counters at the offsets of the software header
.PHONY: test-cnt
test-cnt:
	$(PYTHON) dv/packer/mw_header.py --sv $(CNT_TEST_DIR)/mw_spmv_regs.svh
	$(call unit_sv_bench,test-cnt,tb_cnt,$(CNT_TEST_DIR)/obj,$(CNT_TEST_DIR)/,$(CNT_TEST_SRC),-j 2 -I$(CNT_TEST_DIR))
