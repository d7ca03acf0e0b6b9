[tasks]
axi
frame

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
axi: read_slang -I . mw_fifo.v mw_ram_1r1w.v mw_rd_mgr.v mw_rd_mgr_formal.sv --top mw_rd_mgr_formal
frame: read_slang -I . -D FRAME -G OUTSTANDING=4 mw_fifo.v mw_ram_1r1w.v mw_rd_mgr.v mw_rd_mgr_formal.sv --top mw_rd_mgr_formal
prep -top mw_rd_mgr_formal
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
rtl/mw_rd_mgr.v
dv/formal/mw_rd_mgr_formal.sv
