[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . mw_ecc_enc.v mw_ecc_dec.v mw_ecc_x_formal.sv --top mw_ecc_x_formal
prep -top mw_ecc_x_formal

[files]
rtl/mw_ecc_code.vh
rtl/mw_ecc_enc.v
rtl/mw_ecc_dec.v
dv/formal/mw_ecc_x_formal.sv
