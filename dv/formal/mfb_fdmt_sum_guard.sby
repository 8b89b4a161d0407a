[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -I . mfb_fdmt_sum_fetch.v mfb_fdmt_sum_fetch_formal.sv --top mfb_fdmt_sum_fetch_formal
prep -top mfb_fdmt_sum_fetch_formal

[files]
rtl/mfb_fdmt_sum_fetch.v
rtl/include/mfb_fdmt_defs.vh
mfb_fdmt_build.vh dv/formal/mfb_fdmt_sum_build.vh
dv/formal/mfb_fdmt_sum_fetch_formal.sv
