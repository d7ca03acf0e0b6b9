# Structure decoder unit test

include dv/unit/bench.mk

DECODE_TEST_DIR := $(BUILD)/test-decode
DECODE_SEEDS := dv/tests/cases/decode_seeds.txt
DECODE_SRC := rtl/mw_decode.v rtl/mw_decode_window.v rtl/mw_decode_entry.v rtl/mw_decode_item.v \
	rtl/mw_decode_scan.v rtl/mw_decode_out.v rtl/mw_decode_order.v rtl/mw_fifo.v rtl/mw_ram_1r1w.v \
	dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v \
	dv/models/fakeregfile_32x46.v dv/chk/mw_decode_chk.sv \
	$(wildcard dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_1r1w_chk.sv)
DECODE_VFLAGS := --cc --exe --build -j 2 --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	-Irtl --top-module mw_decode -CFLAGS -O1 -CFLAGS -I$(abspath sw/include)

.PHONY: test-decode test-decode-16 test-decode-4

test-decode: test-decode-16 test-decode-4
	@echo "test-decode: PASS"

test-decode-16 test-decode-4: test-decode-%:
	$(call unit_build,test-decode,$(DECODE_TEST_DIR)/lanes$*,$(DECODE_TEST_DIR)/lanes$*/build.log,$(DECODE_VFLAGS) \
		-GLANES=$* -CFLAGS -DTB_LANES=$* -o Vtb $(DECODE_SRC) dv/unit/decode/tb_decode.cpp)
	$(call unit_run,test-decode,$(DECODE_TEST_DIR)/lanes$*/run.log,$(DECODE_TEST_DIR)/lanes$*/Vtb $(DECODE_SEEDS))
