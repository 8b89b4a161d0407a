[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DVRB_TRIG_ORDER -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeram7_128x64.v fakeram7_256x32.v fakeram7_2048x39.v mfb_ram_1r1w.v mfb_ram_sp.v mfb_vrb_trig_ref.v mfb_vrb_trig_sweep.v mfb_vrb_trig.v mfb_vrb_trig_order_formal.sv --top mfb_vrb_trig_order_formal
prep -top mfb_vrb_trig_order_formal
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/mfb_ram_1r1w.v
rtl/mfb_ram_sp.v
rtl/mfb_vrb_trig_ref.v
rtl/mfb_vrb_trig_sweep.v
rtl/mfb_vrb_trig.v
rtl/include/mfb_vrb_defs.vh
rtl/small/mfb_vrb_build.vh
dv/formal/mfb_vrb_trig_order_formal.sv
