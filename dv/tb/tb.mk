# Top-level testbench

VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3
TB_JOBS ?= 4
TB_COMPILE_JOBS ?= $(shell nproc)

ifndef MW_CASE_OUT
include dv/tests/cases.mk
endif

TB_DIR := dv/tb
TB_SOURCES := $(TB_DIR)/tb_main.cpp $(TB_DIR)/tb_sim.cpp $(TB_DIR)/tb_axi.cpp \
	$(TB_DIR)/tb_monitor.cpp $(TB_DIR)/tb_case.cpp $(TB_DIR)/tb_util.cpp $(TB_DIR)/tb_cover.cpp dv/model/mw_ref_model.cpp
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) dv/model/mw_ref_model.h sw/include/mw_spmv_regs.h
TB_MODELS := $(wildcard dv/models/*.v)
TB_CHECKERS := $(wildcard dv/chk/*.sv)
TB_RTL_LARGE ?= -f rtl/mw_large.f
TB_RTL_SMALL ?= -f rtl/mw_small.f
TB_RTL_DEPS ?= $(wildcard rtl/*.v rtl/*.vh rtl/*.f)

# The reference model needs exact rounding, so no contraction into fused multiply-add
TB_CFLAGS := -ffp-contract=off -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath dv/model) -I$(abspath sw/include)

# Optimize the per-cycle code and the harness only
# The slow code (constructors, reset and initial blocks) runs once but is over a third
# of the generated C++, so it is compiled at -O0 to shorten the build.
TB_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# A mutant copy names the build folder of the tree's own harness in TB_REFERENCE. When a
# header of the copy's model differs from that harness's, every file misses ccache, so
# the copy compiles them all at -O1, which takes about a third less time than -O2 and
# simulates a few percent slower. At -O0 the compile is shorter still, but the harness
# runs about four times slower, which costs more than it saves in a row that is killed
# late in its suite (M85).
TB_REFERENCE ?=
TB_OPT_REBUILD ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# Fail on an implicit net, which a bind to a renamed port would otherwise leave undriven
# Split the generated functions at 2,000 statements, because gcc's time grows faster than
# the size of a function. With M64 (every clock gate's test_en tied high) the unsplit
# model held one function of 10,510 lines that took gcc more than six CPU-minutes alone.
TB_VFLAGS := --cc --exe --assert --no-timing -Wno-fatal -Wno-lint -Wno-style \
	-Wwarn-IMPLICIT -Werror-IMPLICIT --top-module mw_spmv_top -Irtl -O3 --output-split-cfuncs 2000

# Verilate when the RTL changes, and recompile only the harness when it alone changes
# Both targets are touched because Verilator and the inner make leave an up-to-date file alone,
# which would otherwise run both steps again on every call.
# The verilation compiles the harness in the same job. Make does not come back to a target
# whose prerequisite has just finished until it has walked the rest of its goals, and in CI
# that walk starts hundreds of case packs and model checks, which held the compile back.
define tb_build
$(BUILD)/tb-$(1)/Vmw_spmv_top.mk: $(TB_MODELS) $(TB_CHECKERS) $(TB_RTL_DEPS) $(TB_DIR)/tb.mk
	@echo "[tb] verilating the $(1) build"
	@mkdir -p $(BUILD)/tb-$(1)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(BUILD)/tb-$(1) $(2) $(TB_MODELS) $(TB_CHECKERS) \
		-CFLAGS "$(TB_CFLAGS) $(3)" $(abspath $(TB_SOURCES)) -o Vmw_spmv_top > $(BUILD)/tb-$(1).log 2>&1 \
		|| (tail -40 $(BUILD)/tb-$(1).log; exit 1)
	@echo "[tb] compiling the $(1) harness after its verilation"
	@opt='$(TB_OPT)'; \
	if [ -n '$(TB_REFERENCE)' ] && ! $(TB_DIR)/same_headers.sh $(BUILD)/tb-$(1) $(TB_REFERENCE)/tb-$(1); then \
	  opt='$(TB_OPT_REBUILD)'; echo "[tb] the $(1) model's headers differ from $(TB_REFERENCE)/tb-$(1), compiling at $$$$opt"; \
	fi; \
	echo "$(MAKE) -s -j $(TB_COMPILE_JOBS) -C $(BUILD)/tb-$(1) -f Vmw_spmv_top.mk $$$$opt Vmw_spmv_top"; \
	$(MAKE) -s -j $(TB_COMPILE_JOBS) -C $(BUILD)/tb-$(1) -f Vmw_spmv_top.mk $$$$opt Vmw_spmv_top >> $(BUILD)/tb-$(1).log 2>&1 \
		|| (tail -40 $(BUILD)/tb-$(1).log; exit 1)
	@touch $$@

$(BUILD)/tb-$(1)/Vmw_spmv_top: $(BUILD)/tb-$(1)/Vmw_spmv_top.mk $(TB_SOURCES) $(TB_HEADERS)
	@echo "[tb] bringing the $(1) harness up to date"
	$(MAKE) -s -j $(TB_COMPILE_JOBS) -C $(BUILD)/tb-$(1) -f Vmw_spmv_top.mk $(TB_OPT) Vmw_spmv_top >> $(BUILD)/tb-$(1).log 2>&1 \
		|| (tail -40 $(BUILD)/tb-$(1).log; exit 1)
	@touch $$@
endef

$(eval $(call tb_build,large,$(TB_RTL_LARGE),-DTB_LANES=16 -DTB_RD_PORTS=8 -DTB_TILE_ENTRIES=16384))
$(eval $(call tb_build,small,$(TB_RTL_SMALL),-DTB_LANES=4 -DTB_RD_PORTS=2 -DTB_TILE_ENTRIES=4096))

.PHONY: tb-large tb-small test-top-large test-top-small test-known test-known-large test-known-small throughput \
	test-watch-large test-watch-small

tb-large: $(BUILD)/tb-large/Vmw_spmv_top
tb-small: $(BUILD)/tb-small/Vmw_spmv_top

TB_RUN_FLAGS ?=
TB_RUN = $(PYTHON) $(TB_DIR)/run_top.py --cases $(MW_CASE_OUT) --python $(PYTHON) $(TB_RUN_FLAGS)
TB_CASES_LARGE := $(MW_CASES_LARGE)
TB_CASES_SMALL := $(MW_CASES_SMALL)

# Directed and random top-level suite
test-top-large test-top-small: test-top-%: tb-%
	$(TB_RUN) --build $* --bin $(BUILD)/tb-$*/Vmw_spmv_top --out $(BUILD)/top-$* \
		-j $(TB_JOBS) --suite ci

test-top-large: $(TB_CASES_LARGE:%=$(MW_CASE_OUT)/%.img)
test-top-small: $(TB_CASES_SMALL:%=$(MW_CASE_OUT)/%.img)

# Watchdog cases only, also part of the suites above, for the mutant rows
# The runner packs the few cases it needs itself.
test-watch-large test-watch-small: test-watch-%: tb-%
	$(TB_RUN) --build $* --bin $(BUILD)/tb-$*/Vmw_spmv_top --out $(BUILD)/watch-$* \
		-j $(TB_JOBS) --suite watch

# Known issues only, reported without failing
test-known: test-known-large test-known-small

test-known-large test-known-small: test-known-%: tb-%
	$(TB_RUN) --build $* --bin $(BUILD)/tb-$*/Vmw_spmv_top --out $(BUILD)/known-$* \
		-j $(TB_JOBS) --suite known

# Throughput against the targets: 85% row-interleaved, 80% block-interleaved
# Both builds run before the report judges the figures and prints the cycle account.
throughput: tb-large tb-small $(MW_THROUGHPUT_CASES:%=$(MW_CASE_OUT)/%.img)
	@rm -rf $(BUILD)/throughput-large/logs $(BUILD)/throughput-small/logs
	-$(TB_RUN) --build large --bin $(BUILD)/tb-large/Vmw_spmv_top --out $(BUILD)/throughput-large \
		-j 2 --suite throughput
	-$(TB_RUN) --build small --bin $(BUILD)/tb-small/Vmw_spmv_top --out $(BUILD)/throughput-small \
		-j 2 --suite throughput
	$(PYTHON) $(TB_DIR)/throughput_report.py large=$(BUILD)/throughput-large small=$(BUILD)/throughput-small

# Verdicts of the throughput report next to a target
.PHONY: test-report
test-report:
	$(PYTHON) $(TB_DIR)/test_throughput_report.py

# Random regression: seeds 1 to SEEDS on each build, and the fixed seeds that CI runs
SEEDS ?= 200
REGRESS_SEEDS ?= 1-$(SEEDS)
REGRESS_CI_SEEDS ?= 1-4
REGRESS_RUN = $(PYTHON) $(TB_DIR)/run_regress.py --model $(MW_MODEL) --python $(PYTHON) -j $(TB_JOBS) $(REGRESS_FLAGS)

.PHONY: regress regress-large regress-small regress-ci regress-ci-large regress-ci-small

# Run both builds even when the first fails, and fail at the end
regress: tb-large tb-small $(MW_MODEL)
	@status=0; for build in large small; do \
	  $(REGRESS_RUN) --build $$build --bin $(BUILD)/tb-$$build/Vmw_spmv_top --out $(BUILD)/regress-$$build \
	    --seeds "$(REGRESS_SEEDS)" || status=1; \
	done; exit $$status

regress-large regress-small: regress-%: tb-% $(MW_MODEL)
	$(REGRESS_RUN) --build $* --bin $(BUILD)/tb-$*/Vmw_spmv_top --out $(BUILD)/regress-$* --seeds "$(REGRESS_SEEDS)"

regress-ci: regress-ci-large regress-ci-small

# The CI seeds leave out the held-read job, because a TIMEOUT wait in the large build costs about ten
# CPU-seconds; make regress draws it.
regress-ci-large regress-ci-small: regress-ci-%: tb-% $(MW_MODEL)
	$(REGRESS_RUN) --build $* --bin $(BUILD)/tb-$*/Vmw_spmv_top --out $(BUILD)/regress-ci-$* --seeds "$(REGRESS_CI_SEEDS)" \
		--no-timeout
