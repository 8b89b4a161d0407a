[options]
mode bmc
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . mfb_vrb_regs.v mfb_vrb_regs_count_formal.sv --top mfb_vrb_regs
prep -top mfb_vrb_regs

[files]
rtl/mfb_vrb_regs.v
rtl/include/mfb_vrb_defs.vh
rtl/small/mfb_vrb_build.vh
dv/formal/mfb_vrb_regs_count_formal.sv
dv/sva/mfb_vrb_regs_steps.svh
