# FIFO unit test

include dv/unit/bench.mk

FIFO_TEST_DIR := $(BUILD)/test-fifo
FIFO_TEST_SRC := dv/unit/fifo/tb_fifo.sv rtl/mw_fifo.v rtl/mw_ram_1r1w.v \
	dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_1r1w_chk.sv \
	dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v \
	dv/models/fakeregfile_32x46.v

.PHONY: test-fifo
test-fifo:
	$(call unit_sv_bench,test-fifo,tb_fifo,$(FIFO_TEST_DIR)/obj,$(FIFO_TEST_DIR)/,$(FIFO_TEST_SRC))
