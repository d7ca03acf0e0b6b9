# Unit test of mw_fifo: `make test-fifo` builds in $(BUILD)/test-fifo and
# runs; the run prints PASS or FAIL and exits non-zero on failure.

VERILATOR ?= verilator
BUILD ?= build

FIFO_TEST_DIR := $(BUILD)/test-fifo
FIFO_TEST_SRC := dv/unit/fifo/tb_fifo.sv rtl/mw_fifo.v rtl/mw_ram_1r1w.v \
	dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_1r1w_chk.sv \
	dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v \
	dv/models/fakeregfile_32x46.v

.PHONY: test-fifo
test-fifo:
	@mkdir -p $(FIFO_TEST_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		-Irtl --top-module tb_fifo -Mdir $(FIFO_TEST_DIR)/obj -o tb_fifo \
		$(FIFO_TEST_SRC) > $(FIFO_TEST_DIR)/build.log 2>&1 \
		|| { cat $(FIFO_TEST_DIR)/build.log; echo FAIL; exit 1; }
	@$(FIFO_TEST_DIR)/obj/tb_fifo > $(FIFO_TEST_DIR)/run.log 2>&1; rc=$$?; \
		cat $(FIFO_TEST_DIR)/run.log; \
		if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(FIFO_TEST_DIR)/run.log \
			|| grep -q -e '^FAIL' -e '%Error' $(FIFO_TEST_DIR)/run.log; then \
			echo FAIL; exit 1; fi
