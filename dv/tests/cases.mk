# Test case images

BUILD ?= build
PYTHON ?= python3
CXX ?= g++

MW_CASE_DEFS := $(wildcard dv/tests/cases/*.json)
MW_PACK := dv/packer/mw_pack.py
MW_PACK_SRC := $(MW_PACK) dv/packer/mw_recipes.py dv/packer/mw_cases.py
MW_CASE_OUT := $(BUILD)/cases
MW_MODEL := $(BUILD)/model/mw_ref_main
MW_MODEL_SRC := dv/model/mw_ref_model.h dv/model/mw_ref_model.cpp dv/model/mw_ref_main.cpp sw/include/mw_spmv_regs.h
MW_MODEL_FLAGS := -std=c++17 -O2 -Wall -Wextra -ffp-contract=off -Isw/include

# List the cases by build, with the throughput cases apart, from one light call
MW_CASE_LIST := $(shell $(PYTHON) dv/packer/mw_cases.py)
MW_CASES_LARGE := $(patsubst large:%,%,$(filter large:%,$(MW_CASE_LIST)))
MW_CASES_SMALL := $(patsubst small:%,%,$(filter small:%,$(MW_CASE_LIST)))
MW_CASES := $(patsubst large:%,%,$(patsubst small:%,%,$(filter large:% small:%,$(MW_CASE_LIST))))
MW_THROUGHPUT_CASES := $(patsubst throughput:%,%,$(filter throughput:%,$(MW_CASE_LIST)))

# Pack one case
$(MW_CASE_OUT)/%.img $(MW_CASE_OUT)/%.json $(MW_CASE_OUT)/%.npz: $(MW_CASE_DEFS) $(MW_PACK_SRC)
	$(PYTHON) $(MW_PACK) --out $(MW_CASE_OUT) $*

# Pack every case but the throughput ones in one call
# The packer's start-up (Python and NumPy) costs more than most cases, so one call
# for all of them takes about a fifth of the CPU time of one call per case.
$(MW_CASES:%=$(MW_CASE_OUT)/%.img) &: $(MW_CASE_DEFS) $(MW_PACK_SRC)
	$(PYTHON) $(MW_PACK) --out $(MW_CASE_OUT) $(MW_CASES)

# Build the model driver
$(MW_MODEL): $(MW_MODEL_SRC)
	mkdir -p $(@D)
	$(CXX) $(MW_MODEL_FLAGS) -o $@ dv/model/mw_ref_model.cpp dv/model/mw_ref_main.cpp

# Succeed in the shell when the known issues list a run of the case
known_issue = grep -Eq '^[a-z]+ '"$(1)"'( |$$)' dv/tests/known_issues.txt

# Run the model on every case and check its y in one call
# Each call pays about a CPU-second to load NumPy and SciPy, which is more than most
# checks take. The checker stamps each case that passes, and a case without a stamp
# fails here unless the known issues list it.
$(MW_CASES:%=$(MW_CASE_OUT)/%.model.ok) &: $(MW_CASES:%=$(MW_CASE_OUT)/%.img) $(MW_MODEL) dv/check/mw_check.py \
		dv/tests/known_issues.txt
	@rm -f $(MW_CASES:%=$(MW_CASE_OUT)/%.model.ok); \
	$(PYTHON) dv/check/mw_check.py --run-model $(MW_MODEL) --stamp .model.ok $(MW_CASES:%=$(MW_CASE_OUT)/%.json); \
	status=$$?; \
	if [ $$status -gt 1 ]; then echo "[check] the checker stopped with status $$status"; exit 1; fi; \
	status=0; \
	for case in $(MW_CASES); do \
	  if [ -e $(MW_CASE_OUT)/$$case.model.ok ]; then \
	    if $(call known_issue,$$case); then \
	      echo "[check] $$case: passes, but a run of it is listed in dv/tests/known_issues.txt"; \
	    fi; \
	  elif $(call known_issue,$$case); then \
	    echo "[check] $$case: KNOWN, listed in dv/tests/known_issues.txt"; \
	  else \
	    echo "[check] $$case: FAIL"; status=1; \
	  fi; \
	done; \
	exit $$status

# Run the model on one case and check its y
# A case listed in the known issues prints KNOWN on a failed check and leaves no
# stamp, so it runs again next time and reports when it passes.
$(MW_CASE_OUT)/%.model.ok: $(MW_CASE_OUT)/%.img $(MW_MODEL) dv/check/mw_check.py dv/tests/known_issues.txt
	@if $(PYTHON) dv/check/mw_check.py $(MW_CASE_OUT)/$*.json --run-model $(MW_MODEL); then \
	  if $(call known_issue,$*); then \
	    echo "[check] $*: passes, but a run of it is listed in dv/tests/known_issues.txt"; \
	  fi; \
	  touch $@; \
	elif $(call known_issue,$*); then \
	  echo "[check] $*: KNOWN, listed in dv/tests/known_issues.txt"; \
	else \
	  exit 1; \
	fi

.PHONY: cases model-check model-check-throughput header-check
cases: $(MW_CASES:%=$(MW_CASE_OUT)/%.img)
model-check: header-check $(MW_CASES:%=$(MW_CASE_OUT)/%.model.ok)
model-check-throughput: $(MW_THROUGHPUT_CASES:%=$(MW_CASE_OUT)/%.model.ok)

# Compare the packer's memory formats with the register header
header-check:
	$(PYTHON) dv/packer/check_header.py
