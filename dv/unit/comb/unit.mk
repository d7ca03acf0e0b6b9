# Cross-lane combiner unit test

include dv/unit/bench.mk

COMB_TEST_DIR := $(BUILD)/test-comb
COMB_SEEDS := $(shell cat dv/tests/cases/comb_seeds.txt)
COMB_RTL := rtl/mw_comb.v rtl/mw_comb_order.v rtl/mw_comb_free.v rtl/mw_comb_pick.v \
	rtl/mw_comb_scan.v rtl/mw_comb_lane.v rtl/mw_fifo.v rtl/mw_ram_1r1w.v rtl/mw_fp_add.v rtl/mw_fp_unpack.v \
	rtl/mw_fp_round.v rtl/mw_fp_lzc.v rtl/mw_fp_csa.v $(wildcard dv/models/fakeregfile_*.v)
COMB_CHK := dv/chk/mw_comb_chk.sv dv/chk/mw_comb_free_chk.sv dv/chk/mw_fifo_chk.sv dv/chk/mw_fp_chk.sv \
	dv/chk/mw_ram_1r1w_chk.sv
COMB_VFLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-fatal -Irtl -Idv/chk \
	--top-module mw_comb -CFLAGS "-O1 -ffp-contract=off"

.PHONY: test-comb test-comb-16 test-comb-4

test-comb: test-comb-16 test-comb-4
	@echo "test-comb: PASS"

test-comb-16 test-comb-4: test-comb-%:
	$(call unit_build,test-comb,$(COMB_TEST_DIR)/lanes$*,$(COMB_TEST_DIR)/lanes$*/build.log,$(COMB_VFLAGS) \
		-GLANES=$* -CFLAGS -DTB_LANES=$* -o Vtb $(COMB_RTL) $(COMB_CHK) dv/unit/comb/tb_comb.cpp)
	@set -e; for seed in $(COMB_SEEDS); do \
		echo "test-comb: running $* lanes, seed $$seed"; \
		$(COMB_TEST_DIR)/lanes$*/Vtb $$seed; done
