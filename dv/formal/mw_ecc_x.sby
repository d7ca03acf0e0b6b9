[options]
mode bmc
depth 8
timeout 600

[engines]
abc bmc3

[script]
read_slang -I . mw_ecc_enc.v mw_ecc_dec.v mw_ram_sp.v mw_ram_stack.v mw_xbuf_bank.v mw_ecc_x_formal.sv --top mw_ecc_x_formal
prep -top mw_ecc_x_formal

[files]
rtl/mw_defs.vh
rtl/mw_ecc_code.vh
rtl/mw_ram_macros.vh
rtl/mw_ecc_enc.v
rtl/mw_ecc_dec.v
rtl/mw_ram_sp.v
rtl/mw_ram_stack.v
rtl/mw_xbuf_bank.v
dv/formal/mw_ecc_x_formal.sv
