[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . mfb_out.v mfb_out_ring_formal.sv --top mfb_out_ring_formal
prep -top mfb_out_ring_formal

[files]
rtl/mfb_out.v
rtl/include/mfb_defs.vh
rtl/small/mfb_build.vh
dv/formal/mfb_out_ring_formal.sv
