# Unit test of mw_ybuf: `make test-ybuf` builds the small build's bench and the
# large build's update slot bench in $(BUILD)/test-ybuf and runs both; each run
# prints its steps and PASS or FAIL, and the target exits non-zero on a failure.

VERILATOR ?= verilator
BUILD ?= build

YBUF_TEST_DIR := $(BUILD)/test-ybuf
YBUF_COMMON := rtl/mw_ybuf.v rtl/mw_ybuf_flags.v \
	rtl/mw_ybuf_bank.v rtl/mw_ybuf_store.v rtl/mw_ybuf_upd.v rtl/mw_ram_stack.v \
	rtl/mw_ybuf_wb.v rtl/mw_ecc_enc.v rtl/mw_ecc_dec.v rtl/mw_fifo.v rtl/mw_ram_sp.v \
	rtl/mw_ram_1r1w.v rtl/mw_fp_add.v rtl/mw_fp_mul.v rtl/mw_fp_csa.v rtl/mw_fp_lzc.v \
	rtl/mw_fp_round.v rtl/mw_fp_unpack.v \
	dv/chk/mw_ybuf_chk.sv dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_sp_chk.sv \
	dv/chk/mw_ram_1r1w_chk.sv dv/chk/mw_fp_chk.sv dv/chk/mw_en_probe.sv \
	$(wildcard dv/models/fake*.v)
YBUF_TEST_SRC := dv/unit/ybuf/tb_ybuf.sv dv/unit/ybuf/tb_ybuf_idle.sv $(YBUF_COMMON)
YBUF_BANK_SRC := dv/unit/ybuf/tb_ybuf_bank.sv $(YBUF_COMMON)

# Build one bench and run it: top module, folder name, sources
define ybuf_bench
	@echo "test-ybuf: building $(1)"
	@$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		-Irtl --top-module $(1) -Mdir $(YBUF_TEST_DIR)/$(2) -o $(1) \
		$(3) > $(YBUF_TEST_DIR)/$(2)_build.log 2>&1 \
		|| { cat $(YBUF_TEST_DIR)/$(2)_build.log; echo FAIL; exit 1; }
	@echo "test-ybuf: running $(1)"
	@( $(YBUF_TEST_DIR)/$(2)/$(1); echo "exit status $$?" ) 2>&1 | tee $(YBUF_TEST_DIR)/$(2)_run.log; \
		if ! grep -q "^exit status 0" $(YBUF_TEST_DIR)/$(2)_run.log || ! grep -q "^PASS" $(YBUF_TEST_DIR)/$(2)_run.log \
			|| grep -q -e '^FAIL' -e '%Error' $(YBUF_TEST_DIR)/$(2)_run.log; then \
			echo FAIL; exit 1; fi
endef

.PHONY: test-ybuf
test-ybuf:
	@mkdir -p $(YBUF_TEST_DIR)
	$(call ybuf_bench,tb_ybuf,obj,$(YBUF_TEST_SRC))
	$(call ybuf_bench,tb_ybuf_bank,bank,$(YBUF_BANK_SRC))
