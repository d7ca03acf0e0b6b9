# Unit bench recipes

ifndef UNIT_BENCH_MK
UNIT_BENCH_MK := 1

VERILATOR ?= verilator
BUILD ?= build

# Verilator options of every SystemVerilog bench with its own main
UNIT_SV_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl
UNIT_SV_O0 := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Verilate one bench: test name, object folder, build log, Verilator arguments
# The log is printed on a failure because dv/mutants/run.sh looks for Verilator's
# "Exiting due to" in the make output to tell a build error from a kill.
define unit_build
	@mkdir -p $(2)
	@echo "$(1): building in $(2)"
	@$(VERILATOR) $(4) -Mdir $(2) > $(3) 2>&1 \
		|| { cat $(3); echo "$(1): FAIL (build)"; exit 1; }
endef

# Run one bench into its log: test name, run log, command
# The bench passes on a zero exit and a PASS line with no FAIL or %Error line.
define unit_run
	@echo "$(1): running $(3)"
	@( $(3); echo "exit status $$?" ) 2>&1 | tee $(2); \
		if ! grep -q "^exit status 0" $(2) || ! grep -q "^PASS" $(2) \
			|| grep -q -e '^FAIL' -e '%Error' $(2); then \
			echo "$(1): FAIL"; exit 1; fi
endef

# Build and run a SystemVerilog bench: test name, top module, object folder,
# log prefix, sources, extra Verilator options
# A mutant run sets MW_STOP_AT_FAILURE, and a bench that knows +stop_at_failure then
# stops at its first error.
define unit_sv_bench
	$(call unit_build,$(1),$(3),$(4)build.log,$(UNIT_SV_FLAGS) $(6) --top-module $(2) -o $(2) $(5))
	$(call unit_run,$(1),$(4)run.log,$(3)/$(2)$(if $(filter-out 0,$(MW_STOP_AT_FAILURE)), +stop_at_failure))
endef

endif
