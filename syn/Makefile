# Synthesis, slow-corner timing and layout of one unit or of the top level

UNIT       ?= mw_fp_add
BUILD_KIND ?= large
BUILD      ?= $(abspath ../build)
PARAMS     ?=
empty      :=
space      := $(empty) $(empty)
PARAM_TAG  := $(subst $(space),-,$(strip $(PARAMS)))
WORK       := $(BUILD)/synth-$(BUILD_KIND)-$(UNIT)$(if $(PARAM_TAG),-$(PARAM_TAG))
PNR_WORK   := $(BUILD)/pnr-$(BUILD_KIND)-$(UNIT)
FLOW_HOME  ?= /opt/orfs/flow
NUM_CORES  ?= 2
THROUGH    ?=
BETWEEN    ?=
BLACKBOXES ?=
RESULTS    := $(WORK)/results/asap7/$(UNIT)/base
LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PYTHON     ?= python3

# Read the slow-corner RVT cells that synthesis maps to, and the macro views
SS_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
             AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz) \
           $(wildcard $(LIB_DIR)/fakeram7_*.lib $(LIB_DIR)/fakeregfile_*.lib)

# Summary lines that every timing run must print, one pattern each
SUMMARY_LINES := '^summary [a-z0-9_]+$$' \
                 '^cells [0-9]+ macros [0-9]+$$' \
                 '^wns_ps -?[0-9.]+$$' \
                 '^tns_ps -?[0-9.]+$$' \
                 '^path clk (none|slack_ps -?[0-9.]+ depth [0-9]+)$$' \
                 '^path input (none|slack_ps -?[0-9.]+ depth [0-9]+)$$' \
                 '^path output (none|slack_ps -?[0-9.]+ depth [0-9]+)$$' \
                 '^path rst_n (none|slack_ps -?[0-9.]+ depth [0-9]+)$$' \
                 '^gating (none|gates [0-9]+ unconstrained 0 slack_ps -?[0-9.]+)$$' \
                 '^breakdown '

export TMPDIR ?= /tmp

.PHONY: synth sta pnr pnr-report gate

# Drop the parameters of black-box instances, which OpenSTA cannot read
$(WORK)/netlist.v: $(RESULTS)/1_2_yosys.v
	awk '/^  mw_[a-z0-9_]+ #\($$/ { name = $$1; skip = 1; next } \
	  skip && /^  \) / { sub(/^  \)/, "  " name); skip = 0 } !skip' $< > $@

# Time the netlist at the slow corner
# The target fails on a missing or unparsed summary line and on negative slack.
sta: $(WORK)/netlist.v
	@echo "sta: $(UNIT), $(BUILD_KIND) build$(if $(PARAMS), with $(PARAMS)), at the slow corner"
	MW_LIBS="$(SS_LIBS)" MW_NETLIST=$(WORK)/netlist.v MW_DESIGN=$(UNIT) \
	  MW_SDC=$(abspath constraint.sdc) MW_THROUGH="$(THROUGH)" MW_BETWEEN="$(BETWEEN)" \
	  sta -no_init -no_splash -exit sta.tcl > $(WORK)/sta.rpt
	@sed -n '/^summary/,$$p' $(WORK)/sta.rpt
	@for line in $(SUMMARY_LINES); do \
	  grep -Eq "$$line" $(WORK)/sta.rpt || \
	    { echo "sta: FAIL, summary line missing or unparsed: $$line"; exit 1; }; \
	done
	@set -f; for pattern in $(THROUGH); do \
	  awk -v pattern="$$pattern" '$$1 == "through" && $$2 == pattern && \
	    $$3 == "slack_ps" && $$4 ~ /^-?[0-9.]+$$/ { found = 1 } END { exit !found }' \
	    $(WORK)/sta.rpt || { echo "sta: FAIL, no slack through $$pattern"; exit 1; }; \
	done
	@for pair in $(BETWEEN); do \
	  awk -v from="$${pair%%:*}" -v to="$${pair#*:}" '$$1 == "between" && $$2 == from && \
	    $$3 == to && $$4 == "slack_ps" && $$5 ~ /^-?[0-9.]+$$/ { found = 1 } END { exit !found }' \
	    $(WORK)/sta.rpt || { echo "sta: FAIL, no slack between $$pair"; exit 1; }; \
	done
	@if grep -Eq '^(wns_ps|.* slack_ps) -' $(WORK)/sta.rpt; then \
	  echo "sta: FAIL, negative slack"; exit 1; fi
	@echo "sta: every timed path meets the clock"

# Synthesize with the OpenROAD flow, up to the netlist
$(RESULTS)/1_2_yosys.v:
	$(MAKE) synth

synth:
	@echo "synth: $(UNIT), $(BUILD_KIND) build$(if $(PARAMS), with $(PARAMS)), in $(WORK)"
	@mkdir -p $(WORK)
	cd $(WORK) && MW_ROOT=$(abspath ..) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath config.mk) DESIGN_NAME=$(UNIT) WORK_HOME=$(WORK) \
	  BUILD_KIND=$(BUILD_KIND) MW_BLACKBOXES="$(BLACKBOXES)" MW_PARAMS="$(PARAMS)" \
	  NUM_CORES=$(NUM_CORES) $(RESULTS)/1_2_yosys.v

# Lay out a unit through the whole flow, then summarize its reports
pnr:
	@echo "pnr: $(UNIT), $(BUILD_KIND) build, in $(PNR_WORK)"
	@mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && MW_ROOT=$(abspath ..) MW_PNR=1 $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath config.mk) DESIGN_NAME=$(UNIT) WORK_HOME=$(PNR_WORK) \
	  BUILD_KIND=$(BUILD_KIND) NUM_CORES=$(NUM_CORES) finish
	$(MAKE) pnr-report

pnr-report:
	$(PYTHON) pnr_report.py $(PNR_WORK) $(UNIT)

# Gate-level simulation with Icarus, of a routed floating-point unit or of the
# small build's synthesized top level
GATE_WORK    := $(BUILD)/gate-$(BUILD_KIND)-$(UNIT)
ifeq ($(UNIT),mw_spmv_top)
GATE_NETLIST := $(RESULTS)/1_2_yosys.v
else
GATE_NETLIST := $(PNR_WORK)/results/asap7/$(UNIT)/base/6_final.v
endif
GATE_COUNT   ?= 100
GATE_OP      := $(patsubst mw_fp_%,%,$(UNIT))
GATE_SEED    := $(firstword $(shell cat ../dv/tests/cases/fp_seeds.txt))
GATE_LATENCY  = $(shell sed -n 's/^`define MW_FP_$(shell echo $(GATE_OP) | tr a-z A-Z)_LAT //p' ../rtl/mw_defs.vh)
STDCELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS  := $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v
GATE_CASE    := small_gate_top
GATE_BUILD_ARGS ?=
RAM_MODELS   := $(sort $(wildcard ../dv/models/*.v))
RTL_DEFINES  := $(shell sed -n 's/^+define+/-D/p' ../rtl/mw_small.f)

.PHONY: gate-fp gate-top gate-rtl gate-case

gate: $(if $(filter mw_spmv_top,$(UNIT)),gate-top,gate-fp)

# The routed netlist starts from unknown flops, so reset alone must make
# out_valid known. The target fails unless the bench prints its pass line.
gate-fp:
	@case "$(UNIT)" in mw_fp_add|mw_fp_mul) ;; \
	  *) echo "gate: FAIL, $(UNIT) has no gate-level bench"; exit 1 ;; esac
	@test -f $(GATE_NETLIST) || \
	  { echo "gate: FAIL, missing $(GATE_NETLIST), run make pnr UNIT=$(UNIT) first"; exit 1; }
	@test -n "$(GATE_LATENCY)" || { echo "gate: FAIL, no latency for $(UNIT)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate: $(UNIT), routed netlist, $(GATE_COUNT) random vectors per format with seed $(GATE_SEED)"
	$(PYTHON) ../dv/unit/fp/gen_vectors.py $(GATE_OP) --seed $(GATE_SEED) --count $(GATE_COUNT) \
	  --out $(GATE_WORK)/vectors.txt
	iverilog -g2005 -DMW_GATE_UNIT=$(UNIT) -Ptb_fp_gate.LATENCY=$(GATE_LATENCY) \
	  -o $(GATE_WORK)/tb_fp_gate.vvp ../dv/unit/fp/tb_fp_gate.v $(GATE_NETLIST) $(GATE_MODELS) \
	  > $(GATE_WORK)/build.log 2>&1 || { cat $(GATE_WORK)/build.log; echo "gate: FAIL (build)"; exit 1; }
	vvp -n $(GATE_WORK)/tb_fp_gate.vvp +vectors=$(GATE_WORK)/vectors.txt +seed=$(GATE_SEED) \
	  | tee $(GATE_WORK)/gate.log
	@grep -qx 'gate: PASS' $(GATE_WORK)/gate.log || { echo "gate: FAIL"; exit 1; }

# Pack the top-level case and take its y from the reference model
gate-case:
	$(MAKE) -C .. BUILD=$(BUILD) $(BUILD)/cases/$(GATE_CASE).model.ok
	$(PYTHON) ../dv/gate/gate_case.py $(BUILD)/cases/$(GATE_CASE) --out $(BUILD)/gate-case

# Run one job on the synthesized small build from unknown flops (make synth
# UNIT=mw_spmv_top BUILD_KIND=small first)
# Icarus needs about 9 GB of memory to build the bench on the whole netlist.
gate-top: gate-case
	@test "$(BUILD_KIND)" = small || \
	  { echo "gate: FAIL, only the small build's top level has a gate-level bench"; exit 1; }
	@test -f $(GATE_NETLIST) || \
	  { echo "gate: FAIL, missing $(GATE_NETLIST), run make synth UNIT=$(UNIT) BUILD_KIND=small first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate: $(UNIT), small build, netlist $(GATE_NETLIST), case $(GATE_CASE)"
	iverilog -g2005 -s tb_gate_top $(GATE_BUILD_ARGS) -o $(GATE_WORK)/tb_gate_top.vvp ../dv/gate/tb_gate_top.v \
	  $(GATE_NETLIST) $(GATE_MODELS) $(RAM_MODELS) \
	  > $(GATE_WORK)/build.log 2>&1 || { tail -40 $(GATE_WORK)/build.log; echo "gate: FAIL (build)"; exit 1; }
	vvp -n $(GATE_WORK)/tb_gate_top.vvp +case=$(BUILD)/gate-case +dump=$(GATE_WORK)/tb_gate_top.vcd $(GATE_ARGS) \
	  | tee $(GATE_WORK)/gate.log
	@grep -qx 'gate-top: PASS' $(GATE_WORK)/gate.log || { echo "gate: FAIL"; exit 1; }

# Run the same bench on the small build's RTL
gate-rtl: gate-case
	@mkdir -p $(BUILD)/gate-rtl-small
	@echo "gate: mw_spmv_top, small build, RTL, case $(GATE_CASE)"
	cd .. && iverilog -g2005 -s tb_gate_top $(GATE_BUILD_ARGS) -o $(BUILD)/gate-rtl-small/tb_gate_top.vvp $(RTL_DEFINES) \
	  -f rtl/mw_rtl.f $(patsubst ../%,%,$(RAM_MODELS)) dv/gate/tb_gate_top.v \
	  > $(BUILD)/gate-rtl-small/build.log 2>&1 || \
	  { tail -40 $(BUILD)/gate-rtl-small/build.log; echo "gate: FAIL (build)"; exit 1; }
	vvp -n $(BUILD)/gate-rtl-small/tb_gate_top.vvp +case=$(BUILD)/gate-case \
	  +dump=$(BUILD)/gate-rtl-small/tb_gate_top.vcd $(GATE_ARGS) \
	  | tee $(BUILD)/gate-rtl-small/gate.log
	@grep -qx 'gate-top: PASS' $(BUILD)/gate-rtl-small/gate.log || { echo "gate: FAIL"; exit 1; }
