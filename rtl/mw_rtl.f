+incdir+rtl
rtl/mw_fifo.v
rtl/mw_ram_sp.v
rtl/mw_ram_1r1w.v
rtl/mw_clk_gate.v
rtl/mw_sync.v
rtl/mw_fp_add.v
rtl/mw_fp_mul.v
rtl/mw_cmd.v
rtl/mw_pwr.v
rtl/mw_seq.v
rtl/mw_rd_mgr.v
rtl/mw_fetch.v
rtl/mw_decode.v
rtl/mw_lane.v
rtl/mw_racc.v
rtl/mw_xbuf.v
rtl/mw_ybuf.v
rtl/mw_wr_mgr.v
rtl/mw_spmv_top.v
