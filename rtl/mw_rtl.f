+incdir+rtl
rtl/mw_clk_gate.v
rtl/mw_cmd.v
rtl/mw_cmd_cnt.v
rtl/mw_cmd_dsc.v
rtl/mw_cmd_regs.v
rtl/mw_cmd_wdog.v
rtl/mw_comb.v
rtl/mw_comb_free.v
rtl/mw_comb_lane.v
rtl/mw_comb_order.v
rtl/mw_comb_pick.v
rtl/mw_comb_scan.v
rtl/mw_decode.v
rtl/mw_decode_entry.v
rtl/mw_decode_item.v
rtl/mw_decode_order.v
rtl/mw_decode_out.v
rtl/mw_decode_scan.v
rtl/mw_decode_window.v
rtl/mw_ecc_dec.v
rtl/mw_ecc_enc.v
rtl/mw_fanout_buf.v
rtl/mw_fetch.v
rtl/mw_fetch_block.v
rtl/mw_fetch_chunk.v
rtl/mw_fetch_stage.v
rtl/mw_fetch_stream.v
rtl/mw_fifo.v
rtl/mw_fp_add.v
rtl/mw_fp_csa.v
rtl/mw_fp_lzc.v
rtl/mw_fp_mul.v
rtl/mw_fp_round.v
rtl/mw_fp_unpack.v
rtl/mw_lane.v
rtl/mw_pwr.v
rtl/mw_racc.v
rtl/mw_racc_ctx.v
rtl/mw_racc_pool.v
rtl/mw_racc_rob.v
rtl/mw_ram_1r1w.v
rtl/mw_ram_sp.v
rtl/mw_ram_stack.v
rtl/mw_rd_mgr.v
rtl/mw_reset_gate.v
rtl/mw_seq.v
rtl/mw_seq_store.v
rtl/mw_seq_tbl.v
rtl/mw_seq_tiles.v
rtl/mw_seq_walk.v
rtl/mw_seq_xload.v
rtl/mw_sync.v
rtl/mw_wr_mgr.v
rtl/mw_xbuf.v
rtl/mw_xbuf_bank.v
rtl/mw_xbuf_lane.v
rtl/mw_xbuf_replica.v
rtl/mw_ybuf.v
rtl/mw_ybuf_bank.v
rtl/mw_ybuf_flags.v
rtl/mw_ybuf_store.v
rtl/mw_ybuf_upd.v
rtl/mw_ybuf_wb.v
rtl/mw_spmv_top.v
