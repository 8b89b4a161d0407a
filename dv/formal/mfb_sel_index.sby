[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . mfb_sel.v mfb_sel_index_formal.sv --top mfb_sel_index_formal
prep -top mfb_sel_index_formal

[files]
rtl/mfb_sel.v
rtl/include/mfb_defs.vh
rtl/small/mfb_build.vh
dv/formal/mfb_sel_index_formal.sv
