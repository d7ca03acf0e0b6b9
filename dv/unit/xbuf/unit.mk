# Unit test of mw_xbuf: `make test-xbuf` builds in $(BUILD)/test-xbuf and
# runs; the run prints progress, the grant rates and PASS or FAIL, and exits
# non-zero on failure.

VERILATOR ?= verilator
BUILD ?= build

XBUF_TEST_DIR := $(BUILD)/test-xbuf
XBUF_TEST_SRC := dv/unit/xbuf/tb_xbuf.sv dv/unit/xbuf/tb_xbuf_harness.sv dv/unit/xbuf/tb_xbuf_fair.sv \
	rtl/mw_xbuf.v rtl/mw_xbuf_replica.v rtl/mw_xbuf_lane.v rtl/mw_xbuf_bank.v \
	rtl/mw_ecc_enc.v rtl/mw_ecc_dec.v rtl/mw_fifo.v rtl/mw_ram_sp.v rtl/mw_ram_1r1w.v \
	dv/chk/mw_xbuf_chk.sv dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_sp_chk.sv dv/chk/mw_en_probe.sv \
	dv/chk/mw_ram_1r1w_chk.sv $(wildcard dv/models/fake*.v)

.PHONY: test-xbuf
test-xbuf:
	@mkdir -p $(XBUF_TEST_DIR)
	@echo "test-xbuf: building in $(XBUF_TEST_DIR)"
	@$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		-Irtl --top-module tb_xbuf -Mdir $(XBUF_TEST_DIR)/obj -o tb_xbuf \
		$(XBUF_TEST_SRC) > $(XBUF_TEST_DIR)/build.log 2>&1 \
		|| { cat $(XBUF_TEST_DIR)/build.log; echo FAIL; exit 1; }
	@echo "test-xbuf: running"
	@( $(XBUF_TEST_DIR)/obj/tb_xbuf; echo "exit status $$?" ) 2>&1 | tee $(XBUF_TEST_DIR)/run.log; \
		if ! grep -q "^exit status 0" $(XBUF_TEST_DIR)/run.log || ! grep -q "^PASS" $(XBUF_TEST_DIR)/run.log \
			|| grep -q -e '^FAIL' -e '%Error' $(XBUF_TEST_DIR)/run.log; then \
			echo FAIL; exit 1; fi
