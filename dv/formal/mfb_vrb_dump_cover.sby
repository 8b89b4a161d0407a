[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -I . mfb_vrb_dump.v mfb_vrb_dump_frame_formal.sv --top mfb_vrb_dump_frame_formal
prep -top mfb_vrb_dump_frame_formal

[files]
rtl/mfb_vrb_dump.v
rtl/include/mfb_vrb_defs.vh
rtl/small/mfb_vrb_build.vh
dv/formal/mfb_vrb_dump_frame_formal.sv
dv/sva/mfb_vrb_dump_place.svh
