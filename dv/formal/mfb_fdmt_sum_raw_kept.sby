[options]
mode bmc
depth 28
expect fail

[engines]
abc bmc3

[script]
read_slang -I . -G PROPERTY=2 mfb_ram_sp.v fakeram7_128x64.v fakeram7_256x32.v fakeram7_2048x39.v mfb_fdmt_sum_plan.v mfb_fdmt_sum_sched.v mfb_fdmt_sum_fetch.v mfb_fdmt_sum_trial.v mfb_fdmt_sum_cache.v mfb_fdmt_sum_add.v mfb_fdmt_sum.v mfb_fdmt_sum_formal.sv --top mfb_fdmt_sum_formal
prep -top mfb_fdmt_sum_formal
# The AIGER writer refuses undefined bits, and mapping the out-of-range part selects leaves some
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/mfb_ram_sp.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_fdmt_sum_plan.v
rtl/mfb_fdmt_sum_sched.v
rtl/mfb_fdmt_sum_fetch.v
rtl/mfb_fdmt_sum_trial.v
rtl/mfb_fdmt_sum_cache.v
rtl/mfb_fdmt_sum_add.v
rtl/mfb_fdmt_sum.v
rtl/include/mfb_fdmt_defs.vh
mfb_fdmt_build.vh dv/formal/mfb_fdmt_sum_build.vh
dv/formal/mfb_fdmt_sum_formal.sv
