[tasks]
reg
ram

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
reg: read_slang -I . -G WIDTH=4 -G DEPTH=4 mw_fifo.v mw_ram_1r1w.v mw_fifo_formal.sv --top mw_fifo_formal
ram: read_verilog fakeregfile_128x64.v fakeregfile_64x64.v fakeregfile_32x46.v
ram: read_slang -I . -G WIDTH=1025 -G DEPTH=4 -G CHECK_W=4 mw_fifo.v mw_ram_1r1w.v mw_fifo_formal.sv --top mw_fifo_formal
prep -top mw_fifo_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
rtl/mw_ram_macros.vh
rtl/mw_fifo.v
rtl/mw_ram_1r1w.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/formal/mw_fifo_formal.sv
