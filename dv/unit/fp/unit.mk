# Floating-point adder and multiplier unit tests

include dv/unit/bench.mk

PYTHON ?= python3

FP_UNIT_DIR := dv/unit/fp
FP_SEEDS := $(shell cat dv/tests/cases/fp_seeds.txt)
FP_RTL := rtl/mw_fp_unpack.v rtl/mw_fp_round.v rtl/mw_fp_lzc.v rtl/mw_fp_csa.v
FP_VFLAGS := -Wall -Wno-fatal --cc --exe --build -j 2 --assert -Irtl -Idv/chk \
	--prefix Vdut -CFLAGS "-O1 -ffp-contract=off"

.PHONY: test-fp-add test-fp-mul

test-fp-add test-fp-mul: test-fp-%:
	$(call unit_build,test-fp-$*,$(BUILD)/test-fp-$*/obj,$(BUILD)/test-fp-$*/build.log,$(FP_VFLAGS) \
		--top-module mw_fp_$* rtl/mw_fp_$*.v $(FP_RTL) dv/chk/mw_fp_chk.sv $(FP_UNIT_DIR)/tb_fp.cpp -o Vtb)
	@set -e; for seed in $(FP_SEEDS); do \
		$(PYTHON) $(FP_UNIT_DIR)/gen_vectors.py $* --seed $$seed \
			--out $(BUILD)/test-fp-$*/vectors_$$seed.txt; \
		$(BUILD)/test-fp-$*/obj/Vtb fp_$*_seed$$seed \
			$$(sed -n 's/^`define MW_FP_$(shell echo $* | tr a-z A-Z)_LAT //p' rtl/mw_defs.vh) \
			$(BUILD)/test-fp-$*/vectors_$$seed.txt $$seed; \
	done
	@echo "test-fp-$*: PASS"
