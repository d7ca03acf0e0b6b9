[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . mw_sync.v mw_pwr.v mw_pwr_formal.sv --top mw_pwr_formal
prep -top mw_pwr_formal

[files]
rtl/mw_defs.vh
rtl/mw_sync.v
rtl/mw_pwr.v
dv/formal/mw_pwr_formal.sv
