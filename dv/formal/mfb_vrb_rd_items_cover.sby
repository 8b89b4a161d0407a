[options]
mode cover
depth 22

[engines]
smtbmc yices

[script]
read_slang -I . mfb_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v mfb_vrb_rd_rule.v mfb_vrb_rd_walk.v mfb_vrb_rd.v mfb_vrb_rd_items_formal.sv --top mfb_vrb_rd_items_formal
prep -top mfb_vrb_rd_items_formal

[files]
rtl/mfb_ram_1r1w.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/mfb_vrb_rd_rule.v
rtl/mfb_vrb_rd_walk.v
rtl/mfb_vrb_rd.v
rtl/include/mfb_vrb_defs.vh
mfb_vrb_build.vh dv/formal/mfb_vrb_rd_build.vh
dv/formal/mfb_vrb_rd_items_formal.sv
