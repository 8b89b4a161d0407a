[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mfb_dec.v mfb_dec_credit_formal.sv --top mfb_dec_credit_formal
prep -top mfb_dec_credit_formal

[files]
rtl/mfb_dec.v
rtl/include/mfb_defs.vh
rtl/small/mfb_build.vh
dv/formal/mfb_dec_credit_formal.sv
