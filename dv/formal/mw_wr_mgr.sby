[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . mw_fifo.v mw_ram_1r1w.v mw_wr_mgr.v mw_wr_mgr_formal.sv --top mw_wr_mgr_formal
prep -top mw_wr_mgr_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
rtl/mw_defs.vh
rtl/mw_ram_macros.vh
rtl/mw_fifo.v
rtl/mw_ram_1r1w.v
rtl/mw_wr_mgr.v
dv/formal/mw_wr_mgr_formal.sv
