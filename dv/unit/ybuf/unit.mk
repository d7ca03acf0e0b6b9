# y buffer unit tests
# The small build's bench and the large build's update slot bench run one after the other.

include dv/unit/bench.mk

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

.PHONY: test-ybuf
test-ybuf:
	$(call unit_sv_bench,test-ybuf,tb_ybuf,$(YBUF_TEST_DIR)/obj,$(YBUF_TEST_DIR)/obj_,$(YBUF_TEST_SRC),-j 2 -Idv/unit/ybuf $(UNIT_SV_O0))
	$(call unit_sv_bench,test-ybuf,tb_ybuf_bank,$(YBUF_TEST_DIR)/bank,$(YBUF_TEST_DIR)/bank_,$(YBUF_BANK_SRC),-j 2 -Idv/unit/ybuf $(UNIT_SV_O0))
