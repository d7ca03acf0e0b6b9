[tasks]
contexts5
contexts4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
contexts5: read_slang -G CONTEXTS=5 -G RETIRES=2 mw_comb_free.v mw_comb_free_formal.sv --top mw_comb_free_formal
contexts4: read_slang -G CONTEXTS=4 -G RETIRES=1 mw_comb_free.v mw_comb_free_formal.sv --top mw_comb_free_formal
prep -top mw_comb_free_formal
memory_map

[files]
rtl/mw_comb_free.v
dv/formal/mw_comb_free_formal.sv
