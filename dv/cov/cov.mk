# Line, branch and functional coverage

COV_DIR := $(BUILD)/cov
COV_DATA := $(abspath $(COV_DIR))/data
COV_WAIVERS := dv/cov/waivers.txt
COV_VERILATOR = $(VERILATOR) --coverage-line +define+MW_COV_TOP=$(COV_TOP) \
	$(abspath dv/cov/mw_cov_dump.sv) $(abspath dv/cov/mw_cov_dump.cpp)

# Unit tests and the tops their benches bind the coverage dump to
# The decoder and fetch benches never call the model's final(), so the dump cannot run in them.
COV_UNITS := test-fifo:tb_fifo test-fp-add:mw_fp_add test-fp-mul:mw_fp_mul test-racc:mw_racc \
	test-comb:mw_comb test-xbuf:tb_xbuf test-ybuf:tb_ybuf test-pwr:tb_pwr test-cnt:tb_cnt test-dsc:tb_dsc
cov_unit_test = $(word 1,$(subst :, ,$(1)))
cov_unit_top = $(word 2,$(subst :, ,$(1)))

# Top-level harnesses with line and branch coverage, in their own folders
# They are compiled at -O1 because the coverage counters make the per-cycle code so large
# that -O2 took most of the large build's time. The points are placed by Verilator, so the
# C++ optimization level does not change them.
COV_TB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_OPT_PLAIN := $(TB_OPT)
TB_OPT := $(COV_TB_OPT)
$(eval $(call tb_build,cov-large,--coverage-line $(TB_RTL_LARGE),-DTB_LANES=16 -DTB_RD_PORTS=8 -DTB_TILE_ENTRIES=16384))
$(eval $(call tb_build,cov-small,--coverage-line $(TB_RTL_SMALL),-DTB_LANES=4 -DTB_RD_PORTS=2 -DTB_TILE_ENTRIES=4096))
TB_OPT := $(TB_OPT_PLAIN)

.PHONY: coverage cov-units cov-top-large cov-top-small tb-cov-large tb-cov-small

tb-cov-large: $(BUILD)/tb-cov-large/Vmw_spmv_top
tb-cov-small: $(BUILD)/tb-cov-small/Vmw_spmv_top

coverage: cov-units cov-top-large cov-top-small
	$(PYTHON) dv/cov/cov_report.py --data $(COV_DATA) --waivers $(COV_WAIVERS) --out $(COV_DIR) \
		--suites "$(foreach unit,$(COV_UNITS),$(call cov_unit_test,$(unit))) top-large top-small"

# Run each unit test from a folder that links the tree, so that a bench's own coverage.dat stays out of it
cov-units: $(foreach unit,$(COV_UNITS),cov-$(call cov_unit_test,$(unit)))

$(foreach unit,$(COV_UNITS),$(eval cov-$(call cov_unit_test,$(unit)): COV_TOP := $(call cov_unit_top,$(unit))))

$(foreach unit,$(COV_UNITS),cov-$(call cov_unit_test,$(unit))): cov-%:
	@echo "coverage: $* with line and branch coverage"
	@rm -rf $(COV_DATA)/$* && mkdir -p $(COV_DATA)/$* $(COV_DIR)/run-$*
	@ln -sfn $(CURDIR)/dv $(COV_DIR)/run-$*/dv && ln -sfn $(CURDIR)/rtl $(COV_DIR)/run-$*/rtl
	@MW_COV_DIR=$(COV_DATA)/$* $(MAKE) --no-print-directory -C $(COV_DIR)/run-$* -f $(CURDIR)/Makefile \
		BUILD=$(abspath $(COV_DIR))/unit VERILATOR="$(COV_VERILATOR)" $*; \
		echo $$? > $(COV_DATA)/$*/status

# Both CI suites on the coverage harnesses
cov-top-large: $(TB_CASES_LARGE:%=$(MW_CASE_OUT)/%.img)
cov-top-small: $(TB_CASES_SMALL:%=$(MW_CASE_OUT)/%.img)

cov-top-large cov-top-small: cov-top-%: $(BUILD)/tb-cov-%/Vmw_spmv_top
	@echo "coverage: $* top-level suite with line, branch and functional coverage"
	@rm -rf $(COV_DATA)/top-$* $(COV_DIR)/top-$* && mkdir -p $(COV_DATA)/top-$*
	@MW_COV_DIR=$(COV_DATA)/top-$* $(TB_RUN) --build $* --bin $(BUILD)/tb-cov-$*/Vmw_spmv_top \
		--out $(COV_DIR)/top-$* -j $(TB_JOBS) --suite ci; echo $$? > $(COV_DATA)/top-$*/status
