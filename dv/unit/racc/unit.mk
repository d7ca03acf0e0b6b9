# Row accumulator unit test

include dv/unit/bench.mk

RACC_UNIT_DIR := dv/unit/racc
RACC_PARAMS ?=
RACC_SEEDS := $(shell cat dv/tests/cases/racc_seeds.txt)
RACC_RTL := rtl/mw_racc.v rtl/mw_racc_ctx.v rtl/mw_racc_pool.v rtl/mw_racc_rob.v rtl/mw_fp_add.v rtl/mw_fp_unpack.v rtl/mw_fp_round.v \
	rtl/mw_fp_lzc.v rtl/mw_fp_csa.v
RACC_CHK := dv/chk/mw_racc_chk.sv dv/chk/mw_fp_chk.sv

.PHONY: test-racc

test-racc:
	$(call unit_build,test-racc,$(BUILD)/test-racc/obj,$(BUILD)/test-racc/build.log,-Wall -Wno-fatal --cc --exe \
		--build -j 2 --assert -Irtl -Idv/chk $(RACC_PARAMS) --top-module mw_racc -CFLAGS "-O1 -ffp-contract=off" \
		$(RACC_RTL) $(RACC_CHK) $(RACC_UNIT_DIR)/tb_racc.cpp -o Vtb)
	@set -e; for seed in $(RACC_SEEDS); do $(BUILD)/test-racc/obj/Vtb $$seed; done
	@echo "test-racc: PASS"
