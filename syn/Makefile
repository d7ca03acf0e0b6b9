# Unit synthesis and slow-corner timing with the OpenROAD flow

UNIT     ?= mw_fp_add
BUILD    ?= $(abspath ../build)
WORK     := $(BUILD)/synth-$(UNIT)
FLOW_HOME ?= /opt/orfs/flow
NPROC    := $(shell nproc)
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
WC_LIBS  := $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*) \
            $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib) \
            $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)

.PHONY: synth sta

sta: synth
	MW_LIBS="$(WC_LIBS)" MW_NETLIST=$(WORK)/results/asap7/$(UNIT)/base/1_synth.v \
	MW_DESIGN=$(UNIT) MW_SDC=$(abspath constraint.sdc) \
	  sta -no_init -exit sta.tcl | tee $(WORK)/sta.rpt

synth:
	mkdir -p $(WORK)
	cd $(WORK) && MW_ROOT=$(abspath ..) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
	  DESIGN_NAME=$(UNIT) WORK_HOME=$(WORK) NUM_CORES=$(NPROC) synth
