# Stream fetch unit test

include dv/unit/bench.mk

FETCH_BUILD := $(BUILD)/test-fetch
FETCH_SEEDS := dv/tests/cases/fetch_seeds.txt
FETCH_SRC := \
	rtl/mw_fetch.v \
	rtl/mw_fanout_buf.v \
	rtl/mw_reset_gate.v \
	rtl/mw_fetch_stream.v \
	rtl/mw_fetch_stage.v \
	rtl/mw_fetch_block.v \
	rtl/mw_fetch_chunk.v \
	rtl/mw_rd_mgr.v \
	rtl/mw_fifo.v \
	rtl/mw_ram_1r1w.v \
	dv/models/fakeregfile_128x64.v \
	dv/models/fakeregfile_64x64.v \
	dv/models/fakeregfile_32x46.v \
	dv/chk/mw_fetch_chk.sv \
	dv/chk/mw_rd_mgr_chk.sv \
	dv/chk/mw_rd_mgr_axi_chk.sv \
	$(wildcard dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_1r1w_chk.sv)
FETCH_VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	-Irtl --top-module mw_fetch -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Lanes, read ports, tile entries and the tests to run, per build
FETCH_small := 4 2 4096
FETCH_large := 16 8 16384
FETCH_RUN_small := all
FETCH_RUN_large := rate bulk random rlast

.PHONY: test-fetch test-fetch-small test-fetch-large

test-fetch: test-fetch-small test-fetch-large
	@echo "test-fetch: PASS"

test-fetch-small test-fetch-large: test-fetch-%:
	$(call unit_build,test-fetch,$(FETCH_BUILD)/$*,$(FETCH_BUILD)/$*/build.log,$(FETCH_VFLAGS) \
		-GLANES=$(word 1,$(FETCH_$*)) -GRD_PORTS=$(word 2,$(FETCH_$*)) \
		-GTILE_ENTRIES=$(word 3,$(FETCH_$*)) -CFLAGS -DTB_LANES=$(word 1,$(FETCH_$*)) \
		-o Vtb $(FETCH_SRC) $(abspath dv/unit/fetch/fetch_tb.cpp))
	@echo "test-fetch: running the $* build"
	@for t in $(FETCH_RUN_$*); do \
		$(FETCH_BUILD)/$*/Vtb $$t $(FETCH_SEEDS) || { echo "test-fetch: FAIL ($* build, $$t)"; exit 1; }; \
	done
