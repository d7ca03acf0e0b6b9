# Synthesis and slow-corner timing of one unit or of the top level

UNIT       ?= mw_fp_add
BUILD_KIND ?= large
BUILD      ?= $(abspath ../build)
WORK       := $(BUILD)/synth-$(BUILD_KIND)-$(UNIT)
FLOW_HOME  ?= /opt/orfs/flow
NUM_CORES  ?= 2
THROUGH    ?=
BLACKBOXES ?=
RESULTS    := $(WORK)/results/asap7/$(UNIT)/base
LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner RVT cells that synthesis maps to, and the macro views
SS_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
             AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz) \
           $(wildcard $(LIB_DIR)/fakeram7_*.lib $(LIB_DIR)/fakeregfile_*.lib)

export TMPDIR ?= /tmp

.PHONY: synth sta

# Drop the parameters of black-box instances, which OpenSTA cannot read
$(WORK)/netlist.v: $(RESULTS)/1_2_yosys.v
	awk '/^  mw_[a-z0-9_]+ #\($$/ { name = $$1; skip = 1; next } \
	  skip && /^  \) / { sub(/^  \)/, "  " name); skip = 0 } !skip' $< > $@

# Time the netlist at the slow corner
sta: $(WORK)/netlist.v
	@echo "sta: $(UNIT), $(BUILD_KIND) build, at the slow corner"
	MW_LIBS="$(SS_LIBS)" MW_NETLIST=$(WORK)/netlist.v MW_DESIGN=$(UNIT) \
	MW_SDC=$(abspath constraint.sdc) MW_THROUGH="$(THROUGH)" \
	  sta -no_init -no_splash -exit sta.tcl > $(WORK)/sta.rpt
	@sed -n '/^summary/,$$p' $(WORK)/sta.rpt

# Synthesize with the OpenROAD flow, up to the netlist
$(RESULTS)/1_2_yosys.v: synth

synth:
	@echo "synth: $(UNIT), $(BUILD_KIND) build, in $(WORK)"
	@mkdir -p $(WORK)
	cd $(WORK) && MW_ROOT=$(abspath ..) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath config.mk) DESIGN_NAME=$(UNIT) WORK_HOME=$(WORK) \
	  BUILD_KIND=$(BUILD_KIND) MW_BLACKBOXES="$(BLACKBOXES)" NUM_CORES=$(NUM_CORES) \
	  $(RESULTS)/1_2_yosys.v
