# x buffer unit test

include dv/unit/bench.mk

XBUF_TEST_DIR := $(BUILD)/test-xbuf
XBUF_TEST_SRC := dv/unit/xbuf/tb_xbuf.sv dv/unit/xbuf/tb_xbuf_harness.sv dv/unit/xbuf/tb_xbuf_fair.sv \
	rtl/mw_xbuf.v rtl/mw_xbuf_replica.v rtl/mw_xbuf_lane.v rtl/mw_xbuf_bank.v \
	rtl/mw_ecc_enc.v rtl/mw_ecc_dec.v rtl/mw_fifo.v rtl/mw_ram_sp.v rtl/mw_ram_1r1w.v \
	dv/chk/mw_xbuf_chk.sv dv/chk/mw_fifo_chk.sv dv/chk/mw_ram_sp_chk.sv dv/chk/mw_en_probe.sv \
	dv/chk/mw_ram_1r1w_chk.sv $(wildcard dv/models/fake*.v)

.PHONY: test-xbuf
test-xbuf:
	$(call unit_sv_bench,test-xbuf,tb_xbuf,$(XBUF_TEST_DIR)/obj,$(XBUF_TEST_DIR)/,$(XBUF_TEST_SRC),-j 2 $(UNIT_SV_O0))
