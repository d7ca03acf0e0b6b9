[tasks]
value
word

[options]
mode bmc
depth 8
timeout 600

[engines]
abc bmc3

[script]
value: read_slang -I . -G FLIP_LIMIT=72 mw_ecc_enc.v mw_ecc_dec.v mw_ram_sp.v mw_ram_stack.v mw_ybuf_bank.v mw_ecc_y_formal.sv --top mw_ecc_y_formal
word: read_slang -I . -G FLIP_LIMIT=80 mw_ecc_enc.v mw_ecc_dec.v mw_ram_sp.v mw_ram_stack.v mw_ybuf_bank.v mw_ecc_y_formal.sv --top mw_ecc_y_formal
prep -top mw_ecc_y_formal

[files]
rtl/mw_defs.vh
rtl/mw_ecc_code.vh
rtl/mw_ram_macros.vh
rtl/mw_ecc_enc.v
rtl/mw_ecc_dec.v
rtl/mw_ram_sp.v
rtl/mw_ram_stack.v
rtl/mw_ybuf_bank.v
dv/formal/mw_ecc_y_formal.sv
