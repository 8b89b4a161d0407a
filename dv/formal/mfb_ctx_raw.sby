[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -I . mfb_ctx_crc.v mfb_ctx.v mfb_ctx_formal.sv --top mfb_ctx_formal
prep -top mfb_ctx_formal

[files]
rtl/mfb_ctx_crc.v
rtl/mfb_ctx.v
rtl/include/mfb_defs.vh
rtl/small/mfb_build.vh
dv/formal/mfb_ctx_formal.sv
