# Formal proofs with SymbiYosys

# Name each proof after its .sby file, with the task after a dash
FORMAL_PROOFS := mw_ecc_x mw_ecc_y-value mw_ecc_y-word mw_fifo-reg mw_fifo-ram \
	mw_comb_free-contexts5 mw_comb_free-contexts4 mw_pwr mw_rd_mgr-axi mw_rd_mgr-frame mw_wr_mgr

# A listed proof runs and prints its counterexample as KNOWN without failing the target
FORMAL_KNOWN :=

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof even after a failure, then fail if any did
formal:
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_PROOFS)) \
		|| { echo "formal: FAIL"; exit 1; }
	@echo "formal: PASS, $(words $(FORMAL_PROOFS)) proofs, $(words $(FORMAL_KNOWN)) known to fail"

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@BUILD=$(BUILD) dv/formal/run.sh $* "$(if $(filter $*,$(FORMAL_KNOWN)),$(FORMAL_KNOWN_$*))"
