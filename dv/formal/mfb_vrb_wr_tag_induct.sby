[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v mfb_ram_1r1w.v mfb_vrb_wr_addr.v mfb_vrb_wr.v mfb_vrb_wr_formal.sv --top mfb_vrb_wr_formal -G TAG_ORDER=1 -G LEMMAS=1
prep -top mfb_vrb_wr_formal

[files]
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/mfb_ram_1r1w.v
rtl/mfb_vrb_wr_addr.v
rtl/mfb_vrb_wr.v
rtl/include/mfb_vrb_defs.vh
mfb_vrb_build.vh dv/formal/mfb_vrb_wr_build.vh
dv/formal/mfb_vrb_wr_formal.sv
