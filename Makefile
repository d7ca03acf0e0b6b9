# Mweru-SpMV

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON    ?= python3
BUILD     ?= build
export TMPDIR ?= /tmp

# Cache C++ objects when ccache is installed
# The base folder is the tree itself, so mutant copies share the objects of unchanged code.
OBJCACHE ?= $(shell command -v ccache)
export OBJCACHE := $(OBJCACHE)
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

BUILDS     := large small
MODELS     := $(sort $(wildcard dv/models/*.v))
CHECKERS   := $(sort $(wildcard dv/chk/*.sv))
RTL_FORMAT := $(sort $(wildcard rtl/*.v rtl/*.vh))
UNIT_TESTS := test-fifo test-fp-add test-fp-mul test-racc test-comb test-decode test-fetch test-xbuf test-ybuf test-pwr test-cnt test-dsc test-report
TOP_TESTS  := test-top-large test-top-small regress-ci-large regress-ci-small

.PHONY: all lint lint-format elab test unit-tests top-tests throughput synth pnr gate gate-rtl mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Lint the RTL format and every shipped build with Verilator and slang
lint: lint-format $(addprefix lint-,$(BUILDS))

# Compare every RTL file with the Verible formatter's output
lint-format:
	@echo "lint: Verible format of rtl/"
	@mkdir -p $(BUILD)/lint
	@status=0; for file in $(RTL_FORMAT); do \
	  if ! $(VERIBLE_FORMAT) --failsafe_success=false $$file > $(BUILD)/lint/format.v; then \
	    echo "lint: $$file does not parse"; status=1; \
	  elif ! cmp -s $(BUILD)/lint/format.v $$file; then \
	    echo "lint: $$file is not in Verible format"; status=1; \
	  fi; \
	done; exit $$status

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build, Verilator -Wall"
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP --top-module mw_spmv_top -f rtl/mw_$*.f \
	  dv/lint/waivers.vlt $(MODELS)
	@echo "lint: $* build, slang"
	$(SLANG) --quiet --top mw_spmv_top -f rtl/mw_$*.f $(MODELS) $(CHECKERS)

# Elaborate every shipped build with Yosys and check the netlist
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab-$*
	@echo "elab: $* build"
	$(YOSYS) -q -l $(BUILD)/elab-$*/yosys.log \
	  -p 'read_verilog -lib $(MODELS); read_slang --top mw_spmv_top -f rtl/mw_$*.f; script syn/elab.ys'

# Start the top-level harness builds first because they take longest
test: top-tests unit-tests model-check gate-rtl

unit-tests: $(UNIT_TESTS)

top-tests: $(TOP_TESTS)

# Mutant rows as id:test:check
MUTANT_ROWS := $(shell awk -F'\t' '/^M/ {print $$1 ":" $$7 ":" $$8}' dv/mutants/mutants.tsv 2>/dev/null)
mutant_id = $(word 1,$(subst :, ,$(1)))
mutant_test = $(word 2,$(subst :, ,$(1)))
mutant_check = $(word 3,$(subst :, ,$(1)))
mutant_ids = $(foreach row,$(MUTANT_ROWS),$(if $(filter $(1),$(call mutant_check,$(row))),$(call mutant_id,$(row))))

# Sort the rows into those that run a top-level test, those that run a proof and the rest
MUTANTS_ALL := $(foreach row,$(MUTANT_ROWS),$(call mutant_id,$(row)))
MUTANTS_RUN := $(call mutant_ids,test waived)
MUTANTS_TOP := $(foreach row,$(MUTANT_ROWS),$(if $(and $(filter test-top-%,$(call mutant_test,$(row))),$(filter $(call mutant_id,$(row)),$(MUTANTS_RUN))),$(call mutant_id,$(row))))
MUTANTS_PROOF := $(call mutant_ids,proof)

# Run every row, or only the rows named in MUTANT_ONLY (make mutants MUTANT_ONLY="M5 M35")
MUTANT_ONLY ?=
MUTANTS_SELECTED := $(if $(strip $(MUTANT_ONLY)),$(strip $(MUTANT_ONLY)),$(MUTANTS_ALL))

# The proof rows follow their first line in proofs.tsv, which lists the slowest proof first
MUTANT_PROOF_ORDER := $(shell awk -F'\t' '/^M/ && !seen[$$1]++ {print $$1}' dv/mutants/proofs.tsv 2>/dev/null)
MUTANTS_PROOF_RUN := $(filter $(MUTANTS_SELECTED),$(filter $(MUTANTS_PROOF),$(MUTANT_PROOF_ORDER)) \
  $(filter-out $(MUTANT_PROOF_ORDER),$(MUTANTS_PROOF)))

# Start the rows of the costliest tests first, the top-level rows ahead of the unit rows.
# A name that is not in the table stays in the list, so that run.sh fails it.
MUTANT_TEST_ORDER := test-top-large test-top-small test-xbuf test-fetch test-comb test-decode test-ybuf \
  test-racc test-pwr
mutant_rows_of = $(foreach row,$(MUTANT_ROWS),$(if $(filter $(1),$(call mutant_test,$(row))),$(call mutant_id,$(row))))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
MUTANTS_ORDER := $(filter $(MUTANTS_SELECTED),$(filter $(MUTANTS_RUN),$(call unique,$(foreach test,\
  $(MUTANT_TEST_ORDER),$(call mutant_rows_of,$(test))) $(MUTANTS_RUN)))) $(filter-out $(MUTANTS_ALL),$(MUTANTS_SELECTED))

# Count the outcomes that the rows wrote, so that a row's failure still lets the count print
mutants: MUTANT_KEEP_GOING := 1
mutants: mutant-proofs $(addprefix mutant-,$(MUTANTS_ORDER))
	@BUILD=$(BUILD) dv/mutants/count.sh $(MUTANTS_SELECTED)

# Run the proof rows from one job, two at a time, because a proof can take several GB.
# A free place takes the next row at once, so the slowest proof, listed first, runs
# beside all the others.
mutant-proofs:
	@printf '%s\n' $(MUTANTS_PROOF_RUN) | xargs -r -P 2 -I '{}' \
	  sh -c 'BUILD=$(BUILD) dv/mutants/run.sh {}$(if $(MUTANT_KEEP_GOING), || true)'

# A test row runs once its test has passed on the RTL, or for a top-level test once the
# harness is built and the cases are packed, so that its copy finds the unchanged
# objects in ccache and shares the case images.
$(foreach row,$(MUTANT_ROWS),$(if $(filter $(call mutant_id,$(row)),$(MUTANTS_RUN)),$(eval mutant-$(call mutant_id,$(row)): \
  $(if $(filter test-top-%,$(call mutant_test,$(row))),tb-$(patsubst test-top-%,%,$(call mutant_test,$(row))) cases,$(call mutant_test,$(row))))))

# When the same make also runs the tests, the other test rows wait for both harnesses as
# well, so that their copies find the unchanged harness objects in ccache. The proofs need
# no harness and hold the longest single job, so they do not wait.
ifneq ($(filter test,$(MAKECMDGOALS)),)
$(addprefix mutant-,$(filter-out $(MUTANTS_TOP),$(MUTANTS_ALL))): | $(BUILD)/tb-large/Vmw_spmv_top $(BUILD)/tb-small/Vmw_spmv_top
endif

$(addprefix mutant-,$(MUTANTS_ALL)): mutant-%:
	@BUILD=$(BUILD) MUTANT_CASES=$(abspath $(MW_CASE_OUT)) dv/mutants/run.sh $*$(if $(MUTANT_KEEP_GOING), || true)

.PHONY: mutant-proofs $(addprefix mutant-,$(MUTANTS_ALL))

# A name that is not in the table fails in run.sh
mutant-%:
	@BUILD=$(BUILD) dv/mutants/run.sh $*$(if $(MUTANT_KEEP_GOING), || true)

# Synthesize one unit or the top level and time it at the slow corner
# (make synth UNIT=mw_fp_add, make synth UNIT=mw_spmv_top BUILD_KIND=small,
# make synth UNIT=mw_ecc_dec PARAMS="DATA_W 72")
UNIT       ?= mw_fp_add
BUILD_KIND ?= large

synth:
	$(MAKE) -C syn BUILD=$(abspath $(BUILD)) UNIT=$(UNIT) BUILD_KIND=$(BUILD_KIND) \
	  THROUGH="$(THROUGH)" BETWEEN="$(BETWEEN)" BLACKBOXES="$(BLACKBOXES)" PARAMS="$(PARAMS)" \
	  synth sta

# Lay out one unit and summarize its timing, DRC, area and power
# (make pnr UNIT=mw_fp_add)
pnr:
	$(MAKE) -C syn BUILD=$(abspath $(BUILD)) UNIT=$(UNIT) BUILD_KIND=$(BUILD_KIND) pnr

# Simulate a laid-out adder or multiplier from unknown state against SoftFloat
# (make gate UNIT=mw_fp_mul, after make pnr UNIT=mw_fp_mul), or run one job on the
# synthesized small build (make gate UNIT=mw_spmv_top BUILD_KIND=small, after make synth)
gate:
	$(MAKE) -C syn BUILD=$(abspath $(BUILD)) UNIT=$(UNIT) BUILD_KIND=$(BUILD_KIND) gate

# Run the top-level gate bench on the small build's RTL in Icarus. Its case is
# checked here first, so that the nested make finds it built and never writes
# the same files as a parallel model-check.
gate-rtl: $(BUILD)/cases/small_gate_top.model.ok
	$(MAKE) -C syn BUILD=$(abspath $(BUILD)) gate-rtl

clean:
	rm -rf $(BUILD)

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tests/cases.mk
-include dv/tb/tb.mk
include dv/formal/formal.mk
-include dv/cov/cov.mk

# Run the throughput cases of both builds once and report their enable figures
# A throughput miss is left to the throughput lines, so the report always runs and judges the probes.
.PHONY: power

power: tb-large tb-small $(MW_THROUGHPUT_CASES:%=$(MW_CASE_OUT)/%.img)
	@rm -rf $(BUILD)/power-large/logs $(BUILD)/power-small/logs
	-$(TB_RUN) --build large --bin $(BUILD)/tb-large/Vmw_spmv_top --out $(BUILD)/power-large \
		-j 2 --suite throughput
	-$(TB_RUN) --build small --bin $(BUILD)/tb-small/Vmw_spmv_top --out $(BUILD)/power-small \
		-j 2 --suite throughput
	$(PYTHON) dv/tb/power_report.py large=$(BUILD)/power-large small=$(BUILD)/power-small

# When one make runs both the tests and the mutants, as CI does, the short jobs wait for
# the large harness. Make starts every ready target of its walk before it comes back to
# one that has become ready, so the large suite would otherwise start behind hundreds of
# short jobs and mutant rows. Only the proofs, the case images, both harness builds and
# the small suite and seeds start at once, and the large suite leads the walk as soon as
# its harness is built.
ifneq ($(and $(filter test,$(MAKECMDGOALS)),$(filter mutants,$(MAKECMDGOALS))),)
CI_AFTER_LARGE_HARNESS := regress-ci-large $(filter-out test-comb test-decode test-fetch,$(UNIT_TESTS)) \
  test-comb-16 test-comb-4 test-decode-16 test-decode-4 test-fetch-small test-fetch-large \
  header-check $(MW_CASES:%=$(MW_CASE_OUT)/%.model.ok) gate-rtl lint-format $(addprefix lint-,$(BUILDS)) \
  $(addprefix elab-,$(BUILDS)) formal $(addprefix mutant-,$(MUTANTS_RUN))
$(CI_AFTER_LARGE_HARNESS): | $(BUILD)/tb-large/Vmw_spmv_top
endif
